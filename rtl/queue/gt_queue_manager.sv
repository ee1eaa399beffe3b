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
  localparam int WAIT_CNT_W = $clog2(NUM_QUEUE_LISTS + 1);
  localparam int RECLAIM_W = PORT_W + DESC_W;

  typedef enum logic [2:0] {
    SLOT_IDLE  = 3'd0,
    SLOT_ASK   = 3'd1,
    SLOT_WAIT  = 3'd2,
    SLOT_MOVE  = 3'd3,
    SLOT_MERGE = 3'd4,
    SLOT_LOAD  = 3'd5
  } slot_state_e;

  // List wiring
  logic        [      NUM_LISTS-1:0][      NUM_LANES-1:0]              lane_valid;
  desc_t       [      NUM_LISTS-1:0][      NUM_LANES-1:0]              lane_desc;
  logic        [      NUM_LISTS-1:0][          POP_W-1:0]              pop_count;
  desc_t       [      NUM_LISTS-1:0][        MAX_POP-1:0]              head_desc;
  logic        [      NUM_LISTS-1:0][         FILL_W-1:0]              head_avail;
  logic        [      NUM_LISTS-1:0]                                   wr_take;
  // Gives are watched by the checker, the arbiter's takes drive the store
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [      NUM_LISTS-1:0]                                   wr_give;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      NUM_LISTS-1:0][        BLOCK_W-1:0]              wr_addr;
  block_t      [      NUM_LISTS-1:0]                                   wr_block;
  logic        [      NUM_LISTS-1:0]                                   waiting;
  // Slots are never taken, so their flags are left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [      NUM_LISTS-1:0]                                   urgent;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      NUM_LISTS-1:0][        BLOCK_W-1:0]              fresh_for;
  logic        [      NUM_LISTS-1:0][         FILL_W-1:0]              active_cnt;
  logic        [      NUM_LISTS-1:0]                                   rd_hold;
  logic        [      NUM_LISTS-1:0]                                   rd_req;
  logic        [      NUM_LISTS-1:0][        BLOCK_W-1:0]              rd_addr;
  logic        [      NUM_LISTS-1:0]                                   rd_grant;
  logic        [      NUM_LISTS-1:0]                                   rd_done;
  logic        [      NUM_LISTS-1:0]                                   rd_busy;
  logic        [      NUM_LISTS-1:0]                                   detach;
  logic        [      NUM_LISTS-1:0][        BLOCK_W-1:0]              spare_block;
  logic        [      NUM_LISTS-1:0]                                   load;
  list_state_t [      NUM_LISTS-1:0]                                   load_state;
  list_state_t [      NUM_LISTS-1:0]                                   state;
  logic        [      NUM_LISTS-1:0][     LANE_CNT_W-1:0]              lost;

  // Registered requests
  logic        [      NUM_PIPES-1:0]                                   enq_valid_q;
  qid_t        [      NUM_PIPES-1:0]                                   enq_qid_q;
  desc_t       [      NUM_PIPES-1:0]                                   enq_desc_q;
  logic        [      NUM_PORTS-1:0]                                   deq_valid_q;
  logic        [      NUM_PORTS-1:0][         QIDX_W-1:0]              deq_queue_q;
  deq_op_e     [      NUM_PORTS-1:0]                                   deq_op_q;

  // Dequeue results
  logic        [      NUM_PORTS-1:0]                                   deq_fire;
  desc_t       [      NUM_PORTS-1:0]                                   deq_desc;
  logic        [      NUM_PORTS-1:0]                                   redirect_valid;
  logic        [      NUM_PORTS-1:0]                                   redirect_stale;

  // Flush and slots
  logic        [      NUM_PORTS-1:0]                                   flush_active_q;
  logic        [      NUM_PORTS-1:0][          MAX_N-1:0]              flush_left_q;
  logic        [      NUM_PORTS-1:0]                                   flush_demote_q;
  logic        [      NUM_PORTS-1:0][     BE_CLASS_W-1:0]              flush_class_q;
  logic        [      NUM_PORTS-1:0]                                   flush_done_q;
  slot_state_e [      NUM_PORTS-1:0]                                   slot_state_q;
  logic        [      NUM_PORTS-1:0]                                   slot_stale_q;
  logic        [      NUM_PORTS-1:0]                                   slot_demote_q;
  logic        [      NUM_PORTS-1:0][     BE_CLASS_W-1:0]              slot_class_q;
  logic        [      NUM_PORTS-1:0][         LIST_W-1:0]              slot_target_q;
  logic        [      NUM_PORTS-1:0]                                   detach_flush;
  logic        [      NUM_PORTS-1:0][        CYCLE_W-1:0]              detach_index;
  logic        [      NUM_PORTS-1:0][        COUNT_W-1:0]              detached_frames;
  logic        [      NUM_PORTS-1:0]                                   decide_flush;
  logic        [      NUM_PORTS-1:0]                                   decide_stale;
  logic        [      NUM_PORTS-1:0]                                   detach_q;
  logic        [      NUM_PORTS-1:0]                                   detach_stale_q;
  logic        [      NUM_PORTS-1:0][           QIDX_W:0]              detach_local_q;
  logic        [      NUM_PORTS-1:0][          MAX_N-1:0][COUNT_W-1:0] peak_q;

  // Account requests
  logic        [      NUM_PORTS-1:0]                                   slot_ask;
  logic        [      NUM_PORTS-1:0]                                   slot_asked;
  logic        [      NUM_PORTS-1:0]                                   slot_chosen;
  logic        [      NUM_PORTS-1:0][        COUNT_W-1:0]              drop_acc_q;
  logic        [      NUM_PORTS-1:0][        COUNT_W-1:0]              drop_new;
  logic        [      NUM_PORTS-1:0]                                   acc_req;
  logic        [      NUM_PORTS-1:0]                                   acc_chosen;
  logic                                                                slot_req_valid;
  logic        [         PORT_W-1:0]                                   slot_req_port;
  logic                                                                acc_req_valid;
  logic        [         PORT_W-1:0]                                   acc_req_port;
  logic                                                                move_req_q;
  logic                                                                move_to_reclaim_q;
  logic        [         PORT_W-1:0]                                   move_port_q;
  logic        [     BE_CLASS_W-1:0]                                   move_cls_q;
  logic        [        COUNT_W-1:0]                                   move_cells_q;
  logic        [         PORT_W-1:0]                                   answer_port_q;

  // Merge lane
  logic        [      NUM_PORTS-1:0]                                   merge_req;
  logic        [      NUM_PORTS-1:0]                                   merge_grant;
  logic                                                                merge_any;
  logic        [         PORT_W-1:0]                                   merge_port;
  logic                                                                merge_pick;
  // The registered port selects the slot, so the one-hot pick is left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [      NUM_PORTS-1:0]                                   merge_pick_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [         PORT_W-1:0]                                   merge_pick_port;
  logic                                                                merge_turn_q;
  logic        [         LIST_W-1:0]                                   merge_target;
  logic        [          POP_W-1:0]                                   merge_count;
  logic        [      NUM_PORTS-1:0][         FILL_W-1:0]              merge_room;
  logic        [    MERGE_LANES-1:0]                                   merge_valid;
  desc_t       [    MERGE_LANES-1:0]                                   merge_desc;
  logic        [     WAIT_CNT_W-1:0]                                   waiting_count_q;
  logic                                                                merge_room_ok;

  // Reclaim engine
  logic        [      NUM_PORTS-1:0]                                   reclaim_req;
  logic        [      NUM_PORTS-1:0]                                   reclaim_grant;
  logic                                                                reclaim_any;
  logic        [         PORT_W-1:0]                                   reclaim_pick;
  logic                                                                reclaim_room;
  logic        [      RECLAIM_W-1:0]                                   reclaim_in;
  logic        [      RECLAIM_W-1:0]                                   reclaim_out;
  // The buffer's ready gives its room, so its count is left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [                1:0]                                   reclaim_count;
  /* verilator lint_on UNUSEDSIGNAL */
  desc_t                                                               reclaim_desc;

  // Block store
  logic        [      NUM_TAKES-1:0]                                   take_valid;
  logic        [      NUM_TAKES-1:0][NUM_QUEUE_LISTS-1:0]              take_list;
  logic        [      NUM_TAKES-1:0][        BLOCK_W-1:0]              take_addr;
  block_t      [      NUM_TAKES-1:0]                                   take_block;
  logic        [      NUM_TAKES-1:0][        BLOCK_W-1:0]              fresh_block;
  logic        [         TAKE_W-1:0]                                   take_room;
  logic        [     WB_COUNT_W-1:0]                                   wb_count;
  logic        [NUM_QUEUE_LISTS-1:0]                                   write_take;
  logic        [      NUM_LISTS-1:0]                                   read_grant;
  logic        [      NUM_LISTS-1:0]                                   rd_visible;
  logic        [      NUM_LISTS-1:0]                                   rd_short;
  logic                                                                read_valid;
  logic        [         LIST_W-1:0]                                   read_list;
  logic        [        BLOCK_W-1:0]                                   read_addr;
  logic                                                                done_valid;
  logic        [         LIST_W-1:0]                                   done_list;
  block_t                                                              done_block;
  logic        [        BLOCK_W-1:0]                                   done_next;
  logic                                                                done_bad;
  logic                                                                store_single;
  logic                                                                store_double;
  logic                                                                free_overrun;
  logic                                                                fatal_q;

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
    assign stale_drop_valid[p] = deq_fire[p] && (deq_op_q[p] == DEQ_DROP);
    assign stale_drop_bytes[p] = deq_desc[p].length;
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
        assign pop_count[L] = POP_W'(deq_fire[p] && (deq_queue_q[p] == QIDX_W'(i)));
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
    assign port_if[p].flush_done = flush_done_q[p];
  end

  // Pick the queue each port detaches next, and move it on the following clock
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_detach
    localparam int LIST0 = p * LISTS_PER_PORT;
    localparam int SLOT = SLOT_LIST0 + p;
    logic               flush_pick;
    logic [CYCLE_W-1:0] flush_index;
    logic               stale_pick;
    logic               stale_ready;
    logic [   QIDX_W:0] candidate;
    logic               candidate_valid;
    logic [COUNT_W-1:0] peak_found;
    logic               candidate_busy;

    always_comb begin
      flush_index = '0;
      for (int i = MAX_N - 1; i >= 0; i--) begin
        if (flush_left_q[p][i]) begin
          flush_index = CYCLE_W'(i);
        end
      end
    end

    assign flush_pick = (slot_state_q[p] == SLOT_IDLE) && (flush_left_q[p] != '0);
    assign stale_ready = (slot_state_q[p] == SLOT_IDLE) && !flush_active_q[p] &&
        (state[LIST0+STALE_INDEX].frames != '0);
    assign stale_pick = stale_ready && !port_if[p].flush_valid;
    assign candidate = flush_pick ? (QIDX_W + 1)'(flush_index) : (QIDX_W + 1)'(STALE_INDEX);

    // Hold off reads of the candidate from registered state only, so a flush request reaches no
    // read grant; a stale queue held for one clock longer than needed loses nothing
    assign candidate_valid = flush_pick || stale_ready;
    assign candidate_busy = flush_pick ? rd_busy[LIST0+int'(flush_index)] :
        rd_busy[LIST0+STALE_INDEX];

    // Decide once the candidate has no read in flight, holding off new reads until the move
    assign decide_flush[p] = flush_pick && !candidate_busy;
    assign decide_stale[p] = stale_pick && !candidate_busy;
    assign detach_index[p] = flush_index;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        detach_q[p] <= 1'b0;
        detach_stale_q[p] <= 1'b0;
        detach_local_q[p] <= '0;
      end else begin
        detach_q[p] <= decide_flush[p] || decide_stale[p];
        detach_stale_q[p] <= decide_stale[p];
        detach_local_q[p] <= candidate;
      end
    end

    assign detach_flush[p] = detach_q[p] && !detach_stale_q[p];

    for (genvar i = 0; i < LISTS_PER_PORT; i++) begin : g_hold
      assign rd_hold[LIST0+i] = (candidate_valid && (candidate == (QIDX_W + 1)'(i))) ||
          (detach_q[p] && (detach_local_q[p] == (QIDX_W + 1)'(i)));
      assign detach[LIST0+i] = detach_q[p] && (detach_local_q[p] == (QIDX_W + 1)'(i));
      assign spare_block[LIST0+i] = state[SLOT].chain_tail;
      assign load[LIST0+i] = 1'b0;
      assign load_state[LIST0+i] = '0;
    end

    // Move the registered list into the slot
    always_comb begin
      load_state[SLOT] = state[LIST0+STALE_INDEX];
      for (int i = 0; i < MAX_N; i++) begin
        if (detach_local_q[p] == (QIDX_W + 1)'(i)) begin
          load_state[SLOT] = state[LIST0+i];
        end
      end
    end

    assign rd_hold[SLOT] = 1'b0;
    assign detach[SLOT] = 1'b0;
    assign spare_block[SLOT] = '0;
    assign load[SLOT] = detach_q[p];
    assign detached_frames[p] = load_state[SLOT].frames;

    // Report the peak cells of a detached cycle queue
    for (genvar i = 0; i < MAX_N; i++) begin : g_peak
      logic [COUNT_W-1:0] current;
      assign current = state[LIST0+i].cells;
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          peak_q[p][i] <= '0;
        end else if (detach_flush[p] && (detach_local_q[p] == (QIDX_W + 1)'(i))) begin
          peak_q[p][i] <= '0;
        end else if (current > peak_q[p][i]) begin
          peak_q[p][i] <= current;
        end
      end
    end

    // Register the report, its compare would otherwise reach the port
    always_comb begin
      peak_found = peak_q[p][detach_local_q[p][CYCLE_W-1:0]];
      if (load_state[SLOT].cells > peak_found) begin
        peak_found = load_state[SLOT].cells;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        peak_valid[p] <= 1'b0;
      end else begin
        peak_valid[p] <= detach_flush[p];
      end
    end

    always_ff @(posedge clk) begin
      peak_cycle[p] <= detach_local_q[p][CYCLE_W-1:0];
      peak_cells[p] <= peak_found;
    end
  end

  // Track flushes and slots
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_slot
    localparam int SLOT = SLOT_LIST0 + p;
    localparam int LIST0 = p * LISTS_PER_PORT;
    logic [     MAX_N-1:0] left_next;
    logic                  flush_done_next;
    logic                  detached_empty;
    logic [BE_CLASS_W-1:0] stale_class;

    assign stale_class = cfg.port_cfg[p][cycle.bank[p]].demote_class;
    assign detached_empty = (detached_frames[p] == '0);

    // Signal done once the last decided detach has moved
    assign flush_done_next = flush_active_q[p] && (left_next == '0) && !decide_flush[p] &&
        !port_if[p].flush_valid;

    always_comb begin
      left_next = flush_left_q[p];
      if (decide_flush[p]) begin
        left_next[detach_index[p]] = 1'b0;
      end
      if (port_if[p].flush_valid) begin
        left_next = left_next | port_if[p].flush_mask;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flush_active_q[p] <= 1'b0;
        flush_left_q[p]   <= '0;
        flush_demote_q[p] <= 1'b0;
        flush_class_q[p]  <= '0;
        flush_done_q[p]   <= 1'b0;
      end else begin
        flush_left_q[p] <= left_next;
        flush_done_q[p] <= flush_done_next;
        if (port_if[p].flush_valid) begin
          flush_active_q[p] <= 1'b1;
          flush_demote_q[p] <= port_if[p].flush_demote;
          flush_class_q[p]  <= port_if[p].flush_class;
        end else if (flush_done_next) begin
          flush_active_q[p] <= 1'b0;
        end
      end
    end

    // Step the slot through its account move and merge
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_state_q[p]  <= SLOT_IDLE;
        slot_stale_q[p]  <= 1'b0;
        slot_demote_q[p] <= 1'b0;
        slot_class_q[p]  <= '0;
        slot_target_q[p] <= '0;
      end else begin
        case (slot_state_q[p])
          SLOT_IDLE: begin
            if (decide_flush[p] || decide_stale[p]) begin
              slot_state_q[p]  <= SLOT_LOAD;
              slot_stale_q[p]  <= decide_stale[p];
              slot_class_q[p]  <= decide_stale[p] ? stale_class : flush_class_q[p];
              slot_demote_q[p] <= decide_stale[p] || flush_demote_q[p];
            end
          end
          SLOT_LOAD: begin
            if (detached_empty) begin
              slot_state_q[p] <= SLOT_IDLE;
            end else if (slot_demote_q[p]) begin
              slot_state_q[p] <= SLOT_ASK;
            end else begin
              slot_state_q[p] <= SLOT_MOVE;
            end
          end
          SLOT_ASK: begin
            if (slot_chosen[p]) begin
              slot_state_q[p] <= SLOT_WAIT;
            end
          end
          SLOT_WAIT: begin
            if ((acct_move.grant || acct_move.deny) && (answer_port_q == PORT_W'(p))) begin
              if (acct_move.grant) begin
                slot_state_q[p]  <= SLOT_MERGE;
                slot_target_q[p] <= LIST_W'(LIST0 + NUM_BE_CLASSES + int'(slot_class_q[p]));
              end else begin
                slot_state_q[p] <= SLOT_MOVE;
              end
            end
          end
          SLOT_MOVE: begin
            if (slot_chosen[p]) begin
              slot_state_q[p]  <= SLOT_MERGE;
              slot_target_q[p] <= LIST_W'(LIST0 + DROP_INDEX);
            end
          end
          SLOT_MERGE: begin
            if (state[SLOT].frames == '0) begin
              slot_state_q[p] <= SLOT_IDLE;
            end
          end
          default: slot_state_q[p] <= SLOT_IDLE;
        endcase
      end
    end

    assign slot_ask[p]   = (slot_state_q[p] == SLOT_ASK) || (slot_state_q[p] == SLOT_MOVE);
    assign slot_asked[p] = (slot_state_q[p] == SLOT_ASK);
  end

  // Choose one account request a clock, slots first
  gt_qm_rr_arbiter #(
      .NUM(NUM_PORTS)
  ) u_slot_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .req(slot_ask),
      .advance(1'b1),
      .grant_valid(slot_req_valid),
      .grant(slot_chosen),
      .grant_index(slot_req_port)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_acc
    assign acc_req[p] = (drop_acc_q[p] != '0) && !slot_req_valid;

    // Sum cells of dropped heads until their reclaim move is sent
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        drop_acc_q[p] <= '0;
      end else if (acc_chosen[p]) begin
        drop_acc_q[p] <= drop_new[p];
      end else begin
        drop_acc_q[p] <= drop_acc_q[p] + drop_new[p];
      end
    end
  end

  gt_qm_rr_arbiter #(
      .NUM(NUM_PORTS)
  ) u_acc_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .req(acc_req),
      .advance(1'b1),
      .grant_valid(acc_req_valid),
      .grant(acc_chosen),
      .grant_index(acc_req_port)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      move_req_q <= 1'b0;
      move_to_reclaim_q <= 1'b0;
      move_port_q <= '0;
      move_cls_q <= '0;
      move_cells_q <= '0;
      answer_port_q <= '0;
    end else begin
      move_req_q <= slot_req_valid || acc_req_valid;
      answer_port_q <= move_port_q;
      if (slot_req_valid) begin
        move_to_reclaim_q <= !slot_asked[slot_req_port];
        move_port_q <= slot_req_port;
        move_cls_q <= slot_class_q[slot_req_port];
        move_cells_q <= state[SLOT_LIST0+int'(slot_req_port)].cells;
      end else if (acc_req_valid) begin
        move_to_reclaim_q <= 1'b1;
        move_port_q <= acc_req_port;
        move_cls_q <= '0;
        move_cells_q <= drop_acc_q[acc_req_port];
      end
    end
  end

  assign acct_move.req = move_req_q;
  assign acct_move.to_reclaim = move_to_reclaim_q;
  assign acct_move.port = move_port_q;
  assign acct_move.cls = move_cls_q;
  assign acct_move.from_shared = 1'b0;
  assign acct_move.cells = move_cells_q;

  // Report list outcomes
  always_comb begin
    list_drop_valid  = 1'b0;
    list_drop_port   = slot_req_port;
    list_drop_reason = slot_stale_q[slot_req_port] ? DROP_STALE : DROP_BOUNDARY;
    list_drop_frames = state[SLOT_LIST0+int'(slot_req_port)].frames;
    list_drop_bytes  = state[SLOT_LIST0+int'(slot_req_port)].bytes;
    if (slot_req_valid && !slot_asked[slot_req_port]) begin
      list_drop_valid = 1'b1;
    end
  end

  assign demote_valid  = acct_move.grant && (slot_state_q[answer_port_q] == SLOT_WAIT);
  assign demote_port   = answer_port_q;
  assign demote_frames = state[SLOT_LIST0+int'(answer_port_q)].frames;
  assign demote_bytes  = state[SLOT_LIST0+int'(answer_port_q)].bytes;

  // Count waiting blocks for the merge throttle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_count_q <= '0;
    end else begin
      waiting_count_q <= WAIT_CNT_W'($countones(waiting[NUM_QUEUE_LISTS-1:0]));
    end
  end

  // Merge only while at most one full block is held back, so merges never grow the backlog
  assign merge_room_ok = ((WB_COUNT_W + 1)'(waiting_count_q) + (WB_COUNT_W + 1)'(wb_count)) <=
      (WB_COUNT_W + 1)'(1);

  // Merge one slot a clock into its target, using only write bandwidth that enqueues leave
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_merge_req
    localparam int SLOT = SLOT_LIST0 + p;
    localparam int LIST0 = p * LISTS_PER_PORT;
    logic              target_waiting;
    logic [FILL_W-1:0] target_fill;

    // Look at the drop queue or the class queue the slot merges into
    always_comb begin
      if (slot_target_q[p] == LIST_W'(LIST0 + DROP_INDEX)) begin
        target_waiting = waiting[LIST0+DROP_INDEX];
        target_fill = active_cnt[LIST0+DROP_INDEX];
      end else begin
        target_waiting = waiting[LIST0+NUM_BE_CLASSES+int'(slot_class_q[p])];
        target_fill = active_cnt[LIST0+NUM_BE_CLASSES+int'(slot_class_q[p])];
      end
    end

    assign merge_req[p] = (slot_state_q[p] == SLOT_MERGE) && (head_avail[SLOT] != '0) &&
        !target_waiting && merge_room_ok;

    // Fill the target's active block at most to its end, so a block it fills leaves a short one
    always_comb begin
      merge_room[p] = FILL_W'(BLOCK_DESCS) - target_fill;
      if (merge_room[p] > FILL_W'(MERGE_LANES)) begin
        merge_room[p] = FILL_W'(MERGE_LANES);
      end
      if (merge_room[p] > head_avail[SLOT]) begin
        merge_room[p] = head_avail[SLOT];
      end
    end
  end

  // Choose the slot that merges on the next clock, so no arbitration reaches a list; the chosen
  // slot checks its request again when it merges
  gt_qm_rr_arbiter #(
      .NUM(NUM_PORTS)
  ) u_merge_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .req(merge_req),
      .advance(1'b1),
      .grant_valid(merge_pick),
      .grant(merge_pick_onehot),
      .grant_index(merge_pick_port)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_turn_q <= 1'b0;
      merge_port   <= '0;
    end else begin
      merge_turn_q <= merge_pick;
      merge_port   <= merge_pick_port;
    end
  end

  assign merge_any = merge_turn_q && merge_req[merge_port];
  always_comb begin
    merge_grant = '0;
    merge_grant[merge_port] = merge_any;
  end

  always_comb begin
    merge_target = slot_target_q[merge_port];
    merge_count  = POP_W'(merge_room[merge_port]);
    if (!merge_any) begin
      merge_count = '0;
    end
    for (int j = 0; j < MERGE_LANES; j++) begin
      merge_valid[j] = (POP_W'(j) < merge_count);
      merge_desc[j]  = head_desc[SLOT_LIST0+int'(merge_port)][j];
    end
  end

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
