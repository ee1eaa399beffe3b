// Queue manager checker

module gt_queue_manager_checker
  import gt_pkg::*;
  import gt_qm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Port interfaces, flattened
    input logic    [NUM_PORTS-1:0]             deq_valid,
    input logic    [NUM_PORTS-1:0][QIDX_W-1:0] deq_queue,
    input deq_op_e [NUM_PORTS-1:0]             deq_op,
    input logic    [NUM_PORTS-1:0]             flush_valid,
    input logic    [NUM_PORTS-1:0][ MAX_N-1:0] flush_mask,
    input logic    [NUM_PORTS-1:0]             flush_done,
    input logic                                move_req,
    input logic                                move_to_reclaim,
    input logic                                move_from_shared,
    input logic                                move_grant,
    input logic                                move_deny,
    input logic                                reclaim_valid,
    input logic                                reclaim_ready,
    input desc_t                               reclaim_desc,
    input logic    [   PORT_W-1:0]             reclaim_port,

    input logic        [      NUM_PIPES-1:0]                 enq_valid_q,
    input logic        [      NUM_PORTS-1:0]                 deq_valid_q,
    input logic        [      NUM_PORTS-1:0]                 deq_fire,
    input deq_op_e     [      NUM_PORTS-1:0]                 deq_op_q,
    input logic        [      NUM_PORTS-1:0]                 reclaim_grant,
    input list_state_t [      NUM_LISTS-1:0]                 state,
    input logic        [      NUM_LISTS-1:0]                 wr_give,
    input logic        [NUM_QUEUE_LISTS-1:0]                 urgent,
    input logic        [      NUM_LISTS-1:0][LANE_CNT_W-1:0] lost,
    input logic        [      NUM_TAKES-1:0]                 take_valid,
    input logic        [         TAKE_W-1:0]                 take_room,
    input logic        [      NUM_LISTS-1:0]                 detach,
    input logic        [      NUM_LISTS-1:0][     POP_W-1:0] pop_count,
    input logic        [      NUM_PORTS-1:0]                 merge_grant,
    input logic        [          BLOCK_W:0]                 blocks_used,
    input logic                                              free_overrun,

    // Heads, merges and reads of the lists
    input logic [  NUM_PORTS-1:0][QUEUES_PER_PORT-1:0] nonempty,
    input qid_t [  NUM_PIPES-1:0]                      enq_qid_q,
    input logic [  NUM_PORTS-1:0][         QIDX_W-1:0] deq_queue_q,
    input logic [MERGE_LANES-1:0]                      merge_valid,
    input logic [     LIST_W-1:0]                      merge_target,
    input logic [  NUM_LISTS-1:0]                      rd_busy,

    // Write-back buffer and free buffer
    input logic [WB_COUNT_W-1:0] wb_count,
    input logic [WB_COUNT_W-1:0] free_count,
    input logic [  WB_PTR_W-1:0] wb_push_ptr,
    input logic [  WB_PTR_W-1:0] wb_pop_ptr,
    input logic [  WB_PTR_W-1:0] free_head,
    input logic [  WB_PTR_W-1:0] free_tail,
    input logic                  fatal,

    // Lanes into every list
    input logic  [NUM_LISTS-1:0][NUM_LANES-1:0] lane_valid,
    input desc_t [NUM_LISTS-1:0][NUM_LANES-1:0] lane_desc,
    input desc_t [NUM_LISTS-1:0][  MAX_POP-1:0] head_desc
);

  localparam int MAX_BLOCKS_USED = OWNED_BLOCKS + BUF_CELLS / BLOCK_DESCS;
  localparam int WB_BOUND = OWNED_BLOCKS;
  localparam int SUM_W = COUNT_W + 8;

  logic [SUM_W-1:0] frames_total;
  logic [SUM_W-1:0] frames_in;
  logic [SUM_W-1:0] frames_out;

  // Count descriptors held and moved this clock
  always_comb begin
    frames_total = '0;
    for (int l = 0; l < NUM_LISTS; l++) begin
      frames_total = frames_total + SUM_W'(state[l].frames);
    end
    frames_in  = SUM_W'($countones(enq_valid_q));
    frames_out = SUM_W'($countones(reclaim_grant));
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (deq_fire[p] && (deq_op_q[p] == DEQ_SEND)) begin
        frames_out = frames_out + 1'b1;
      end
    end
  end

  // Descriptors are neither lost nor duplicated
  a_no_tail_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) lost == '0)
  else $error("descriptor lost in a full tail");

  a_frames_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) frames_total == $past(
      frames_total + frames_in - frames_out
  ))
  else $error("descriptor count broken");

  // Blocks
  a_take_gives :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      wr_give
  ) == $countones(
      take_valid
  ))
  else $error("a taken list had no waiting block");

  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(take_valid) <= int'(take_room))
  else $error("more blocks taken than the write-back buffer or free blocks hold");

  a_take_packed :
  assert property (@(posedge clk) disable iff (!rst_n) ((take_valid + 1'b1) & take_valid) == '0)
  else $error("takes not packed from take 0");

  a_block_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(blocks_used) <= MAX_BLOCKS_USED)
  else $error("more blocks in use than descriptors can fill");

  a_free_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) !free_overrun)
  else $error("free block FIFO overrun");

  // List shape
  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_list
    a_head_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        (state[l].head_rd <= state[l].head_cnt) && (state[l].head_cnt <= FILL_W'(BLOCK_DESCS)))
    else $error("head block pointers out of order in list %0d", l);

    if (l < NUM_QUEUE_LISTS) begin : g_urgent
      a_urgent_taken :
      assert property (@(posedge clk) disable iff (!rst_n) (urgent[l] && !detach[l]) |-> wr_give[l])
      else $error("urgent waiting block of list %0d left in place", l);
    end

    a_full_active_waits :
    assert property (@(posedge clk) disable iff (!rst_n)
        (state[l].active_cnt == FILL_W'(BLOCK_DESCS)) |-> state[l].waiting)
    else $error("full active block not waiting in list %0d", l);

    a_no_pop_at_detach :
    assert property (@(posedge clk) disable iff (!rst_n) detach[l] |-> (pop_count[l] == '0))
    else $error("list %0d popped while it is detached", l);

    a_empty_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        (state[l].frames == '0) |-> ((state[l].head_cnt == state[l].head_rd) && !state[l].waiting &&
                                   (state[l].chain_len == '0) && (state[l].active_cnt == '0)))
    else $error("list %0d holds descriptors with a zero count", l);
  end

  // Scheduler side of each port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [MAX_N-1:0] masked_q;
    logic             flushing_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        masked_q   <= '0;
        flushing_q <= 1'b0;
      end else if (flush_valid[p]) begin
        masked_q   <= flush_mask[p];
        flushing_q <= 1'b1;
      end else if (flush_done[p]) begin
        masked_q   <= '0;
        flushing_q <= 1'b0;
      end
    end

    a_deq_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n) deq_valid_q[p] |-> deq_fire[p])
    else $error("port %0d dequeued an empty queue", p);

    a_deq_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) (deq_valid[p] && $past(
        deq_valid[p]
    )) |-> (deq_queue[p] != $past(
        deq_queue[p]
    )))
    else $error("port %0d dequeued one queue on consecutive clocks", p);

    a_drop_on_cycle_queue :
    assert property (@(posedge clk) disable iff (!rst_n)
        (deq_valid[p] && (deq_op[p] != DEQ_SEND)) |-> (deq_queue[p] < QIDX_W'(MAX_N)))
    else $error("port %0d dropped or demoted a best-effort head", p);

    a_deq_not_masked :
    assert property (@(posedge clk) disable iff (!rst_n)
        (deq_valid[p] && flushing_q && !flush_done[p] &&
         (deq_queue[p] < QIDX_W'(MAX_N))) |-> !masked_q[deq_queue[p][CYCLE_W-1:0]])
    else $error("port %0d dequeued a queue that is being flushed", p);

    a_one_flush :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush_valid[p] |-> !flushing_q || flush_done[p])
    else $error("port %0d flushed again before flush_done", p);

    a_done_after_flush :
    assert property (@(posedge clk) disable iff (!rst_n) flush_done[p] |-> flushing_q)
    else $error("port %0d flush_done without a flush", p);

  end

  // Reference frame count of every visible queue, from its requests alone
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ref_port
    for (genvar i = 0; i < QUEUES_PER_PORT; i++) begin : g_ref
      localparam int L = p * LISTS_PER_PORT + i;
      localparam int Q = p * QUEUES_PER_PORT + i;
      logic [COUNT_W-1:0] ref_frames_q;
      logic [COUNT_W-1:0] ref_next;

      // Add placed lanes and merged descriptors, remove dequeues, restart at a detach
      always_comb begin
        ref_next = detach[L] ? '0 : ref_frames_q;
        for (int k = 0; k < NUM_PIPES; k++) begin
          if (enq_valid_q[k] && (int'(enq_qid_q[k]) == Q)) begin
            ref_next = ref_next + 1'b1;
          end
        end
        for (int j = 0; j < MERGE_LANES; j++) begin
          if (merge_valid[j] && (merge_target == LIST_W'(L))) begin
            ref_next = ref_next + 1'b1;
          end
        end
        if (deq_valid_q[p] && (deq_queue_q[p] == QIDX_W'(i))) begin
          ref_next = ref_next - 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          ref_frames_q <= '0;
        end else begin
          ref_frames_q <= ref_next;
        end
      end

      a_never_hidden :
      assert property (@(posedge clk) disable iff (!rst_n || fatal)
          nonempty[p][i] == (ref_frames_q != '0))
      else
        $error("queue %0d holds %0d frames but nonempty is %0b", Q, ref_frames_q, nonempty[p][i]);

      a_frames_match :
      assert property (@(posedge clk) disable iff (!rst_n) state[L].frames == ref_frames_q)
      else $error("queue %0d counts %0d frames, %0d placed", Q, state[L].frames, ref_frames_q);
    end
  end

  // A waiting block always has a next block or a block in the RAM in front of it
  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_park
    a_waiting_backed :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[l].waiting |-> (state[l].next_valid || (state[l].chain_len != '0) || rd_busy[l]))
    else $error("list %0d holds a waiting block with nothing between it and the head", l);
  end

  // Write-back buffer and free buffer stay within their derived bounds
  logic [WB_COUNT_W-1:0] wb_peak_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_peak_q <= '0;
    end else if (wb_count > wb_peak_q) begin
      wb_peak_q <= wb_count;
    end
  end

  final $display("queue manager: write-back buffer peak %0d of %0d blocks", wb_peak_q, WB_DEPTH);

  a_wb_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wb_count) <= WB_BOUND)
  else $error("write-back buffer holds %0d blocks, over %0d", wb_count, WB_BOUND);

  a_ring_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(wb_push_ptr) < WB_DEPTH) && (int'(wb_pop_ptr) < WB_DEPTH) &&
      (int'(free_head) < WB_DEPTH) && (int'(free_tail) < WB_DEPTH) &&
      (int'(free_count) <= WB_DEPTH))
  else $error("write-back or free buffer index out of range");

  // Follow one descriptor at a time through enqueue, dequeue, detach, merge and reclaim: it must
  // leave every list at its place in order, and appear on no lane and no pop anywhere else
  localparam int LIST_IDX_W = $clog2(NUM_LISTS + 1);
  localparam logic [LIST_IDX_W-1:0] NOWHERE = LIST_IDX_W'(NUM_LISTS);
  localparam int SLOT_LIST0 = NUM_QUEUE_LISTS;

  desc_t                  tracked_q;
  logic  [LIST_IDX_W-1:0] tracked_list_q;
  logic  [   COUNT_W-1:0] tracked_pos_q;
  logic                   tracked_in;
  logic                   pop_wrong_q;
  logic                   lane_extra_q;
  logic                   left_wrong_q;

  assign tracked_in = (tracked_list_q != NOWHERE);

  // Scan pops and lanes once a clock, on the values before the edge
  always_ff @(posedge clk) begin
    logic                   popped;
    logic                   pop_wrong;
    logic                   pick;
    desc_t                  pick_desc;
    logic  [LIST_IDX_W-1:0] pick_list;
    logic  [   COUNT_W-1:0] pick_pos;
    logic  [LIST_IDX_W-1:0] lane_list;
    logic  [   COUNT_W-1:0] lane_pos;
    int                     lane_hits;
    logic  [   COUNT_W-1:0] ahead;
    popped = 1'b0;
    pop_wrong = 1'b0;
    pick = 1'b0;
    pick_desc = '0;
    pick_list = NOWHERE;
    pick_pos = '0;
    lane_list = NOWHERE;
    lane_pos = '0;
    lane_hits = 0;
    for (int l = 0; l < NUM_LISTS; l++) begin
      // Pops give the tracked descriptor only at its place in its list
      for (int i = 0; i < MAX_POP; i++) begin
        if (tracked_in && (POP_W'(i) < pop_count[l])) begin
          if ((LIST_IDX_W'(l) == tracked_list_q) && (COUNT_W'(i) == tracked_pos_q)) begin
            popped = 1'b1;
            if (head_desc[l][i] != tracked_q) pop_wrong = 1'b1;
          end else if (head_desc[l][i] == tracked_q) begin
            pop_wrong = 1'b1;
          end
        end
      end

      // Find the lanes that carry the tracked descriptor, and the first admitted one to pick
      ahead = detach[l] ? '0 : state[l].frames - COUNT_W'(pop_count[l]);
      for (int k = 0; k < NUM_LANES; k++) begin
        if (lane_valid[l][k]) begin
          if (tracked_in && (lane_desc[l][k] == tracked_q)) begin
            lane_hits++;
            lane_list = LIST_IDX_W'(l);
            lane_pos  = ahead;
          end
          if (!pick && (k >= ENQ_LANE0) && (k < REDIRECT_LANE)) begin
            pick = 1'b1;
            pick_desc = lane_desc[l][k];
            pick_list = LIST_IDX_W'(l);
            pick_pos = ahead;
          end
          ahead = ahead + 1'b1;
        end
      end
    end

    if (!rst_n || fatal) begin
      tracked_list_q <= NOWHERE;
      tracked_pos_q  <= '0;
      tracked_q      <= '0;
      pop_wrong_q    <= 1'b0;
      lane_extra_q   <= 1'b0;
      left_wrong_q   <= 1'b0;
    end else begin
      pop_wrong_q <= pop_wrong;
      lane_extra_q <= (lane_hits > 1) || ((lane_hits == 1) && !popped);
      left_wrong_q <= popped && (lane_hits == 0) &&
          ((tracked_list_q >= LIST_IDX_W'(NUM_QUEUE_LISTS)) ||
           ((int'(tracked_list_q) % LISTS_PER_PORT) == STALE_INDEX));

      // Move with a merge or a redirect, leave, follow a detach, or pick the next one
      if (tracked_in) begin
        if (popped && (lane_hits == 1)) begin
          tracked_list_q <= lane_list;
          tracked_pos_q  <= lane_pos;
        end else if (popped) begin
          tracked_list_q <= NOWHERE;
        end else if (detach[tracked_list_q]) begin
          tracked_list_q <= LIST_IDX_W'(SLOT_LIST0 + int'(tracked_list_q) / LISTS_PER_PORT);
        end else begin
          tracked_pos_q <= tracked_pos_q - COUNT_W'(pop_count[tracked_list_q]);
        end
      end else if (pick) begin
        tracked_q      <= pick_desc;
        tracked_list_q <= pick_list;
        tracked_pos_q  <= pick_pos;
      end
    end
  end

  a_order_pop :
  assert property (@(posedge clk) disable iff (!rst_n || fatal) !pop_wrong_q)
  else $error("a followed descriptor left a list out of order or twice");

  a_order_lane :
  assert property (@(posedge clk) disable iff (!rst_n || fatal) !lane_extra_q)
  else $error("a followed descriptor was placed again while held");

  a_order_left :
  assert property (@(posedge clk) disable iff (!rst_n || fatal) !left_wrong_q)
  else $error("a followed descriptor left a slot or stale queue for nowhere");

  a_order_held :
  assert property (@(posedge clk) disable iff (!rst_n || fatal)
      tracked_in |-> (tracked_pos_q < state[tracked_list_q].frames))
  else $error("descriptor %0h lost from list %0d", tracked_q, tracked_list_q);

  a_merge_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(merge_grant))
  else $error("two slots merged in one clock");

  // Account moves
  a_move_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(move_grant && move_deny))
  else $error("demotion granted and denied");

  a_move_answer_follows_ask :
  assert property (@(posedge clk) disable iff (!rst_n) (move_grant || move_deny) |-> $past(
      move_req && !move_to_reclaim
  ))
  else $error("answer without a demotion request");

  a_move_no_shared :
  assert property (@(posedge clk) disable iff (!rst_n) move_req |-> !move_from_shared)
  else $error("queue manager asked a move from the shared pool");

  // Reclaim handshake
  a_reclaim_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reclaim_valid && !reclaim_ready) |=> (reclaim_valid && $stable(
      reclaim_desc
  ) && $stable(
      reclaim_port
  )))
  else $error("reclaim offer dropped or changed ahead ready");

endmodule

bind gt_queue_manager gt_queue_manager_checker u_queue_manager_checker (
    .clk(clk),
    .rst_n(rst_n),
    .deq_valid({
      port_if[3].deq_valid, port_if[2].deq_valid, port_if[1].deq_valid, port_if[0].deq_valid
    }),
    .deq_queue({
      port_if[3].deq_queue, port_if[2].deq_queue, port_if[1].deq_queue, port_if[0].deq_queue
    }),
    .deq_op({port_if[3].deq_op, port_if[2].deq_op, port_if[1].deq_op, port_if[0].deq_op}),
    .flush_valid({
      port_if[3].flush_valid, port_if[2].flush_valid, port_if[1].flush_valid, port_if[0].flush_valid
    }),
    .flush_mask({
      port_if[3].flush_mask, port_if[2].flush_mask, port_if[1].flush_mask, port_if[0].flush_mask
    }),
    .flush_done({
      port_if[3].flush_done, port_if[2].flush_done, port_if[1].flush_done, port_if[0].flush_done
    }),
    .move_req(acct_move.req),
    .move_to_reclaim(acct_move.to_reclaim),
    .move_from_shared(acct_move.from_shared),
    .move_grant(acct_move.grant),
    .move_deny(acct_move.deny),
    .reclaim_valid(reclaim.valid),
    .reclaim_ready(reclaim.ready),
    .reclaim_desc(reclaim.desc),
    .reclaim_port(reclaim.port),
    .enq_valid_q(enq_valid_q),
    .deq_valid_q(deq_valid_q),
    .deq_fire(deq_fire),
    .deq_op_q(deq_op_q),
    .reclaim_grant(reclaim_grant),
    .state(state),
    .wr_give(wr_give),
    .urgent(urgent[NUM_QUEUE_LISTS-1:0]),
    .lost(lost),
    .take_valid(take_valid),
    .take_room(take_room),
    .detach(detach),
    .pop_count(pop_count),
    .merge_grant(merge_grant),
    .blocks_used(blocks_used),
    .free_overrun(free_overrun),
    .nonempty({port_if[3].nonempty, port_if[2].nonempty, port_if[1].nonempty, port_if[0].nonempty}),
    .enq_qid_q(enq_qid_q),
    .deq_queue_q(deq_queue_q),
    .merge_valid(merge_valid),
    .merge_target(merge_target),
    .rd_busy(rd_busy),
    .wb_count(u_store.wb_count_q),
    .free_count(u_store.free_count_q),
    .wb_push_ptr(u_store.wb_push_ptr_q),
    .wb_pop_ptr(u_store.wb_pop_ptr_q),
    .free_head(u_store.free_head_q),
    .free_tail(u_store.free_tail_q),
    .fatal(fatal),
    .lane_valid(lane_valid),
    .lane_desc(lane_desc),
    .head_desc(head_desc)
);
