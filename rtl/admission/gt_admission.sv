// Admission and buffer accounts

module gt_admission
  import gt_pkg::*;
#(
    localparam int ACCT_W = CELL_CNT_W + 2
) (
    input logic clk,
    input logic rst_n,

    gt_decision_if.admission   decision  [NUM_PIPES],
    gt_store_if.admission      store,
    gt_cell_event_if.admission cell_event,
    gt_acct_move_if.admission  acct_move,
    gt_enq_if.admission        enq,
    gt_cfg_if.unit             cfg,

    // Verdict events
    output logic         [NUM_PIPES-1:0]             drop_valid,
    output logic         [NUM_PIPES-1:0][PORT_W-1:0] drop_port,
    output drop_reason_e [NUM_PIPES-1:0]             drop_reason,
    output logic         [NUM_PIPES-1:0][ LEN_W-1:0] drop_bytes,
    output logic         [NUM_PIPES-1:0]             admit_valid,

    // Accounts
    output logic signed [    ACCT_W-1:0]                                 inflight_cells,
    output logic        [ NUM_PORTS-1:0][        ACCT_W-1:0]             reserve_used,
    output logic signed [    ACCT_W-1:0]                                 shared_used,
    output logic        [ NUM_PORTS-1:0][NUM_BE_CLASSES-1:0][ACCT_W-1:0] class_used,
    output logic        [ NUM_PORTS-1:0][        ACCT_W-1:0]             reclaim_cells,
    output logic        [CELL_CNT_W-1:0]                                 group_floor,
    output logic                                                         align_error
);

  localparam int DELAY = LAT_DECISION - LAT_WFRAME;
  localparam int ENQ_WAIT = LAT_ENQUEUE - LAT_DECISION - 2;
  localparam int ENQ_RING = 128;
  localparam int ENQ_RING_W = $clog2(ENQ_RING);
  localparam int PLACE_DEPTH = 128;
  localparam int SHORT_BYTES = 3 * BEAT_BYTES;

  typedef logic signed [ACCT_W-1:0] acct_value_t;
  localparam int NUM_FREE_SRC = 2 * NUM_PIPES + 1;
  localparam int THRESH_W = ACCT_W + 3;
  localparam logic [ALPHA_W-1:0] ALPHA_MAX = ALPHA_W'(ALPHA_BIAS + 3);

  // Stage 0: pair decisions with stored frames
  logic         [     NUM_PIPES-1:0][         DELAY-1:0]                     record_valid_q;
  logic         [     NUM_PIPES-1:0]                                         dec_valid;
  decision_t    [     NUM_PIPES-1:0]                                         dec;
  logic         [     NUM_PIPES-1:0]                                         rec_valid;
  logic         [     NUM_PIPES-1:0]                                         paired;
  logic         [     NUM_PIPES-1:0]                                         charged;
  logic         [     NUM_PIPES-1:0]                                         is_detnet;
  logic         [     NUM_PIPES-1:0][        ACCT_W-1:0]                     cells;
  logic         [     NUM_PIPES-1:0][        ACCT_W-1:0]                     need_reserve;
  logic         [     NUM_PIPES-1:0][        ACCT_W-1:0]                     need_shared;
  logic         [     NUM_PIPES-1:0][        ACCT_W-1:0]                     need_class;
  acct_value_t  [     NUM_PIPES-1:0]                                         avail_shared;
  logic         [     NUM_PORTS-1:0][        ACCT_W-1:0]                     charge_reserve;
  logic         [        ACCT_W-1:0]                                         charge_shared;
  logic         [     NUM_PORTS-1:0][NUM_BE_CLASSES-1:0][        ACCT_W-1:0] charge_class;
  logic         [        ACCT_W-1:0]                                         charge_total;
  drop_reason_e [     NUM_PIPES-1:0]                                         early_reason;

  // Stage 1 registers
  logic         [     NUM_PIPES-1:0]                                         s1_dec_valid_q;
  logic         [     NUM_PIPES-1:0]                                         s1_rec_valid_q;
  logic         [     NUM_PIPES-1:0]                                         s1_charged_q;
  logic         [     NUM_PIPES-1:0]                                         s1_detnet_q;
  logic         [     NUM_PIPES-1:0][        ACCT_W-1:0]                     s1_cells_q;
  logic         [     NUM_PIPES-1:0][        ACCT_W-1:0]                     s1_need_reserve_q;
  logic         [     NUM_PIPES-1:0][        ACCT_W-1:0]                     s1_need_shared_q;
  logic         [     NUM_PIPES-1:0][        ACCT_W-1:0]                     s1_need_class_q;
  acct_value_t  [     NUM_PIPES-1:0]                                         s1_avail_q;
  drop_reason_e [     NUM_PIPES-1:0]                                         s1_reason_q;
  decision_t    [     NUM_PIPES-1:0]                                         s1_dec_q;
  logic         [     NUM_PORTS-1:0][        ACCT_W-1:0]                     s1_charge_reserve_q;
  logic         [        ACCT_W-1:0]                                         s1_charge_shared_q;
  logic         [     NUM_PORTS-1:0][NUM_BE_CLASSES-1:0][        ACCT_W-1:0] s1_charge_class_q;
  logic         [        ACCT_W-1:0]                                         s1_charge_total_q;

  // Checks
  logic         [     NUM_PIPES-1:0]                                         admit;
  drop_reason_e [     NUM_PIPES-1:0]                                         reason;
  logic                                                                      move_check;
  logic                                                                      move_ok;
  logic         [        ACCT_W-1:0]                                         move_cells;
  logic                                                                      group_ok_q;

  // Stage 2 registers
  logic         [     NUM_PIPES-1:0]                                         s2_dec_valid_q;
  logic         [     NUM_PIPES-1:0]                                         s2_rec_valid_q;
  logic         [     NUM_PIPES-1:0]                                         s2_admit_q;
  logic         [     NUM_PIPES-1:0]                                         s2_refund_q;
  logic         [     NUM_PIPES-1:0]                                         s2_detnet_q;
  logic         [     NUM_PIPES-1:0][        ACCT_W-1:0]                     s2_cells_q;
  drop_reason_e [     NUM_PIPES-1:0]                                         s2_reason_q;
  decision_t    [     NUM_PIPES-1:0]                                         s2_dec_q;
  logic                                                                      answer_grant_q;
  logic                                                                      answer_deny_q;
  logic         [        PORT_W-1:0]                                         answer_port_q;
  logic         [    BE_CLASS_W-1:0]                                         answer_cls_q;
  logic         [        ACCT_W-1:0]                                         answer_cells_q;

  // Accounts and their deltas from the previous clock
  logic signed  [        ACCT_W-1:0]                                         inflight_q;
  acct_value_t  [     NUM_PORTS-1:0]                                         reserve_q;
  logic signed  [        ACCT_W-1:0]                                         shared_q;
  acct_value_t  [     NUM_PORTS-1:0][NUM_BE_CLASSES-1:0]                     class_q;
  acct_value_t  [     NUM_PORTS-1:0]                                         reclaim_q;
  logic signed  [        ACCT_W-1:0]                                         delta_inflight_q;
  acct_value_t  [     NUM_PORTS-1:0]                                         delta_reserve_q;
  logic signed  [        ACCT_W-1:0]                                         delta_shared_q;
  acct_value_t  [     NUM_PORTS-1:0][NUM_BE_CLASSES-1:0]                     delta_class_q;
  acct_value_t  [     NUM_PORTS-1:0]                                         delta_reclaim_q;
  logic signed  [        ACCT_W-1:0]                                         delta_inflight;
  acct_value_t  [     NUM_PORTS-1:0]                                         delta_reserve;
  logic signed  [        ACCT_W-1:0]                                         delta_shared;
  acct_value_t  [     NUM_PORTS-1:0][NUM_BE_CLASSES-1:0]                     delta_class;
  acct_value_t  [     NUM_PORTS-1:0]                                         delta_reclaim;

  // Settings and group floor
  logic         [     NUM_PORTS-1:0]                                         port_enable_q;
  logic         [     NUM_PORTS-1:0][     RESERVE_W-1:0]                     reserve_cells_q;
  logic         [     RESERVE_W-1:0]                                         shared_cells_q;
  logic         [NUM_BE_CLASSES-1:0][       ALPHA_W-1:0]                     alpha_log2_q;
  logic         [        ACCT_W+2:0]                                         floor_q;
  logic         [        ACCT_W+2:0]                                         headroom_q;
  logic         [     NUM_PORTS-1:0][        ACCT_W+2:0]                     slack_q;

  // Refunds
  logic         [     NUM_PIPES-1:0][     NUM_PORTS-1:0]                     s2_reserve_hot_q;
  logic         [     NUM_PIPES-1:0][     NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] s2_class_hot_q;
  logic         [     NUM_PIPES-1:0][        ACCT_W-1:0]                     lane_refund;
  logic         [        ACCT_W-1:0]                                         refund_total;
  logic         [     NUM_PORTS-1:0][        ACCT_W-1:0]                     refund_reserve;
  logic         [        ACCT_W-1:0]                                         refund_shared;
  logic         [     NUM_PORTS-1:0][NUM_BE_CLASSES-1:0][        ACCT_W-1:0] refund_class;
  acct_value_t  [     NUM_PIPES-1:0]                                         excess;
  acct_value_t  [     NUM_PIPES-1:0]                                         excess_q;
  logic         [     NUM_PIPES-1:0]                                         excess_shared_q;
  logic         [     NUM_PIPES-1:0][     NUM_PORTS-1:0]                     excess_reserve_hot_q;
  logic         [     NUM_PIPES-1:0][     NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] excess_class_hot_q;

  // Enqueue delay and placement records
  typedef struct packed {
    qid_t                     qid;
    logic [LEN_W-1:0]         length;
    logic [TAG_W-1:0]         tag;
    tag_loc_t                 tag_loc;
    logic                     detnet;
    logic [FRAME_CELLS_W-1:0] cells;
  } hold_t;

  logic    [ENQ_RING_W-1:0]                              enq_time;
  logic    [ENQ_RING_W-1:0]                              due_index;
  logic    [ NUM_PIPES-1:0][               ENQ_RING-1:0] enq_due_q;
  hold_t   [ NUM_PIPES-1:0]                              hold_in;
  hold_t   [ NUM_PIPES-1:0]                              hold_out;
  logic    [ NUM_PIPES-1:0]                              enq_due;
  logic    [ NUM_PIPES-1:0]                              enq_fire;
  logic    [ NUM_PIPES-1:0]                              place_ready;
  logic    [ NUM_PIPES-1:0]                              place_held;
  wframe_t [ NUM_PIPES-1:0]                              place_head;

  // Records held per lane, seen only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [ NUM_PIPES-1:0][$clog2(PLACE_DEPTH + 1)-1:0] place_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Return alpha times the free shared cells, with alpha a power of two
  function automatic logic [THRESH_W-1:0] class_threshold(input logic signed [ACCT_W-1:0] free,
                                                          input logic [ALPHA_W-1:0] code_in);
    logic [ ALPHA_W-1:0] code;
    logic [THRESH_W-1:0] base;
    code = (code_in > ALPHA_MAX) ? ALPHA_MAX : code_in;
    base = (free < 0) ? '0 : THRESH_W'(free);
    if (code >= ALPHA_W'(ALPHA_BIAS)) begin
      return base << (code - ALPHA_W'(ALPHA_BIAS));
    end
    return base >> (ALPHA_W'(ALPHA_BIAS) - code);
  endfunction

  // Return whether a class usage passes its threshold
  function automatic logic over_threshold(input logic signed [ACCT_W-1:0] used,
                                          input logic [THRESH_W-1:0] threshold);
    logic signed [THRESH_W:0] wide;
    wide = (THRESH_W + 1)'(used);
    return wide > $signed({1'b0, threshold});
  endfunction

  // Return the cells a frame's length alone gives: one for up to three beats, else ceil((B + 3) / 4)
  function automatic logic [FRAME_CELLS_W-1:0] frame_cells(input logic [LEN_W-1:0] length);
    logic [LEN_W:0] sum;
    sum = (LEN_W + 1)'(length) + (LEN_W + 1)'(BEAT_BYTES * (BEATS_PER_CELL + 3) - 1);
    if (length <= LEN_W'(SHORT_BYTES)) begin
      return FRAME_CELLS_W'(1);
    end
    return FRAME_CELLS_W'(sum >> $clog2(CELL_BYTES));
  endfunction

  // Delay frame-end pulses to the decision point
  for (genvar k = 0; k < NUM_PIPES; k++) begin : g_delay
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        record_valid_q[k] <= '0;
      end else begin
        record_valid_q[k] <= {record_valid_q[k][DELAY-2:0], store.frame_valid[k]};
      end
    end

    assign rec_valid[k] = record_valid_q[k][DELAY-1];
    assign dec_valid[k] = decision[k].valid;
    assign dec[k] = decision[k].decision;
  end

  // Build requests
  always_comb begin
    for (int k = 0; k < NUM_PIPES; k++) begin
      paired[k] = dec_valid[k] && rec_valid[k];
      is_detnet[k] = dec[k].detnet;
      cells[k] = ACCT_W'(frame_cells(dec[k].length));
      if (dec[k].drop != DROP_NONE) begin
        early_reason[k] = dec[k].drop;
      end else if (!port_enable_q[dec[k].port]) begin
        early_reason[k] = DROP_PORT_DISABLED;
      end else begin
        early_reason[k] = DROP_NONE;
      end
      charged[k] = paired[k] && (early_reason[k] == DROP_NONE);
    end
  end

  // Sum the cells of earlier lanes on each account
  always_comb begin
    charge_reserve = '0;
    charge_shared  = '0;
    charge_class   = '0;
    charge_total   = '0;
    for (int k = 0; k < NUM_PIPES; k++) begin
      need_reserve[k] = cells[k];
      need_shared[k]  = cells[k];
      need_class[k]   = cells[k];
      for (int j = 0; j < k; j++) begin
        if (charged[j] && is_detnet[j] && (dec[j].port == dec[k].port)) begin
          need_reserve[k] = need_reserve[k] + cells[j];
        end
        if (charged[j] && !is_detnet[j]) begin
          need_shared[k] = need_shared[k] + cells[j];
          if ((dec[j].port == dec[k].port) && (dec[j].index == dec[k].index)) begin
            need_class[k] = need_class[k] + cells[j];
          end
        end
      end
      avail_shared[k] = $signed(ACCT_W'(shared_cells_q)) - $signed(need_shared[k] - cells[k]);
    end

    // Sum each account's charges with fixed indices, so every sum is a parallel adder
    for (int k = 0; k < NUM_PIPES; k++) begin
      if (charged[k]) begin
        charge_total = charge_total + cells[k];
      end
      if (charged[k] && !is_detnet[k]) begin
        charge_shared = charge_shared + cells[k];
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_PIPES; k++) begin
        if (charged[k] && is_detnet[k] && (dec[k].port == PORT_W'(p))) begin
          charge_reserve[p] = charge_reserve[p] + cells[k];
        end
      end
      for (int b = 0; b < NUM_BE_CLASSES; b++) begin
        for (int k = 0; k < NUM_PIPES; k++) begin
          if (charged[k] && !is_detnet[k] && (dec[k].port == PORT_W'(p)) &&
              (dec[k].index == BE_CLASS_W'(b))) begin
            charge_class[p][b] = charge_class[p][b] + cells[k];
          end
        end
      end
    end
  end

  // Register stage 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_dec_valid_q <= '0;
      s1_rec_valid_q <= '0;
      s1_charged_q <= '0;
      s1_charge_reserve_q <= '0;
      s1_charge_shared_q <= '0;
      s1_charge_class_q <= '0;
      s1_charge_total_q <= '0;
    end else begin
      s1_dec_valid_q <= dec_valid;
      s1_rec_valid_q <= rec_valid;
      s1_charged_q <= charged;
      s1_charge_reserve_q <= charge_reserve;
      s1_charge_shared_q <= charge_shared;
      s1_charge_class_q <= charge_class;
      s1_charge_total_q <= charge_total;
    end
  end

  always_ff @(posedge clk) begin
    s1_detnet_q <= is_detnet;
    s1_cells_q <= cells;
    s1_need_reserve_q <= need_reserve;
    s1_need_shared_q <= need_shared;
    s1_need_class_q <= need_class;
    s1_avail_q <= avail_shared;
    s1_reason_q <= early_reason;
    s1_dec_q <= dec;
  end

  // Check lanes against the accounts at the start of the clock
  always_comb begin
    for (int k = 0; k < NUM_PIPES; k++) begin
      logic signed [ACCT_W-1:0] free;
      logic [THRESH_W-1:0] threshold;
      logic [PORT_W-1:0] port;
      logic [BE_CLASS_W-1:0] cls;
      port = s1_dec_q[k].port;
      cls = s1_dec_q[k].index;
      free = s1_avail_q[k] - shared_q;
      threshold = class_threshold(free, alpha_log2_q[cls]);
      admit[k] = 1'b0;
      reason[k] = s1_reason_q[k];
      if (s1_charged_q[k]) begin
        if (s1_detnet_q[k]) begin
          if (reserve_q[port] + $signed(
                  s1_need_reserve_q[k]
              ) <= $signed(
                  ACCT_W'(reserve_cells_q[port])
              )) begin
            admit[k] = 1'b1;
          end else begin
            reason[k] = DROP_RESERVE_FULL;
          end
        end else if (!group_ok_q || (shared_q + $signed(
                s1_need_shared_q[k]
            ) > $signed(
                ACCT_W'(shared_cells_q)
            ))) begin
          reason[k] = DROP_POOL_FULL;
        end else if (over_threshold(
                class_q[port][cls] + $signed(s1_need_class_q[k]), threshold
            )) begin
          reason[k] = DROP_CLASS_THRESHOLD;
        end else begin
          admit[k] = 1'b1;
        end
      end
    end
  end

  // Check a demotion after the four lanes
  always_comb begin
    logic signed [ACCT_W-1:0] free;
    logic [THRESH_W-1:0] threshold;
    move_cells = ACCT_W'(acct_move.cells);
    move_check = acct_move.req && !acct_move.to_reclaim;
    free = $signed(ACCT_W'(shared_cells_q)) - $signed(s1_charge_shared_q) - shared_q;
    threshold = class_threshold(free, alpha_log2_q[acct_move.cls]);
    move_ok = (shared_q + $signed(
        s1_charge_shared_q + move_cells
    ) <= $signed(
        ACCT_W'(shared_cells_q)
    )) && !over_threshold(
      class_q[acct_move.port][acct_move.cls] + $signed(
          s1_charge_class_q[acct_move.port][acct_move.cls] + move_cells
      ),
      threshold
    );
  end

  // Keep each group's share of unused reserves and headroom free of best effort
  always_ff @(posedge clk) begin
    logic signed [ACCT_W+2:0] headroom;
    logic [ACCT_W+2:0] slack_sum;
    headroom  = (ACCT_W + 3)'(BUF_CELLS) - (ACCT_W + 3)'(shared_cells_q);
    slack_sum = headroom_q;
    for (int p = 0; p < NUM_PORTS; p++) begin
      headroom  = headroom - (ACCT_W + 3)'(reserve_cells_q[p]);
      slack_sum = slack_sum + slack_q[p];
    end
    if (!rst_n) begin
      headroom_q <= '0;
      slack_q <= '0;
      floor_q <= '0;
    end else begin
      headroom_q <= (headroom < 0) ? '0 : headroom;
      for (int p = 0; p < NUM_PORTS; p++) begin
        slack_q[p] <= (reserve_q[p] < $signed(ACCT_W'(reserve_cells_q[p]))) ?
            (ACCT_W + 3)'(reserve_cells_q[p]) - (ACCT_W + 3)'(reserve_q[p]) : '0;
      end
      floor_q <= slack_sum >> 2;
    end
  end

  // Compare every group with the floor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_ok_q <= 1'b0;
    end else begin
      group_ok_q <= 1'b1;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if ((ACCT_W + 3)'(cell_event.group_free[g]) < floor_q) begin
          group_ok_q <= 1'b0;
        end
      end
    end
  end

  assign group_floor = CELL_CNT_W'(floor_q);

  // Copy the pool settings into flops, also in reset so that the first clock after it sees them
  always_ff @(posedge clk) begin
    port_enable_q <= cfg.global_cfg.port_enable;
    reserve_cells_q <= cfg.global_cfg.reserve_cells;
    shared_cells_q <= cfg.global_cfg.shared_cells;
    alpha_log2_q <= cfg.global_cfg.alpha_log2;
  end

  // Register verdicts and answers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_dec_valid_q <= '0;
      s2_rec_valid_q <= '0;
      s2_admit_q <= '0;
      s2_refund_q <= '0;
      answer_grant_q <= 1'b0;
      answer_deny_q <= 1'b0;
    end else begin
      s2_dec_valid_q <= s1_dec_valid_q;
      s2_rec_valid_q <= s1_rec_valid_q;
      s2_admit_q <= admit;
      s2_refund_q <= s1_charged_q & ~admit;
      answer_grant_q <= move_check && move_ok;
      answer_deny_q <= move_check && !move_ok;
    end
  end

  // Decode each lane's account ahead of its refund
  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_PIPES; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        s2_reserve_hot_q[k][p] <= s1_detnet_q[k] && (s1_dec_q[k].port == PORT_W'(p));
        for (int b = 0; b < NUM_BE_CLASSES; b++) begin
          s2_class_hot_q[k][p][b] <= !s1_detnet_q[k] && (s1_dec_q[k].port == PORT_W'(p)) &&
              (s1_dec_q[k].index == BE_CLASS_W'(b));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    s2_detnet_q <= s1_detnet_q;
    s2_cells_q <= s1_cells_q;
    s2_reason_q <= reason;
    s2_dec_q <= s1_dec_q;
    answer_port_q <= acct_move.port;
    answer_cls_q <= acct_move.cls;
    answer_cells_q <= move_cells;
  end

  assign acct_move.grant = answer_grant_q;
  assign acct_move.deny  = answer_deny_q;

  // Gather allocations, frees and moves for the next update, one parallel sum per account
  always_comb begin
    delta_inflight = '0;
    delta_reserve = '0;
    delta_shared = '0;
    delta_class = '0;
    delta_reclaim = '0;
    for (int k = 0; k < NUM_PIPES; k++) begin
      delta_inflight = delta_inflight + $signed(ACCT_W'(cell_event.alloc_cells[k]));
    end
    for (int src = 0; src < NUM_FREE_SRC; src++) begin
      if (cell_event.free_valid[src] && (cell_event.free_acct[src].kind == ACCT_INFLIGHT)) begin
        delta_inflight = delta_inflight - $signed(ACCT_W'(cell_event.free_cells[src]));
      end
      if (cell_event.free_valid[src] && (cell_event.free_acct[src].kind == ACCT_SHARED)) begin
        delta_shared = delta_shared - $signed(ACCT_W'(cell_event.free_cells[src]));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int src = 0; src < NUM_FREE_SRC; src++) begin
        if (cell_event.free_valid[src] && (cell_event.free_acct[src].port == PORT_W'(p))) begin
          if (cell_event.free_acct[src].kind == ACCT_RESERVE) begin
            delta_reserve[p] = delta_reserve[p] - $signed(ACCT_W'(cell_event.free_cells[src]));
          end
          if (cell_event.free_acct[src].kind == ACCT_RECLAIM) begin
            delta_reclaim[p] = delta_reclaim[p] - $signed(ACCT_W'(cell_event.free_cells[src]));
          end
        end
      end
      for (int b = 0; b < NUM_BE_CLASSES; b++) begin
        for (int src = 0; src < NUM_FREE_SRC; src++) begin
          if (cell_event.free_valid[src] && (cell_event.free_acct[src].kind == ACCT_SHARED) &&
              (cell_event.free_acct[src].port == PORT_W'(p)) &&
              (cell_event.free_acct[src].cls == BE_CLASS_W'(b))) begin
            delta_class[p][b] = delta_class[p][b] - $signed(ACCT_W'(cell_event.free_cells[src]));
          end
        end
      end

      // Reclaim moves leave the reserve or the shared pool
      if (acct_move.port == PORT_W'(p)) begin

        if (acct_move.req && acct_move.to_reclaim) begin
          delta_reclaim[p] = delta_reclaim[p] + $signed(move_cells);
          if (!acct_move.from_shared) begin
            delta_reserve[p] = delta_reserve[p] - $signed(move_cells);
          end
        end
        for (int b = 0; b < NUM_BE_CLASSES; b++) begin
          if ((acct_move.cls == BE_CLASS_W'(b)) && acct_move.req && acct_move.to_reclaim &&
              acct_move.from_shared) begin
            delta_class[p][b] = delta_class[p][b] - $signed(move_cells);
          end
        end
      end
    end
    if (acct_move.req && acct_move.to_reclaim && acct_move.from_shared) begin
      delta_shared = delta_shared - $signed(move_cells);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delta_inflight_q <= '0;
      delta_reserve_q <= '0;
      delta_shared_q <= '0;
      delta_class_q <= '0;
      delta_reclaim_q <= '0;
    end else begin
      delta_inflight_q <= delta_inflight;
      delta_reserve_q <= delta_reserve;
      delta_shared_q <= delta_shared;
      delta_class_q <= delta_class;
      delta_reclaim_q <= delta_reclaim;
    end
  end

  // Sum refunds of last clock's refusals, enqueue excess and the demotion answered this clock.
  // Enqueue excess and a checked demotion are settled here from registered values rather than
  // through the deltas, because they are known too late in their clock to feed the delta sums.
  // Both routes reach the accounts at the end of the following clock.
  always_comb begin
    refund_total   = '0;
    refund_reserve = '0;
    refund_shared  = '0;
    refund_class   = '0;
    for (int k = 0; k < NUM_PIPES; k++) begin
      lane_refund[k] = s2_refund_q[k] ? s2_cells_q[k] : '0;
      refund_total   = refund_total + lane_refund[k];
      if (!s2_detnet_q[k]) begin
        refund_shared = refund_shared + lane_refund[k];
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_PIPES; k++) begin
        if (s2_reserve_hot_q[k][p]) begin
          refund_reserve[p] = refund_reserve[p] + lane_refund[k];
        end
      end
      for (int b = 0; b < NUM_BE_CLASSES; b++) begin
        for (int k = 0; k < NUM_PIPES; k++) begin
          if (s2_class_hot_q[k][p][b]) begin
            refund_class[p][b] = refund_class[p][b] + lane_refund[k];
          end
        end
      end
    end

    // Give back what enqueues held beyond the cells taken
    for (int k = 0; k < NUM_PIPES; k++) begin
      refund_total = refund_total + excess_q[k];
      if (excess_shared_q[k]) begin
        refund_shared = refund_shared + excess_q[k];
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (excess_reserve_hot_q[k][p]) begin
          refund_reserve[p] = refund_reserve[p] + excess_q[k];
        end
        for (int b = 0; b < NUM_BE_CLASSES; b++) begin
          if (excess_class_hot_q[k][p][b]) begin
            refund_class[p][b] = refund_class[p][b] + excess_q[k];
          end
        end
      end
    end

    // Take a granted demotion from the reserve, refund a denied one
    if (answer_deny_q) begin
      refund_shared = refund_shared + answer_cells_q;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (answer_grant_q && (answer_port_q == PORT_W'(p))) begin
        refund_reserve[p] = refund_reserve[p] + answer_cells_q;
      end
      for (int b = 0; b < NUM_BE_CLASSES; b++) begin
        if (answer_deny_q && (answer_port_q == PORT_W'(p)) && (answer_cls_q == BE_CLASS_W'(b))) begin
          refund_class[p][b] = refund_class[p][b] + answer_cells_q;
        end
      end
    end
  end

  // Update accounts: this clock's charges, refunds of last clock's refusals, and the deltas
  always_ff @(posedge clk) begin
    logic signed [ACCT_W-1:0] move_charge;
    move_charge = move_check ? $signed(move_cells) : '0;
    if (!rst_n) begin
      inflight_q <= '0;
      reserve_q <= '0;
      shared_q <= '0;
      class_q <= '0;
      reclaim_q <= '0;
    end else begin
      inflight_q <= inflight_q - $signed(
          s1_charge_total_q
      ) + $signed(
          refund_total
      ) + delta_inflight_q;
      shared_q <= shared_q + $signed(
          s1_charge_shared_q
      ) + move_charge - $signed(
          refund_shared
      ) + delta_shared_q;
      for (int p = 0; p < NUM_PORTS; p++) begin
        reserve_q[p] <= reserve_q[p] + $signed(
            s1_charge_reserve_q[p]
        ) - $signed(
            refund_reserve[p]
        ) + delta_reserve_q[p];
        reclaim_q[p] <= reclaim_q[p] + delta_reclaim_q[p];
        for (int b = 0; b < NUM_BE_CLASSES; b++) begin
          class_q[p][b] <= class_q[p][b] + $signed(s1_charge_class_q[p][b]) +
              ((move_check && (acct_move.port == PORT_W'(p)) && (acct_move.cls == BE_CLASS_W'(b))) ?
               $signed(move_cells) : '0) - $signed(refund_class[p][b]) + delta_class_q[p][b];
        end
      end
    end
  end

  // Hold each admitted frame for ENQ_WAIT clocks in a ring indexed by time, all lanes in one word
  for (genvar k = 0; k < NUM_PIPES; k++) begin : g_hold
    assign hold_in[k] = '{
            qid: '{
                port: s2_dec_q[k].port,
                best_effort: !s2_dec_q[k].detnet,
                index: s2_dec_q[k].index
            },
            length: s2_dec_q[k].length,
            tag: s2_dec_q[k].tag,
            tag_loc: s2_dec_q[k].tag_loc,
            detnet: s2_dec_q[k].detnet,
            cells: FRAME_CELLS_W'(s2_cells_q[k])
        };
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enq_time  <= '0;
      enq_due_q <= '0;
    end else begin
      enq_time <= enq_time + 1'b1;
      for (int k = 0; k < NUM_PIPES; k++) begin
        enq_due_q[k][enq_time] <= s2_admit_q[k];
      end
    end
  end

  assign due_index = enq_time - ENQ_RING_W'(ENQ_WAIT);

  gt_ram_1r1w #(
      .DEPTH(ENQ_RING),
      .WIDTH(NUM_PIPES * $bits(hold_t))
  ) u_hold (
      .clk(clk),
      .wr_en(rst_n),
      .wr_addr(enq_time),
      .wr_data(hold_in),
      .rd_en(rst_n),
      .rd_addr(due_index + 1'b1),
      .rd_data(hold_out)
  );

  // Pair each due enqueue with the oldest placement record of its lane
  for (genvar k = 0; k < NUM_PIPES; k++) begin : g_place
    gt_fifo #(
        .WIDTH($bits(wframe_t)),
        .DEPTH(PLACE_DEPTH)
    ) u_place (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(store.place_valid[k] && !store.place_release[k]),
        .push_ready(place_ready[k]),
        .push_data(store.place[k]),
        .pop_valid(place_held[k]),
        .pop_ready(enq_due[k]),
        .pop_data(place_head[k]),
        .count(place_count[k])
    );

    assign enq_due[k] = enq_due_q[k][due_index];
    assign enq_fire[k] = enq_due[k] && place_held[k];
    assign excess[k] = enq_fire[k] ? $signed(
        ACCT_W'(hold_out[k].cells) - ACCT_W'(place_head[k].cells)
    ) : '0;
  end

  // Register the cells each enqueue gives back, with the account they return from
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      excess_q <= '0;
    end else begin
      excess_q <= excess;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_PIPES; k++) begin
      excess_shared_q[k] <= !hold_out[k].detnet;
      for (int p = 0; p < NUM_PORTS; p++) begin
        excess_reserve_hot_q[k][p] <= hold_out[k].detnet && (hold_out[k].qid.port == PORT_W'(p));
        for (int b = 0; b < NUM_BE_CLASSES; b++) begin
          excess_class_hot_q[k][p][b] <= !hold_out[k].detnet &&
              (hold_out[k].qid.port == PORT_W'(p)) && (hold_out[k].qid.index == BE_CLASS_W'(b));
        end
      end
    end
  end

  // Present enqueues, verdicts and events
  for (genvar k = 0; k < NUM_PIPES; k++) begin : g_out
    assign enq.valid[k] = enq_fire[k];
    assign enq.qid[k] = hold_out[k].qid;
    assign enq.desc[k] = '{
            head_cell: place_head[k].head_cell,
            start_pos: place_head[k].start_pos,
            first_beats_m1: place_head[k].first_beats_m1,
            cells: place_head[k].cells,
            length: hold_out[k].length,
            tag: hold_out[k].tag,
            tag_loc: hold_out[k].tag_loc,
            detnet: hold_out[k].detnet
        };
    assign store.verdict_valid[k] = s2_rec_valid_q[k];
    assign store.release_frame[k] = !s2_admit_q[k];
    assign store.verdict_queue[k] = hold_in[k].qid;
    assign drop_valid[k] = s2_dec_valid_q[k] && s2_rec_valid_q[k] && !s2_admit_q[k];
    assign drop_port[k] = s2_dec_q[k].port;
    assign drop_reason[k] = s2_reason_q[k];
    assign drop_bytes[k] = s2_dec_q[k].length;
    assign admit_valid[k] = s2_admit_q[k];
  end

  assign inflight_cells = inflight_q;
  assign reserve_used = reserve_q;
  assign shared_used = shared_q;
  assign class_used = class_q;
  assign reclaim_cells = reclaim_q;
  // Flag a decision without its frame, an enqueue without its record, or a record with no room
  assign align_error = |((dec_valid ^ rec_valid) | (enq_due & ~place_held) |
                         (store.place_valid & ~store.place_release & ~place_ready));

endmodule
