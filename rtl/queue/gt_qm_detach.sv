// Detach slots of the queue manager

module gt_qm_detach
  import gt_pkg::*;
  import gt_qm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Flush requests of the schedulers
    input  logic [NUM_PORTS-1:0]                 flush_valid,
    input  logic [NUM_PORTS-1:0][     MAX_N-1:0] flush_mask,
    input  logic [NUM_PORTS-1:0]                 flush_demote,
    input  logic [NUM_PORTS-1:0][BE_CLASS_W-1:0] flush_class,
    output logic [NUM_PORTS-1:0]                 flush_done,

    // Demote class of a stale queue in each port's active bank
    input logic [NUM_PORTS-1:0][BE_CLASS_W-1:0] stale_class,

    // State of the lists. Only cycle and stale queues are detached, and slots merge only into
    // drop and class queues, so parts of these go unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input list_state_t [ NUM_LISTS-1:0]             state,
    input logic        [ NUM_LISTS-1:0]             rd_busy,
    input logic        [ NUM_LISTS-1:0][FILL_W-1:0] active_cnt,
    input logic        [ NUM_LISTS-1:0]             waiting,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [WB_COUNT_W-1:0]             wb_count,

    // Detach a list into its port's slot
    output logic        [NUM_LISTS-1:0]              rd_hold,
    output logic        [NUM_LISTS-1:0]              detach,
    output logic        [NUM_LISTS-1:0][BLOCK_W-1:0] spare_block,
    output logic        [NUM_LISTS-1:0]              load,
    output list_state_t [NUM_LISTS-1:0]              load_state,

    // Heads of the slots, merged into their target
    input  logic  [  NUM_PORTS-1:0][ FILL_W-1:0] slot_avail,
    input  desc_t [  NUM_PORTS-1:0][MAX_POP-1:0] slot_head,
    output logic  [  NUM_PORTS-1:0]              merge_grant,
    output logic  [      POP_W-1:0]              merge_count,
    output logic  [     LIST_W-1:0]              merge_target,
    output logic  [MERGE_LANES-1:0]              merge_valid,
    output desc_t [MERGE_LANES-1:0]              merge_desc,

    // Cells of heads dropped by each port this clock
    input logic [NUM_PORTS-1:0][COUNT_W-1:0] drop_new,

    gt_acct_move_if.queue acct_move,

    // Peak cells of a cycle queue, reported at its detach
    output logic [NUM_PORTS-1:0]              peak_valid,
    output logic [NUM_PORTS-1:0][CYCLE_W-1:0] peak_cycle,
    output logic [NUM_PORTS-1:0][COUNT_W-1:0] peak_cells,

    // Outcomes of detached lists
    output logic                       list_drop_valid,
    output logic         [ PORT_W-1:0] list_drop_port,
    output drop_reason_e               list_drop_reason,
    output logic         [COUNT_W-1:0] list_drop_frames,
    output logic         [BYTES_W-1:0] list_drop_bytes,
    output logic                       demote_valid,
    output logic         [ PORT_W-1:0] demote_port,
    output logic         [COUNT_W-1:0] demote_frames,
    output logic         [BYTES_W-1:0] demote_bytes
);

  localparam int SLOT_LIST0 = NUM_QUEUE_LISTS;
  localparam int WAIT_CNT_W = $clog2(NUM_QUEUE_LISTS + 1);

  typedef enum logic [2:0] {
    SLOT_IDLE  = 3'd0,
    SLOT_ASK   = 3'd1,
    SLOT_WAIT  = 3'd2,
    SLOT_MOVE  = 3'd3,
    SLOT_MERGE = 3'd4,
    SLOT_LOAD  = 3'd5
  } slot_state_e;

  // Flush and slots
  logic        [ NUM_PORTS-1:0]                              flush_active_q;
  logic        [ NUM_PORTS-1:0][     MAX_N-1:0]              flush_left_q;
  logic        [ NUM_PORTS-1:0]                              flush_demote_q;
  logic        [ NUM_PORTS-1:0][BE_CLASS_W-1:0]              flush_class_q;
  logic        [ NUM_PORTS-1:0]                              flush_done_q;
  slot_state_e [ NUM_PORTS-1:0]                              slot_state_q;
  logic        [ NUM_PORTS-1:0]                              slot_stale_q;
  logic        [ NUM_PORTS-1:0]                              slot_demote_q;
  logic        [ NUM_PORTS-1:0][BE_CLASS_W-1:0]              slot_class_q;
  logic        [ NUM_PORTS-1:0][    LIST_W-1:0]              slot_target_q;
  logic        [ NUM_PORTS-1:0]                              detach_flush;
  logic        [ NUM_PORTS-1:0][   CYCLE_W-1:0]              detach_index;
  logic        [ NUM_PORTS-1:0][   COUNT_W-1:0]              detached_frames;
  logic        [ NUM_PORTS-1:0]                              decide_flush;
  logic        [ NUM_PORTS-1:0]                              decide_stale;
  logic        [ NUM_PORTS-1:0]                              detach_q;
  logic        [ NUM_PORTS-1:0]                              detach_stale_q;
  logic        [ NUM_PORTS-1:0][      QIDX_W:0]              detach_local_q;
  logic        [ NUM_PORTS-1:0][     MAX_N-1:0][COUNT_W-1:0] peak_q;

  // Account requests
  logic        [ NUM_PORTS-1:0]                              slot_ask;
  logic        [ NUM_PORTS-1:0]                              slot_asked;
  logic        [ NUM_PORTS-1:0]                              slot_chosen;
  logic        [ NUM_PORTS-1:0][   COUNT_W-1:0]              drop_acc_q;
  logic        [ NUM_PORTS-1:0]                              acc_req;
  logic        [ NUM_PORTS-1:0]                              acc_chosen;
  logic                                                      slot_req_valid;
  logic        [    PORT_W-1:0]                              slot_req_port;
  logic                                                      acc_req_valid;
  logic        [    PORT_W-1:0]                              acc_req_port;
  logic                                                      move_req_q;
  logic                                                      move_to_reclaim_q;
  logic        [    PORT_W-1:0]                              move_port_q;
  logic        [BE_CLASS_W-1:0]                              move_cls_q;
  logic        [   COUNT_W-1:0]                              move_cells_q;
  logic        [    PORT_W-1:0]                              answer_port_q;

  // Merge lane
  logic        [ NUM_PORTS-1:0]                              merge_req;
  logic                                                      merge_any;
  logic        [    PORT_W-1:0]                              merge_port;
  logic                                                      merge_pick;
  // The registered port selects the slot, so the one-hot pick is left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ NUM_PORTS-1:0]                              merge_pick_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    PORT_W-1:0]                              merge_pick_port;
  logic                                                      merge_turn_q;
  logic        [ NUM_PORTS-1:0][    FILL_W-1:0]              merge_room;
  logic        [WAIT_CNT_W-1:0]                              waiting_count_q;
  logic                                                      merge_room_ok;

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
    assign stale_pick = stale_ready && !flush_valid[p];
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
    logic [MAX_N-1:0] left_next;
    logic             flush_done_next;
    logic             detached_empty;

    assign detached_empty = (detached_frames[p] == '0);

    // Signal done once the last decided detach has moved
    assign flush_done_next = flush_active_q[p] && (left_next == '0) && !decide_flush[p] &&
        !flush_valid[p];

    always_comb begin
      left_next = flush_left_q[p];
      if (decide_flush[p]) begin
        left_next[detach_index[p]] = 1'b0;
      end
      if (flush_valid[p]) begin
        left_next = left_next | flush_mask[p];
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
        if (flush_valid[p]) begin
          flush_active_q[p] <= 1'b1;
          flush_demote_q[p] <= flush_demote[p];
          flush_class_q[p]  <= flush_class[p];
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
              slot_class_q[p]  <= decide_stale[p] ? stale_class[p] : flush_class_q[p];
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

    assign merge_req[p] = (slot_state_q[p] == SLOT_MERGE) && (slot_avail[p] != '0) &&
        !target_waiting && merge_room_ok;

    // Fill the target's active block at most to its end, so a block it fills leaves a short one
    always_comb begin
      merge_room[p] = FILL_W'(BLOCK_DESCS) - target_fill;
      if (merge_room[p] > FILL_W'(MERGE_LANES)) begin
        merge_room[p] = FILL_W'(MERGE_LANES);
      end
      if (merge_room[p] > slot_avail[p]) begin
        merge_room[p] = slot_avail[p];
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
      merge_desc[j]  = slot_head[merge_port][j];
    end
  end

  assign flush_done = flush_done_q;

endmodule
