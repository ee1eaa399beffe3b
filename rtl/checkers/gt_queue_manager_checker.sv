// Queue manager checker

module gt_queue_manager_checker
  import gt_pkg::*;
  import gt_qm_pkg::*;
#(
    // Follow only descriptors whose masked bits match, so that a proof can mark one descriptor
    parameter desc_t TRACK_MASK  = '0,
    parameter desc_t TRACK_MATCH = '0
) (
    input logic clk,
    input logic unit_rst_n,

    // Port interfaces, flattened
    input logic    [NUM_PORTS-1:0]             deq_valid,
    input logic    [NUM_PORTS-1:0][QIDX_W-1:0] deq_queue,
    input deq_op_e [NUM_PORTS-1:0]             deq_op,
    input logic    [NUM_PORTS-1:0]             flush_valid,
    input logic    [NUM_PORTS-1:0][ MAX_N-1:0] flush_mask,
    input logic    [NUM_PORTS-1:0]             flush_done,
    input logic    [NUM_PORTS-1:0]             peak_valid,
    input logic    [NUM_PORTS-1:0][CYCLE_W-1:0] peak_cycle,
    input logic                                move_req,
    input logic                                move_to_reclaim,
    input logic                                move_from_shared,
    input logic                                move_grant,
    input logic                                move_deny,
    input logic                                reclaim_valid,
    input logic                                reclaim_ready,
    input desc_t                               reclaim_desc,
    input logic    [   PORT_W-1:0]             reclaim_port,

    input logic [NUM_PIPES-1:0] enq_valid_q,
    input logic [NUM_PORTS-1:0] deq_valid_q,
    input logic [NUM_PORTS-1:0] deq_fire,
    input deq_op_e [NUM_PORTS-1:0] deq_op_q,
    input qid_t [NUM_PIPES-1:0] enq_qid_q,
    input logic [NUM_PORTS-1:0][QIDX_W-1:0] deq_queue_q,
    input logic [NUM_PORTS-1:0][QUEUES_PER_PORT-1:0] nonempty,
    input logic fatal,

    // Lists: lanes in, descriptors out, counts and detaches
    input logic  [NUM_QUEUE_LISTS-1:0][NUM_LANES-1:0] lane_valid,
    input desc_t [NUM_QUEUE_LISTS-1:0][NUM_LANES-1:0] lane_desc,
    input logic  [NUM_QUEUE_LISTS-1:0][  COUNT_W-1:0] list_frames,
    input logic  [NUM_QUEUE_LISTS-1:0]                detach,
    input logic  [     NUM_QUEUES-1:0]                pop,
    input desc_t [     NUM_QUEUES-1:0]                head,
    input logic  [      NUM_PORTS-1:0]                drop_pop,
    input desc_t [      NUM_PORTS-1:0]                drop_pop_desc,
    input logic  [      NUM_PORTS-1:0][  COUNT_W-1:0] slot_frames,
    input logic  [      NUM_PORTS-1:0]                merge_grant,
    input logic  [         LIST_W-1:0]                merge_target,
    input logic  [    MERGE_LANES-1:0]                merge_valid,
    input desc_t [    MERGE_LANES-1:0]                merge_desc,

    // Blocks
    input logic [         BLOCK_W:0] blocks_used,
    input logic                      tail_overflow,
    input logic                      free_overrun,
    input logic [    WB_COUNT_W-1:0] unsent,
    input logic [    WB_COUNT_W-1:0] wb_free,
    input logic [      WB_DEPTH-1:0] wb_hit,
    input logic [RETURN_COUNT_W-1:0] return_count
);

  // Start checking once the unit has been in reset
  // The unit's reset register holds no known value before the first clock of rst_n has passed,
  // so every check waits for the unit's own reset to be seen once.
  bit   reset_seen;
  logic rst_n;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!unit_rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign rst_n = unit_rst_n && reset_seen;

  localparam int MAX_BLOCKS_USED = BUF_CELLS / BLOCK_DESCS + 2 * NUM_QUEUE_LISTS +
      3 * NUM_PORTS + RETURN_DEPTH;
  localparam int UNSENT_BOUND = WB_DEPTH - 2;
  localparam int RETURN_BOUND = RETURN_DEPTH - 2;
  localparam int SUM_W = COUNT_W + 8;
  localparam int MAX_POP = MERGE_LANES;
  localparam int POP_W = $clog2(MAX_POP + 1);

  logic [SUM_W-1:0] frames_total;
  logic [SUM_W-1:0] frames_in;
  logic [SUM_W-1:0] frames_out;

  // Descriptors out of each list this clock, in order
  logic  [NUM_LISTS-1:0][  POP_W-1:0] pop_count;
  desc_t [NUM_LISTS-1:0][MAX_POP-1:0] pop_desc;
  logic  [NUM_LISTS-1:0][COUNT_W-1:0] frames;
  logic  [NUM_LISTS-1:0]              moved;

  always_comb begin
    pop_count = '0;
    for (int l = 0; l < NUM_LISTS; l++) begin
      pop_desc[l] = '0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < QUEUES_PER_PORT; i++) begin
        pop_count[p*LISTS_PER_PORT+i] = POP_W'(pop[p*QUEUES_PER_PORT+i]);
        pop_desc[p*LISTS_PER_PORT+i][0] = head[p*QUEUES_PER_PORT+i];
      end
      pop_count[p*LISTS_PER_PORT+DROP_INDEX] = POP_W'(drop_pop[p]);
      pop_desc[p*LISTS_PER_PORT+DROP_INDEX][0] = drop_pop_desc[p];
      for (int j = 0; j < MERGE_LANES; j++) begin
        pop_desc[NUM_QUEUE_LISTS+p][j] = merge_desc[j];
        if (merge_grant[p] && merge_valid[j]) begin
          pop_count[NUM_QUEUE_LISTS+p] = pop_count[NUM_QUEUE_LISTS+p] + 1'b1;
        end
      end
    end
    frames = {slot_frames, list_frames};
    moved = {{NUM_PORTS{1'b0}}, detach};
  end

  // Count descriptors held and moved this clock
  always_comb begin
    frames_total = '0;
    for (int l = 0; l < NUM_LISTS; l++) begin
      frames_total = frames_total + SUM_W'(frames[l]);
    end
    frames_in  = SUM_W'($countones(enq_valid_q));
    frames_out = SUM_W'($countones(drop_pop));
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (deq_fire[p] && (deq_op_q[p] == DEQ_SEND)) begin
        frames_out = frames_out + 1'b1;
      end
    end
  end

`ifdef FORMAL
  logic [SUM_W-1:0] frames_expect_q;

  // Expect last clock's count, less what left and with what came in
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames_expect_q <= '0;
    end else begin
      frames_expect_q <= frames_total + frames_in - frames_out;
    end
  end

  always_comb begin
    if (rst_n) begin
      f_no_tail_overflow : assert (!tail_overflow);
      f_frames_conserved : assert (frames_total == frames_expect_q);
      f_block_bound : assert (int'(blocks_used) <= MAX_BLOCKS_USED);
      f_free_fifo_room : assert (!free_overrun);
      f_unsent_bound : assert (int'(unsent) <= UNSENT_BOUND);
      f_wb_hit_one : assert ($countones(wb_hit) <= 1);
      f_return_bound : assert (int'(return_count) <= RETURN_BOUND);
    end
  end
`else
  // Descriptors are neither lost nor duplicated
  a_no_tail_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !tail_overflow)
  else $error("a filled block found no write-back entry or free block");

  a_frames_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) frames_total == $past(
      frames_total + frames_in - frames_out
  ))
  else $error("descriptor count broken");

  // Blocks and buffers stay within their derived bounds
  a_block_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(blocks_used) <= MAX_BLOCKS_USED)
  else $error("%0d blocks in use, over the bound of %0d", blocks_used, MAX_BLOCKS_USED);

  a_free_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) !free_overrun)
  else $error("free block return overrun");

  a_unsent_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(unsent) <= UNSENT_BOUND)
  else $error("write-back buffer holds %0d unsent blocks, over %0d", unsent, UNSENT_BOUND);

  a_wb_hit_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wb_hit))
  else $error("a block read hits more than one write-back entry");

  a_return_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(return_count) <= RETURN_BOUND)
  else $error("return queue holds %0d blocks, over %0d", return_count, RETURN_BOUND);

  logic [WB_COUNT_W-1:0] wb_peak_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_peak_q <= '0;
    end else if (WB_COUNT_W'(WB_DEPTH) - wb_free > wb_peak_q) begin
      wb_peak_q <= WB_COUNT_W'(WB_DEPTH) - wb_free;
    end
  end

  final $display("queue manager: write-back buffer peak %0d of %0d blocks", wb_peak_q, WB_DEPTH);

`endif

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

`ifndef FORMAL
    a_deq_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n) deq_valid_q[p] |-> deq_fire[p])
    else $error("port %0d dequeued an empty queue", p);

    a_deq_rate :
    assert property (@(posedge clk) disable iff (!rst_n) deq_valid[p] |=> !deq_valid[p])
    else $error("port %0d dequeued on consecutive clocks", p);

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
`endif

    // Track the masked queues whose peak is still to be reported
    logic [MAX_N-1:0] peak_due_q;
    logic [MAX_N-1:0] peak_seen;

    assign peak_seen = peak_valid[p] ? (MAX_N'(1) << peak_cycle[p]) : '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        peak_due_q <= '0;
      end else if (flush_valid[p]) begin
        peak_due_q <= flush_mask[p];
      end else begin
        peak_due_q <= peak_due_q & ~peak_seen;
      end
    end

`ifdef FORMAL
    always_comb begin
      if (rst_n) begin
        f_done_after_flush : assert (!flush_done[p] || flushing_q);
        f_peak_of_masked : assert (!peak_valid[p] || ((peak_due_q & peak_seen) != '0));
        f_peak_before_done : assert (!flush_done[p] || ((peak_due_q & ~peak_seen) == '0));
        f_no_pop_at_move :
        assert (!(|(detach[p*LISTS_PER_PORT+:QUEUES_PER_PORT] &
                    pop[p*QUEUES_PER_PORT+:QUEUES_PER_PORT])));
      end
    end
`else
    a_peak_of_masked :
    assert property (@(posedge clk) disable iff (!rst_n)
        peak_valid[p] |-> ((peak_due_q & peak_seen) != '0))
    else $error("port %0d reported a peak of cycle queue %0d outside its flush", p, peak_cycle[p]);

    a_peak_before_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        flush_done[p] |-> ((peak_due_q & ~peak_seen) == '0))
    else
      $error("port %0d flush done without the peaks of queues 0x%02h", p, peak_due_q & ~peak_seen);

    a_no_pop_at_move :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(|(detach[p*LISTS_PER_PORT+:QUEUES_PER_PORT] & pop[p*QUEUES_PER_PORT+:QUEUES_PER_PORT])))
    else $error("port %0d dequeued a queue on the clock it moved", p);
`endif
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

      // No queue that holds frames reads as empty
`ifdef FORMAL
      always_comb begin
        if (rst_n && !fatal) begin
          f_never_hidden : assert (nonempty[p][i] == (ref_frames_q != '0));
        end
        if (rst_n) begin
          f_frames_match : assert (list_frames[L] == ref_frames_q);
        end
      end
`else
      a_never_hidden :
      assert property (@(posedge clk) disable iff (!rst_n || fatal)
          nonempty[p][i] == (ref_frames_q != '0))
      else
        $error("queue %0d holds %0d frames but nonempty is %0b", Q, ref_frames_q, nonempty[p][i]);

      a_frames_match :
      assert property (@(posedge clk) disable iff (!rst_n) list_frames[L] == ref_frames_q)
      else $error("queue %0d counts %0d frames, %0d placed", Q, list_frames[L], ref_frames_q);
`endif
    end
  end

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
    logic  [           1:0] lane_hits;
    logic                   tracked_stale;
    logic  [LIST_IDX_W-1:0] tracked_slot;
    logic  [   COUNT_W-1:0] ahead;
    popped = 1'b0;
    pop_wrong = 1'b0;
    pick = 1'b0;
    pick_desc = '0;
    pick_list = NOWHERE;
    pick_pos = '0;
    lane_list = NOWHERE;
    lane_pos = '0;
    lane_hits = '0;
    tracked_stale = 1'b0;
    tracked_slot = NOWHERE;
    for (int l = 0; l < NUM_LISTS; l++) begin
      // Name the tracked list's kind and the slot of its port with constants, not a divider
      if (LIST_IDX_W'(l) == tracked_list_q) begin
        tracked_stale = (l < NUM_QUEUE_LISTS) && ((l % LISTS_PER_PORT) == STALE_INDEX);
        tracked_slot  = LIST_IDX_W'(SLOT_LIST0 + l / LISTS_PER_PORT);
      end


      // Pops give the tracked descriptor only at its place in its list
      for (int i = 0; i < MAX_POP; i++) begin
        if (tracked_in && (POP_W'(i) < pop_count[l])) begin
          if ((LIST_IDX_W'(l) == tracked_list_q) && (COUNT_W'(i) == tracked_pos_q)) begin
            popped = 1'b1;
            if (pop_desc[l][i] != tracked_q) pop_wrong = 1'b1;
          end else if (pop_desc[l][i] == tracked_q) begin
            pop_wrong = 1'b1;
          end
        end
      end

      // Find the lanes that carry the tracked descriptor, and the first admitted one to pick
      if (l < NUM_QUEUE_LISTS) begin
        ahead = moved[l] ? '0 : frames[l] - COUNT_W'(pop_count[l]);
        for (int k = 0; k < NUM_LANES; k++) begin
          if (lane_valid[l][k]) begin
            if (tracked_in && (lane_desc[l][k] == tracked_q)) begin
              if (lane_hits != 2'd2) lane_hits = lane_hits + 1'b1;
              lane_list = LIST_IDX_W'(l);
              lane_pos  = ahead;
            end
            if (!pick && (k >= ENQ_LANE0) && (k < REDIRECT_LANE) &&
                ((lane_desc[l][k] & TRACK_MASK) == TRACK_MATCH)) begin
              pick = 1'b1;
              pick_desc = lane_desc[l][k];
              pick_list = LIST_IDX_W'(l);
              pick_pos = ahead;
            end
            ahead = ahead + 1'b1;
          end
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
      lane_extra_q <= (lane_hits == 2'd2) || ((lane_hits == 2'd1) && !popped);
      left_wrong_q <= popped && (lane_hits == '0) &&
          ((tracked_list_q >= LIST_IDX_W'(NUM_QUEUE_LISTS)) || tracked_stale);

      // Move with a merge or a redirect, leave, follow a detach, or pick the next one
      if (tracked_in) begin
        if (popped && (lane_hits == 2'd1)) begin
          tracked_list_q <= lane_list;
          tracked_pos_q  <= lane_pos;
        end else if (popped) begin
          tracked_list_q <= NOWHERE;
        end else if (moved[tracked_list_q]) begin
          tracked_list_q <= tracked_slot;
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

`ifdef FORMAL
  logic                 reclaim_wait_q;
  desc_t                reclaim_desc_q;
  logic  [PORT_W-1:0]   reclaim_port_q;

  // Remember an offer that was not taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reclaim_wait_q <= 1'b0;
    end else begin
      reclaim_wait_q <= reclaim_valid && !reclaim_ready;
    end
  end

  always_ff @(posedge clk) begin
    reclaim_desc_q <= reclaim_desc;
    reclaim_port_q <= reclaim_port;
  end

  always_comb begin
    if (rst_n && !fatal) begin
      f_order_pop : assert (!pop_wrong_q);
      f_order_lane : assert (!lane_extra_q);
      f_order_left : assert (!left_wrong_q);
      f_order_held : assert (!tracked_in || (tracked_pos_q < frames[tracked_list_q]));
    end
    if (rst_n) begin
      f_merge_one : assert ($countones(merge_grant) <= 1);
      f_move_no_shared : assert (!move_req || !move_from_shared);
      f_reclaim_hold :
      assert (!reclaim_wait_q ||
              (reclaim_valid && (reclaim_desc == reclaim_desc_q) &&
               (reclaim_port == reclaim_port_q)));
    end
  end
`else
  a_order_pop :
  assert property (@(posedge clk) disable iff (!rst_n || fatal) !pop_wrong_q)
  else $error("a followed descriptor left a list out of order or twice");

  a_order_lane :
  assert property (@(posedge clk) disable iff (!rst_n || fatal) !lane_extra_q)
  else $error("a followed descriptor was placed again while held");

  a_order_left :
  assert property (@(posedge clk) disable iff (!rst_n || fatal) !left_wrong_q)
  else $error("a followed descriptor left a slot or stale list for nowhere");

  a_order_held :
  assert property (@(posedge clk) disable iff (!rst_n || fatal)
      tracked_in |-> (tracked_pos_q < frames[tracked_list_q]))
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

`endif

endmodule

bind gt_queue_manager gt_queue_manager_checker u_queue_manager_checker (
    .clk(clk),
    .unit_rst_n(unit_rst_n),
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
    .peak_valid(peak_valid),
    .peak_cycle(peak_cycle),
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
    .enq_qid_q(enq_qid_q),
    .deq_queue_q(deq_queue_q),
    .nonempty({port_if[3].nonempty, port_if[2].nonempty, port_if[1].nonempty, port_if[0].nonempty}),
    .fatal(fatal),
    .lane_valid(lane_valid),
    .lane_desc(lane_desc),
    .list_frames(list_frames),
    .detach(detach),
    .pop(pop),
    .head(head),
    .drop_pop(drop_pop),
    .drop_pop_desc(drop_pop_desc),
    .slot_frames(slot_frames),
    .merge_grant(merge_grant),
    .merge_target(merge_target),
    .merge_valid(merge_valid),
    .merge_desc(merge_desc),
    .blocks_used(blocks_used),
    .tail_overflow(tail_overflow),
    .free_overrun(free_overrun),
    .unsent(unsent),
    .wb_free(u_store.ring_count_q),
    .wb_hit(u_store.hit_mark),
    .return_count(return_count)
);
