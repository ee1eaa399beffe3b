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

    // Demote class of a stale list in each port's active bank
    input logic [NUM_PORTS-1:0][BE_CLASS_W-1:0] stale_class,

    // Lists that can be detached or merged into
    input detached_t [NUM_QUEUE_LISTS-1:0] list_state,
    input logic      [     WB_COUNT_W-1:0] unsent,
    input logic                            push_few,
    input logic      [      NUM_PORTS-1:0] land_next,

    // Detach a list into its port's slot, writing its tail block
    output logic [NUM_QUEUE_LISTS-1:0] detach,
    output logic                       detach_push,

    // Block reads of the slots' chains
    output logic [NUM_PORTS-1:0]                 read_req,
    output logic [NUM_PORTS-1:0][BLOCK_W-1:0]    read_block,
    input  logic [NUM_PORTS-1:0]                 read_grant,
    input  logic [NUM_PORTS-1:0]                 land_valid,
    input  block_t                               land_data,
    input  logic [  BLOCK_W-1:0]                 land_block,
    input  logic [  BLOCK_W-1:0]                 land_link,
    output logic                                 land_free,

    // Merge lane, placed the clock after its grant
    output logic  [  NUM_PORTS-1:0] merge_grant,
    output logic  [     LIST_W-1:0] merge_target,
    output logic  [MERGE_LANES-1:0] merge_valid,
    output desc_t [MERGE_LANES-1:0] merge_desc,
    output logic  [NUM_QUEUE_LISTS-1:0][MERGE_LANES-1:0] merge_lane_valid,
    output desc_t [NUM_PORTS-1:0][MERGE_LANES-1:0] merge_lane_desc,
    output logic  [  NUM_PORTS-1:0] slot_busy,
    output logic  [  NUM_PORTS-1:0][COUNT_W-1:0] slot_frames,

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

  typedef enum logic [2:0] {
    SLOT_IDLE  = 3'd0,
    SLOT_PICK  = 3'd1,
    SLOT_LOAD  = 3'd2,
    SLOT_ASK   = 3'd3,
    SLOT_WAIT  = 3'd4,
    SLOT_MOVE  = 3'd5,
    SLOT_MERGE = 3'd6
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
  logic        [ NUM_PORTS-1:0][    QIDX_W:0]                slot_local_q;
  detached_t   [ NUM_PORTS-1:0]                              slot_q;
  logic        [ NUM_PORTS-1:0]                              decide_flush;
  logic        [ NUM_PORTS-1:0]                              decide_stale;
  logic        [ NUM_PORTS-1:0]                              skip_flush;
  logic        [ NUM_PORTS-1:0][   CYCLE_W-1:0]              detach_index;
  logic        [ NUM_PORTS-1:0][    QIDX_W:0]                local_next;
  logic                                                      move_any_next;
  logic        [ NUM_PORTS-1:0]                              move_grant_next;
  logic                                                      move_any;
  logic        [ NUM_PORTS-1:0]                              move_grant;
  logic        [NUM_QUEUE_LISTS-1:0]                         detach_q;
  // The one-hot grant selects the slot, so the index is left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    PORT_W-1:0]                              move_port;
  /* verilator lint_on UNUSEDSIGNAL */
  detached_t   [ NUM_PORTS-1:0]                              moving;
  logic        [ NUM_PORTS-1:0][     MAX_N-1:0][COUNT_W-1:0] peak_q;
  logic        [ NUM_PORTS-1:0]                              peak_report;
  logic        [ NUM_PORTS-1:0][   CYCLE_W-1:0]              peak_index;
  logic                                                      slot_op_ok;
  logic        [ NUM_PORTS-1:0]                              pick_next;

  // Merge reader, one staged block a slot
  logic        [ NUM_PORTS-1:0][   BLOCK_W-1:0]              next_block_q;
  logic        [ NUM_PORTS-1:0][   INDEX_W-1:0]              next_index_q;
  logic        [ NUM_PORTS-1:0]                              more_q;
  logic        [ NUM_PORTS-1:0]                              inflight_q;
  logic        [ NUM_PORTS-1:0]                              stage_valid_q;
  block_t      [ NUM_PORTS-1:0]                              stage_q;
  logic        [ NUM_PORTS-1:0][    FILL_W-1:0]              stage_rd_q;
  logic        [ NUM_PORTS-1:0][    FILL_W-1:0]              stage_end_q;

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
  logic        [ NUM_PORTS-1:0][    FILL_W-1:0]              merge_room;
  logic        [    FILL_W-1:0]                              merge_count;
  logic                                                      merge_fire;
  logic        [ NUM_PORTS-1:0]                              merge_take;
  logic        [    FILL_W-1:0]                              merge_placed_q;

  // Merges only use write-back writes that fills leave free. A merge is placed the clock after
  // its grant, so the grant also needs at most one push now, which keeps the unsent count of the
  // placing clock at the limit
  assign slot_op_ok = (unsent <= WB_COUNT_W'(UNSENT_LIMIT)) && push_few;

  // Pick the list each port detaches next
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pick
    localparam int LIST0 = p * LISTS_PER_PORT;
    logic               flush_pick;
    logic [CYCLE_W-1:0] flush_index;
    logic               stale_ready;

    always_comb begin
      flush_index = '0;
      for (int i = MAX_N - 1; i >= 0; i--) begin
        if (flush_left_q[p][i]) begin
          flush_index = CYCLE_W'(i);
        end
      end
    end

    assign flush_pick = (slot_state_q[p] == SLOT_IDLE) && (flush_left_q[p] != '0);
    assign stale_ready = (slot_state_q[p] == SLOT_IDLE) && !flush_active_q[p] && !flush_valid[p] &&
        (list_state[LIST0+STALE_INDEX].frames != '0);

    // A queue without frames needs no move and is left in place
    assign decide_flush[p] = flush_pick && (list_state[LIST0+int'(flush_index)].frames != '0);
    assign skip_flush[p] = flush_pick && (list_state[LIST0+int'(flush_index)].frames == '0);
    assign decide_stale[p] = stale_ready;
    assign detach_index[p] = flush_index;

    // Find the slots that will ask to move on the next clock, which no merge may meet
    assign pick_next[p] = ((slot_state_q[p] == SLOT_IDLE) && (decide_flush[p] || decide_stale[p])) ||
        ((slot_state_q[p] == SLOT_PICK) && !move_grant[p]);

    // Name the list of the slot on the next clock
    always_comb begin
      local_next[p] = slot_local_q[p];
      if ((slot_state_q[p] == SLOT_IDLE) && (decide_flush[p] || decide_stale[p])) begin
        local_next[p] = decide_stale[p] ? (QIDX_W + 1)'(STALE_INDEX) : (QIDX_W + 1)'(detach_index[p]);
      end
    end

    always_comb begin
      moving[p] = list_state[LIST0+STALE_INDEX];
      for (int i = 0; i < MAX_N; i++) begin
        if (slot_local_q[p] == (QIDX_W + 1)'(i)) begin
          moving[p] = list_state[LIST0+i];
        end
      end
    end

    // Only cycle queues and the stale list are ever detached, each by a flop of its own
    for (genvar i = 0; i < LISTS_PER_PORT; i++) begin : g_detach
      if ((i < MAX_N) || (i == STALE_INDEX)) begin : g_can
        always_ff @(posedge clk) begin
          if (!rst_n) begin
            detach_q[LIST0+i] <= 1'b0;
          end else begin
            detach_q[LIST0+i] <= move_grant_next[p] && (local_next[p] == (QIDX_W + 1)'(i));
          end
        end
      end else begin : g_never
        assign detach_q[LIST0+i] = 1'b0;
      end
    end

    // Report the peak cells of a cycle queue of the mask, moved or found empty
    assign peak_report[p] = (move_grant[p] && !slot_stale_q[p]) || skip_flush[p];
    assign peak_index[p] = skip_flush[p] ? detach_index[p] : slot_local_q[p][CYCLE_W-1:0];

    for (genvar i = 0; i < MAX_N; i++) begin : g_peak
      logic [COUNT_W-1:0] current;
      assign current = list_state[LIST0+i].cells;
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          peak_q[p][i] <= '0;
        end else if (peak_report[p] && (peak_index[p] == CYCLE_W'(i))) begin
          peak_q[p][i] <= '0;
        end else if (current > peak_q[p][i]) begin
          peak_q[p][i] <= current;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        peak_valid[p] <= 1'b0;
      end else begin
        peak_valid[p] <= peak_report[p];
      end
    end

    // Register the report, its compare would otherwise reach the port
    always_ff @(posedge clk) begin
      logic [COUNT_W-1:0] found;
      found = peak_q[p][peak_index[p]];
      if (list_state[LIST0+int'(peak_index[p])].cells > found) begin
        found = list_state[LIST0+int'(peak_index[p])].cells;
      end
      peak_cycle[p] <= peak_index[p];
      peak_cells[p] <= found;
    end
  end

  // One move a clock over the ports. A slot asks to move on every clock it waits in SLOT_PICK,
  // which is known a clock ahead, so the grant is chosen from the slots that will wait and
  // registered, and no arbiter sits before the detach
  gt_qm_rr_arbiter #(
      .NUM(NUM_PORTS)
  ) u_move_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .req(pick_next),
      .advance(1'b1),
      .grant_valid(move_any_next),
      .grant(move_grant_next),
      .grant_index(move_port)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      move_any <= 1'b0;
      move_grant <= '0;
    end else begin
      move_any <= move_any_next;
      move_grant <= move_grant_next;
    end
  end

  assign detach = detach_q;
  assign detach_push = move_any;

  // Track flushes and slots
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_slot
    localparam int LIST0 = p * LISTS_PER_PORT;
    logic [MAX_N-1:0] left_next;
    logic             flush_done_next;
    logic             merged;

    // Signal done on the clock the last queue of the mask moves, or once it was found empty
    assign flush_done_next = flush_active_q[p] && (left_next == '0) && !flush_valid[p] &&
        ((slot_state_q[p] != SLOT_PICK) || move_grant[p]) &&
        !((slot_state_q[p] == SLOT_IDLE) && (decide_flush[p] || skip_flush[p]));

    always_comb begin
      left_next = flush_left_q[p];
      if (decide_flush[p] || skip_flush[p]) begin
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

    // The slot is empty once every block of its chain has been read and every descriptor merged
    assign merged = (slot_q[p].frames == '0) && !more_q[p] && !inflight_q[p] && !stage_valid_q[p];

    // Step the slot through its move, account request and merge
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_state_q[p]  <= SLOT_IDLE;
        slot_stale_q[p]  <= 1'b0;
        slot_demote_q[p] <= 1'b0;
        slot_class_q[p]  <= '0;
        slot_target_q[p] <= '0;
        slot_local_q[p]  <= '0;
      end else begin
        slot_local_q[p] <= local_next[p];
        case (slot_state_q[p])
          SLOT_IDLE: begin
            if (decide_flush[p] || decide_stale[p]) begin
              slot_state_q[p]  <= SLOT_PICK;
              slot_stale_q[p]  <= decide_stale[p];
              slot_class_q[p]  <= decide_stale[p] ? stale_class[p] : flush_class_q[p];
              slot_demote_q[p] <= decide_stale[p] || flush_demote_q[p];
            end
          end
          SLOT_PICK: begin
            if (move_grant[p]) begin
              slot_state_q[p] <= SLOT_LOAD;
            end
          end
          SLOT_LOAD: begin
            if (slot_demote_q[p]) begin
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
            if (merged) begin
              slot_state_q[p] <= SLOT_IDLE;
            end
          end
          default: slot_state_q[p] <= SLOT_IDLE;
        endcase
      end
    end

    assign slot_ask[p]   = (slot_state_q[p] == SLOT_ASK) || (slot_state_q[p] == SLOT_MOVE);
    assign slot_asked[p] = (slot_state_q[p] == SLOT_ASK);
    assign slot_busy[p]  = (slot_state_q[p] != SLOT_IDLE);
    assign slot_frames[p] = slot_q[p].frames;

    // Hold the detached list and read its chain block by block
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_q[p].frames <= '0;
        slot_q[p].cells <= '0;
        slot_q[p].bytes <= '0;
        more_q[p] <= 1'b0;
        inflight_q[p] <= 1'b0;
        stage_valid_q[p] <= 1'b0;
      end else if (move_grant[p]) begin
        slot_q[p] <= moving[p];
        next_block_q[p] <= moving[p].read_block;
        next_index_q[p] <= moving[p].read_index;
        more_q[p] <= 1'b1;
        inflight_q[p] <= 1'b0;
        stage_valid_q[p] <= 1'b0;
      end else begin
        if (read_grant[p]) begin
          inflight_q[p] <= 1'b1;
        end
        if (land_valid[p]) begin
          inflight_q[p] <= 1'b0;
          stage_q[p] <= land_data;
          stage_rd_q[p] <= FILL_W'(next_index_q[p]);
          stage_end_q[p] <= (land_block == slot_q[p].last_block) ? slot_q[p].last_fill :
              FILL_W'(BLOCK_DESCS);
          stage_valid_q[p] <= 1'b1;
          more_q[p] <= (land_block != slot_q[p].last_block);
          next_block_q[p] <= land_link;
          next_index_q[p] <= '0;
        end else if (stage_valid_q[p] && (stage_rd_q[p] >= stage_end_q[p])) begin
          stage_valid_q[p] <= 1'b0;
        end
        if (merge_take[p] && merge_fire) begin
          stage_rd_q[p] <= stage_rd_q[p] + merge_count;
        end
        if (merge_grant[p]) begin
          slot_q[p].frames <= slot_q[p].frames - COUNT_W'(merge_placed_q);
        end
      end
    end

    assign read_req[p] = (slot_state_q[p] == SLOT_MERGE) && more_q[p] && !inflight_q[p] &&
        !stage_valid_q[p];
    assign read_block[p] = next_block_q[p];
  end

  // The stage gives its block back once the block has landed
  assign land_free = |land_valid;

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
        move_cells_q <= slot_q[slot_req_port].cells;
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
    list_drop_frames = slot_q[slot_req_port].frames;
    list_drop_bytes  = slot_q[slot_req_port].bytes;
    if (slot_req_valid && !slot_asked[slot_req_port]) begin
      list_drop_valid = 1'b1;
    end
  end

  assign demote_valid  = acct_move.grant && (slot_state_q[answer_port_q] == SLOT_WAIT);
  assign demote_port   = answer_port_q;
  assign demote_frames = slot_q[answer_port_q].frames;
  assign demote_bytes  = slot_q[answer_port_q].bytes;

  // Merge one slot a clock into its target, within the room of the target's tail block
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_merge_req
    localparam int LIST0 = p * LISTS_PER_PORT;
    logic [FILL_W-1:0] target_fill;
    logic [FILL_W-1:0] left;

    // Read the fill of the target among the port's own lists that merges reach
    always_comb begin
      target_fill = list_state[LIST0+DROP_INDEX].last_fill;
      for (int i = NUM_BE_CLASSES; i < DROP_INDEX; i++) begin
        if (slot_target_q[p] == LIST_W'(LIST0 + i)) begin
          target_fill = list_state[LIST0+i].last_fill;
        end
      end
    end
    assign left = stage_end_q[p] - stage_rd_q[p];

    assign merge_req[p] = (slot_state_q[p] == SLOT_MERGE) && stage_valid_q[p] &&
        (stage_rd_q[p] < stage_end_q[p]) && !(|pick_next) && !land_next[p];

    always_comb begin
      merge_room[p] = FILL_W'(BLOCK_DESCS) - target_fill;
      if (merge_room[p] > FILL_W'(MERGE_LANES)) begin
        merge_room[p] = FILL_W'(MERGE_LANES);
      end
      if (merge_room[p] > left) begin
        merge_room[p] = left;
      end
    end
  end

  gt_qm_rr_arbiter #(
      .NUM(NUM_PORTS)
  ) u_merge_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .req(merge_req),
      .advance(slot_op_ok),
      .grant_valid(merge_any),
      .grant(merge_take),
      .grant_index(merge_port)
  );
  assign merge_fire  = merge_any && slot_op_ok;
  assign merge_count = merge_fire ? merge_room[merge_port] : '0;

  // Register the merge lanes, so that placement and write-back allocation start from flops. The
  // room was taken from the tail fill of the granting clock, and the enqueues of that clock may
  // move the fill, so a merge can complete the target's tail block and start the next one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_grant <= '0;
      merge_valid <= '0;
      merge_placed_q <= '0;
    end else begin
      merge_grant <= merge_fire ? merge_take : '0;
      merge_placed_q <= merge_count;
      for (int j = 0; j < MERGE_LANES; j++) begin
        merge_valid[j] <= (FILL_W'(j) < merge_count);
      end
    end
  end

  always_ff @(posedge clk) begin
    merge_target <= slot_target_q[merge_port];
    for (int j = 0; j < MERGE_LANES; j++) begin
      merge_desc[j] <= stage_q[merge_port][INDEX_W'(stage_rd_q[merge_port])+INDEX_W'(j)];
    end
  end

  // Give every target list its own lane valid flops, and copy the lanes per port, so that the
  // first lanes of placement start from a flop at each list and no lane drives every list. The
  // granted port's room is the merge count, because the grant is one-hot
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_merge_out
    localparam int LIST0 = p * LISTS_PER_PORT;

    for (genvar i = 0; i < LISTS_PER_PORT; i++) begin : g_hit
      if ((i >= NUM_BE_CLASSES) && (i <= DROP_INDEX)) begin : g_target
        always_ff @(posedge clk) begin
          if (!rst_n) begin
            merge_lane_valid[LIST0+i] <= '0;
          end else begin
            for (int j = 0; j < MERGE_LANES; j++) begin
              merge_lane_valid[LIST0+i][j] <= merge_fire && merge_take[p] &&
                  (slot_target_q[p] == LIST_W'(LIST0 + i)) && (FILL_W'(j) < merge_room[p]);
            end
          end
        end
      end else begin : g_never
        assign merge_lane_valid[LIST0+i] = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (merge_fire && merge_take[p]) begin
        for (int j = 0; j < MERGE_LANES; j++) begin
          merge_lane_desc[p][j] <= stage_q[p][INDEX_W'(stage_rd_q[p])+INDEX_W'(j)];
        end
      end
    end
  end

  assign flush_done = flush_done_q;

endmodule
