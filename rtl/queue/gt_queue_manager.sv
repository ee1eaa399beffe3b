// Queue manager

module gt_queue_manager
  import gt_pkg::*;
  import gt_qm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    gt_enq_if.queue        enq,
    gt_queue_port_if.queue port_if  [NUM_PORTS],
    gt_acct_move_if.queue  acct_move,
    gt_reclaim_if.queue    reclaim,
    gt_cycle_if.user       cycle,
    gt_cfg_if.unit         cfg,

    // Queue counts
    output logic [NUM_QUEUES-1:0][COUNT_W-1:0] queue_frames,
    output logic [NUM_QUEUES-1:0][COUNT_W-1:0] queue_cells,
    output logic [NUM_QUEUES-1:0][BYTES_W-1:0] queue_bytes,

    // Peak cells of a cycle queue, reported at its detach
    output logic [NUM_PORTS-1:0]              peak_valid,
    output logic [NUM_PORTS-1:0][CYCLE_W-1:0] peak_cycle,
    output logic [NUM_PORTS-1:0][COUNT_W-1:0] peak_cells,

    // Drop, demotion and reclaim events
    output logic         [NUM_PORTS-1:0]            stale_drop_valid,
    output logic         [NUM_PORTS-1:0][LEN_W-1:0] stale_drop_bytes,
    output logic                                    list_drop_valid,
    output logic         [   PORT_W-1:0]            list_drop_port,
    output drop_reason_e                            list_drop_reason,
    output logic         [  COUNT_W-1:0]            list_drop_frames,
    output logic         [  BYTES_W-1:0]            list_drop_bytes,
    output logic                                    demote_valid,
    output logic         [   PORT_W-1:0]            demote_port,
    output logic         [  COUNT_W-1:0]            demote_frames,
    output logic         [  BYTES_W-1:0]            demote_bytes,
    output logic                                    reclaim_valid,
    output logic         [   PORT_W-1:0]            reclaim_port,
    output logic         [    LEN_W-1:0]            reclaim_bytes,

    // Health
    output logic [BLOCK_W:0] blocks_used,
    output logic             tail_overflow,
    output logic             block_overrun,
    output logic             ecc_single,
    output logic             ecc_double,
    output logic             fatal
);

  localparam int SLOT_LIST0 = NUM_QUEUE_LISTS;
  localparam int RECLAIM_W = PORT_W + DESC_W;

  // List wiring
  logic        [      NUM_LISTS-1:0][      NUM_LANES-1:0] lane_valid;
  desc_t       [      NUM_LISTS-1:0][      NUM_LANES-1:0] lane_desc;
  logic        [      NUM_LISTS-1:0][          POP_W-1:0] pop_count;
  desc_t       [      NUM_LISTS-1:0][        MAX_POP-1:0] head_desc;
  logic        [      NUM_LISTS-1:0][         FILL_W-1:0] head_avail;
  logic        [      NUM_LISTS-1:0]                      wr_take;
  // Gives are watched by the checker, the arbiter's takes drive the store
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [      NUM_LISTS-1:0]                      wr_give;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      NUM_LISTS-1:0][        BLOCK_W-1:0] wr_addr;
  block_t      [      NUM_LISTS-1:0]                      wr_block;
  logic        [      NUM_LISTS-1:0]                      waiting;
  // Slots are never taken, so their flags are left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [      NUM_LISTS-1:0]                      urgent;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      NUM_LISTS-1:0][        BLOCK_W-1:0] fresh_for;
  logic        [      NUM_LISTS-1:0][         FILL_W-1:0] active_cnt;
  logic        [      NUM_LISTS-1:0]                      rd_hold;
  logic        [      NUM_LISTS-1:0]                      rd_req;
  logic        [      NUM_LISTS-1:0][        BLOCK_W-1:0] rd_addr;
  logic        [      NUM_LISTS-1:0]                      rd_grant;
  logic        [      NUM_LISTS-1:0]                      rd_done;
  logic        [      NUM_LISTS-1:0]                      rd_busy;
  logic        [      NUM_LISTS-1:0]                      detach;
  logic        [      NUM_LISTS-1:0][        BLOCK_W-1:0] spare_block;
  logic        [      NUM_LISTS-1:0]                      load;
  list_state_t [      NUM_LISTS-1:0]                      load_state;
  list_state_t [      NUM_LISTS-1:0]                      state;
  logic        [      NUM_LISTS-1:0][     LANE_CNT_W-1:0] lost;

  // Registered requests
  logic        [      NUM_PIPES-1:0]                      enq_valid_q;
  qid_t        [      NUM_PIPES-1:0]                      enq_qid_q;
  desc_t       [      NUM_PIPES-1:0]                      enq_desc_q;
  logic        [      NUM_PORTS-1:0]                      deq_valid_q;
  logic        [      NUM_PORTS-1:0][         QIDX_W-1:0] deq_queue_q;
  deq_op_e     [      NUM_PORTS-1:0]                      deq_op_q;
  logic        [      NUM_PORTS-1:0][QUEUES_PER_PORT-1:0] deq_hit_q;

  // Dequeue results
  logic        [      NUM_PORTS-1:0]                      deq_fire;
  desc_t       [      NUM_PORTS-1:0]                      deq_desc;
  logic        [      NUM_PORTS-1:0]                      redirect_valid;
  logic        [      NUM_PORTS-1:0]                      redirect_stale;
  logic        [      NUM_PORTS-1:0][        COUNT_W-1:0] drop_new;

  // Detach slots
  logic        [      NUM_PORTS-1:0]                      flush_valid;
  logic        [      NUM_PORTS-1:0][          MAX_N-1:0] flush_mask;
  logic        [      NUM_PORTS-1:0]                      flush_demote;
  logic        [      NUM_PORTS-1:0][     BE_CLASS_W-1:0] flush_class;
  logic        [      NUM_PORTS-1:0]                      flush_done;
  logic        [      NUM_PORTS-1:0][     BE_CLASS_W-1:0] stale_class;
  logic        [      NUM_PORTS-1:0][         FILL_W-1:0] slot_avail;
  desc_t       [      NUM_PORTS-1:0][        MAX_POP-1:0] slot_head;

  // Merge lane
  logic        [      NUM_PORTS-1:0]                      merge_grant;
  logic        [         LIST_W-1:0]                      merge_target;
  logic        [          POP_W-1:0]                      merge_count;
  logic        [    MERGE_LANES-1:0]                      merge_valid;
  desc_t       [    MERGE_LANES-1:0]                      merge_desc;

  // Reclaim engine
  logic        [      NUM_PORTS-1:0]                      reclaim_req;
  logic        [      NUM_PORTS-1:0]                      reclaim_grant;
  logic                                                   reclaim_any;
  logic        [         PORT_W-1:0]                      reclaim_pick;
  logic                                                   reclaim_room;
  logic        [      RECLAIM_W-1:0]                      reclaim_in;
  logic        [      RECLAIM_W-1:0]                      reclaim_out;
  // The buffer's ready gives its room, so its count is left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [                1:0]                      reclaim_count;
  /* verilator lint_on UNUSEDSIGNAL */
  desc_t                                                  reclaim_desc;

  // Block store
  logic        [      NUM_TAKES-1:0]                      take_valid;
  logic        [      NUM_TAKES-1:0][NUM_QUEUE_LISTS-1:0] take_list;
  logic        [      NUM_TAKES-1:0][        BLOCK_W-1:0] take_addr;
  block_t      [      NUM_TAKES-1:0]                      take_block;
  logic        [      NUM_TAKES-1:0][        BLOCK_W-1:0] fresh_block;
  logic        [         TAKE_W-1:0]                      take_room;
  logic        [     WB_COUNT_W-1:0]                      wb_count;
  logic        [NUM_QUEUE_LISTS-1:0]                      write_take;
  logic        [      NUM_LISTS-1:0]                      read_grant;
  logic        [      NUM_LISTS-1:0]                      rd_visible;
  logic        [      NUM_LISTS-1:0]                      rd_short;
  logic                                                   read_valid;
  logic        [         LIST_W-1:0]                      read_list;
  logic        [        BLOCK_W-1:0]                      read_addr;
  logic                                                   done_valid;
  logic        [         LIST_W-1:0]                      done_list;
  block_t                                                 done_block;
  logic        [        BLOCK_W-1:0]                      done_next;
  logic                                                   done_bad;
  logic                                                   store_single;
  logic                                                   store_double;
  logic                                                   free_overrun;
  logic                                                   fatal_q;

  // Register enqueue and dequeue requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enq_valid_q <= '0;
    end else begin
      enq_valid_q <= enq.valid;
    end
  end

  always_ff @(posedge clk) begin
    enq_qid_q  <= enq.qid;
    enq_desc_q <= enq.desc;
  end

  // Take the dequeues straight from the schedulers, which register them
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_in
    assign deq_valid_q[p] = port_if[p].deq_valid;
    assign deq_queue_q[p] = port_if[p].deq_queue;
    assign deq_op_q[p]    = port_if[p].deq_op;

    // Decode the dequeued queue once, so no queue select reaches a list
    for (genvar i = 0; i < QUEUES_PER_PORT; i++) begin : g_hit
      assign deq_hit_q[p][i] = deq_valid_q[p] && (deq_queue_q[p] == QIDX_W'(i));
    end
  end

  // Apply dequeues and send dropped or demoted heads to the internal queues
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_deq
    localparam int LIST0 = p * LISTS_PER_PORT;
    assign deq_fire[p] = deq_valid_q[p] && (head_avail[LIST0+int'(deq_queue_q[p])] != '0);
    assign deq_desc[p] = head_desc[LIST0+int'(deq_queue_q[p])][0];
    assign redirect_valid[p] = deq_fire[p] && (deq_op_q[p] != DEQ_SEND);
    assign redirect_stale[p] = (deq_op_q[p] == DEQ_DEMOTE);
    assign drop_new[p] = (deq_fire[p] && (deq_op_q[p] == DEQ_DROP)) ?
        COUNT_W'(deq_desc[p].cells) : '0;

    // Report a dropped head a clock late, its queue select would otherwise reach the port
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stale_drop_valid[p] <= 1'b0;
      end else begin
        stale_drop_valid[p] <= deq_fire[p] && (deq_op_q[p] == DEQ_DROP);
      end
    end

    always_ff @(posedge clk) begin
      stale_drop_bytes[p] <= deq_desc[p].length;
    end
  end

  // Route lanes and pops to every list
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_route_port
    for (genvar i = 0; i < LISTS_PER_PORT; i++) begin : g_route_queue
      localparam int L = p * LISTS_PER_PORT + i;
      localparam logic [QID_W-1:0] QID = QID_W'(p * QUEUES_PER_PORT + i);

      always_comb begin
        lane_valid[L] = '0;
        lane_desc[L]  = '0;

        // Merge lanes reach best-effort queues and the drop queue
        if ((i >= NUM_BE_CLASSES) && (i <= DROP_INDEX)) begin
          for (int j = 0; j < MERGE_LANES; j++) begin
            lane_valid[L][MERGE_LANE0+j] = merge_valid[j] && (merge_target == LIST_W'(L));
            lane_desc[L][MERGE_LANE0+j]  = merge_desc[j];
          end
        end

        // Admission lanes reach the visible queues
        if (i < QUEUES_PER_PORT) begin
          for (int k = 0; k < NUM_PIPES; k++) begin
            lane_valid[L][ENQ_LANE0+k] = enq_valid_q[k] && (enq_qid_q[k] == QID);
            lane_desc[L][ENQ_LANE0+k]  = enq_desc_q[k];
          end
        end

        // Redirected heads reach the drop and stale queues
        if (i == DROP_INDEX) begin
          lane_valid[L][REDIRECT_LANE] = redirect_valid[p] && !redirect_stale[p];
          lane_desc[L][REDIRECT_LANE]  = deq_desc[p];
        end
        if (i == STALE_INDEX) begin
          lane_valid[L][REDIRECT_LANE] = redirect_valid[p] && redirect_stale[p];
          lane_desc[L][REDIRECT_LANE]  = deq_desc[p];
        end
      end

      // Pop the scheduler's dequeues and the reclaim engine's takes
      if (i < QUEUES_PER_PORT) begin : g_pop_visible
        assign pop_count[L] = POP_W'(deq_hit_q[p][i] && (head_avail[L] != '0));
      end else if (i == DROP_INDEX) begin : g_pop_drop
        assign pop_count[L] = POP_W'(reclaim_grant[p]);
      end else begin : g_pop_stale
        assign pop_count[L] = '0;
      end

      assign wr_take[L] = write_take[L];
    end
  end

  // Slots take no lanes and are popped by the merge
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_route_slot
    assign lane_valid[SLOT_LIST0+p] = '0;
    assign lane_desc[SLOT_LIST0+p] = '0;
    assign pop_count[SLOT_LIST0+p] = merge_grant[p] ? merge_count : '0;
    assign wr_take[SLOT_LIST0+p] = 1'b0;
  end

  // Lists
  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_list
    gt_qm_list #(
        .RESET_BLOCK(BLOCK_W'(l)),
        .URGENT_FILL(((l < NUM_QUEUE_LISTS) && (l % LISTS_PER_PORT >= QUEUES_PER_PORT)) ?
                     SLOW_URGENT_FILL : FAST_URGENT_FILL)
    ) u_list (
        .clk(clk),
        .rst_n(rst_n),
        .lane_valid(lane_valid[l]),
        .lane_desc(lane_desc[l]),
        .pop_count(pop_count[l]),
        .head_desc(head_desc[l]),
        .head_avail(head_avail[l]),
        .wr_take(wr_take[l]),
        .fresh_block(fresh_for[l]),
        .wr_give(wr_give[l]),
        .wr_addr(wr_addr[l]),
        .wr_block(wr_block[l]),
        .waiting(waiting[l]),
        .urgent(urgent[l]),
        .active_cnt(active_cnt[l]),
        .rd_hold(rd_hold[l]),
        .rd_req(rd_req[l]),
        .rd_addr(rd_addr[l]),
        .rd_grant(rd_grant[l]),
        .rd_done(rd_done[l]),
        .rd_bad(done_bad),
        .rd_block(done_block),
        .rd_next(done_next),
        .rd_busy(rd_busy[l]),
        .detach(detach[l]),
        .spare_block(spare_block[l]),
        .load(load[l]),
        .load_state(load_state[l]),
        .state(state[l]),
        .lost(lost[l])
    );
  end

  // Show heads to the schedulers
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_heads
    for (genvar i = 0; i < QUEUES_PER_PORT; i++) begin : g_head
      localparam int L = p * LISTS_PER_PORT + i;
      assign port_if[p].head[i] = head_desc[L][0];
      assign port_if[p].nonempty[i] = (head_avail[L] != '0);
      assign queue_frames[p*QUEUES_PER_PORT+i] = state[L].frames;
      assign queue_cells[p*QUEUES_PER_PORT+i] = state[L].cells;
      assign queue_bytes[p*QUEUES_PER_PORT+i] = state[L].bytes;
    end
    assign port_if[p].flush_done = flush_done[p];
  end


  // Detach queues into slots, move their accounts and merge them
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_slot_in
    assign flush_valid[p]  = port_if[p].flush_valid;
    assign flush_mask[p]   = port_if[p].flush_mask;
    assign flush_demote[p] = port_if[p].flush_demote;
    assign flush_class[p]  = port_if[p].flush_class;
    assign stale_class[p]  = cfg.port_cfg[p][cycle.bank[p]].demote_class;
    assign slot_avail[p]   = head_avail[SLOT_LIST0+p];
    assign slot_head[p]    = head_desc[SLOT_LIST0+p];
  end

  gt_qm_detach u_detach (
      .clk(clk),
      .rst_n(rst_n),
      .flush_valid(flush_valid),
      .flush_mask(flush_mask),
      .flush_demote(flush_demote),
      .flush_class(flush_class),
      .flush_done(flush_done),
      .stale_class(stale_class),
      .state(state),
      .rd_busy(rd_busy),
      .active_cnt(active_cnt),
      .waiting(waiting),
      .wb_count(wb_count),
      .rd_hold(rd_hold),
      .detach(detach),
      .spare_block(spare_block),
      .load(load),
      .load_state(load_state),
      .slot_avail(slot_avail),
      .slot_head(slot_head),
      .merge_grant(merge_grant),
      .merge_count(merge_count),
      .merge_target(merge_target),
      .merge_valid(merge_valid),
      .merge_desc(merge_desc),
      .drop_new(drop_new),
      .acct_move(acct_move),
      .peak_valid(peak_valid),
      .peak_cycle(peak_cycle),
      .peak_cells(peak_cells),
      .list_drop_valid(list_drop_valid),
      .list_drop_port(list_drop_port),
      .list_drop_reason(list_drop_reason),
      .list_drop_frames(list_drop_frames),
      .list_drop_bytes(list_drop_bytes),
      .demote_valid(demote_valid),
      .demote_port(demote_port),
      .demote_frames(demote_frames),
      .demote_bytes(demote_bytes)
  );

  // Hand drop queue heads to the buffer manager through a two-entry buffer, so ready
  // reaches no list
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_reclaim_req
    assign reclaim_req[p] = (head_avail[p*LISTS_PER_PORT+DROP_INDEX] != '0) && reclaim_room;
  end

  gt_qm_rr_arbiter #(
      .NUM(NUM_PORTS)
  ) u_reclaim_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .req(reclaim_req),
      .advance(1'b1),
      .grant_valid(reclaim_any),
      .grant(reclaim_grant),
      .grant_index(reclaim_pick)
  );

  assign reclaim_in = {reclaim_pick, head_desc[int'(reclaim_pick)*LISTS_PER_PORT+DROP_INDEX][0]};

  gt_fifo #(
      .WIDTH(RECLAIM_W),
      .DEPTH(2)
  ) u_reclaim_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(reclaim_any),
      .push_ready(reclaim_room),
      .push_data(reclaim_in),
      .pop_valid(reclaim.valid),
      .pop_ready(reclaim.ready),
      .pop_data(reclaim_out),
      .count(reclaim_count)
  );

  assign {reclaim_port, reclaim_desc} = reclaim_out;
  assign reclaim.port = reclaim_port;
  assign reclaim.desc = reclaim_desc;
  assign reclaim_valid = reclaim.valid && reclaim.ready;
  assign reclaim_bytes = reclaim_desc.length;

  // Take waiting blocks into the write-back buffer, urgent ones first, judged on registered state
  // only so that no dequeue reaches a take
  gt_qm_write_arbiter u_write_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .waiting(waiting[NUM_QUEUE_LISTS-1:0]),
      .urgent(urgent[NUM_QUEUE_LISTS-1:0]),
      .detach(detach[NUM_QUEUE_LISTS-1:0]),
      .room(take_room),
      .take_valid(take_valid),
      .take_list(take_list),
      .take(write_take)
  );

  // Gather each taken block and hand its list the free block that becomes its link
  always_comb begin
    for (int k = 0; k < NUM_TAKES; k++) begin
      take_addr[k]  = '0;
      take_block[k] = '0;
      for (int l = 0; l < NUM_QUEUE_LISTS; l++) begin
        take_addr[k]  = take_addr[k] | (take_list[k][l] ? wr_addr[l] : '0);
        take_block[k] = take_block[k] | (take_list[k][l] ? wr_block[l] : '0);
      end
    end
  end

  always_comb begin
    fresh_for = '0;
    for (int l = 0; l < NUM_QUEUE_LISTS; l++) begin
      for (int k = 0; k < NUM_TAKES; k++) begin
        fresh_for[l] = fresh_for[l] | (take_list[k][l] ? fresh_block[k] : '0);
      end
    end
  end

  // Grant one prefetch read a clock, visible queues with short heads first
  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_read_tier
    assign rd_visible[l] = (l < NUM_QUEUE_LISTS) && ((l % LISTS_PER_PORT) < QUEUES_PER_PORT);
    assign rd_short[l]   = (head_avail[l] <= FILL_W'(SHORT_HEAD));
  end

  gt_qm_read_arbiter u_read_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .req(rd_req),
      .visible(rd_visible),
      .short_head(rd_short),
      .grant_valid(read_valid),
      .grant(read_grant),
      .grant_index(read_list)
  );

  assign rd_grant = read_grant;

  always_comb begin
    read_addr = '0;
    for (int l = 0; l < NUM_LISTS; l++) begin
      read_addr = read_addr | (read_grant[l] ? rd_addr[l] : '0);
    end
  end
  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_done
    assign rd_done[l] = done_valid && (done_list == LIST_W'(l));
  end

  gt_qm_block_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .take_valid(take_valid),
      .take_addr(take_addr),
      .take_block(take_block),
      .fresh_block(fresh_block),
      .take_room(take_room),
      .wb_count(wb_count),
      .rd_valid(read_valid),
      .rd_list(read_list),
      .rd_addr(read_addr),
      .done_valid(done_valid),
      .done_list(done_list),
      .done_block(done_block),
      .done_next(done_next),
      .done_bad(done_bad),
      .inject_valid(cfg.inject_valid && (cfg.inject_mem == MEM_BLOCK)),
      .inject_double(cfg.inject_double),
      .blocks_used(blocks_used),
      .ecc_single(store_single),
      .ecc_double(store_double),
      .free_overrun(free_overrun)
  );

  // Report health
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fatal_q <= 1'b0;
    end else if (store_double || free_overrun) begin
      fatal_q <= 1'b1;
    end
  end

  // Report a lost descriptor on the clock after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_overflow <= 1'b0;
    end else begin
      tail_overflow <= |lost;
    end
  end

  assign block_overrun = free_overrun;
  assign ecc_single = store_single;
  assign ecc_double = store_double;
  assign fatal = fatal_q;

endmodule
