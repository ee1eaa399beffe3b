// Admission checks and verdicts

module gt_admission_verdict
  import gt_pkg::*;
  import gt_admission_pkg::*;
(
    input logic clk,
    input logic rst_n,
    gt_store_if.admission store,
    gt_cell_event_if.admission cell_event,
    gt_acct_move_if.admission acct_move,
    gt_cfg_if.unit cfg,
    input logic [NUM_PIPES-1:0] dec_valid,
    input decision_t [NUM_PIPES-1:0] dec,
    input logic signed [ACCT_W-1:0] shared_q,
    input acct_value_t [NUM_PORTS-1:0] reserve_q,
    input acct_value_t [NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] class_q,
    output logic [NUM_PIPES-1:0] rec_valid,
    output logic [NUM_PORTS-1:0][ACCT_W-1:0] s1_charge_reserve_q,
    output logic [ACCT_W-1:0] s1_charge_shared_q,
    output logic [NUM_PORTS-1:0][NUM_BE_CLASSES-1:0][ACCT_W-1:0] s1_charge_class_q,
    output logic [ACCT_W-1:0] s1_charge_total_q,
    output logic move_check,
    output logic [ACCT_W-1:0] move_cells,
    output logic [NUM_PIPES-1:0] s2_dec_valid_q,
    output logic [NUM_PIPES-1:0] s2_rec_valid_q,
    output logic [NUM_PIPES-1:0] s2_admit_q,
    output logic [NUM_PIPES-1:0] s2_refund_q,
    output logic [NUM_PIPES-1:0] s2_detnet_q,
    output logic [NUM_PIPES-1:0][ACCT_W-1:0] s2_cells_q,
    output drop_reason_e [NUM_PIPES-1:0] s2_reason_q,
    output decision_t [NUM_PIPES-1:0] s2_dec_q,
    output logic [NUM_PIPES-1:0][NUM_PORTS-1:0] s2_reserve_hot_q,
    output logic [NUM_PIPES-1:0][NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] s2_class_hot_q,
    output logic answer_grant_q,
    output logic answer_deny_q,
    output logic [PORT_W-1:0] answer_port_q,
    output logic [BE_CLASS_W-1:0] answer_cls_q,
    output logic [ACCT_W-1:0] answer_cells_q,
    output logic [CELL_CNT_W-1:0] group_floor
);

  localparam int DELAY = LAT_DECISION - LAT_WFRAME;
  localparam int SHORT_BYTES = 3 * BEAT_BYTES;
  localparam int THRESH_W = ACCT_W + 3;
  localparam logic [ALPHA_W-1:0] ALPHA_MAX = ALPHA_W'(ALPHA_BIAS + 3);

  // Stage 0: pair decisions with stored frames
  logic         [     NUM_PIPES-1:0][         DELAY-1:0]             record_valid_q;
  logic         [     NUM_PIPES-1:0]                                 paired;
  logic         [     NUM_PIPES-1:0]                                 charged;
  logic         [     NUM_PIPES-1:0]                                 is_detnet;
  logic         [     NUM_PIPES-1:0][        ACCT_W-1:0]             cells;
  logic         [     NUM_PIPES-1:0][        ACCT_W-1:0]             need_reserve;
  logic         [     NUM_PIPES-1:0][        ACCT_W-1:0]             need_shared;
  logic         [     NUM_PIPES-1:0][        ACCT_W-1:0]             need_class;
  acct_value_t  [     NUM_PIPES-1:0]                                 avail_shared;
  logic         [     NUM_PORTS-1:0][        ACCT_W-1:0]             charge_reserve;
  logic         [        ACCT_W-1:0]                                 charge_shared;
  logic         [     NUM_PORTS-1:0][NUM_BE_CLASSES-1:0][ACCT_W-1:0] charge_class;
  logic         [        ACCT_W-1:0]                                 charge_total;
  drop_reason_e [     NUM_PIPES-1:0]                                 early_reason;

  // Stage 1 registers
  logic         [     NUM_PIPES-1:0]                                 s1_dec_valid_q;
  logic         [     NUM_PIPES-1:0]                                 s1_rec_valid_q;
  logic         [     NUM_PIPES-1:0]                                 s1_charged_q;
  logic         [     NUM_PIPES-1:0]                                 s1_detnet_q;
  logic         [     NUM_PIPES-1:0][        ACCT_W-1:0]             s1_cells_q;
  logic         [     NUM_PIPES-1:0][        ACCT_W-1:0]             s1_need_reserve_q;
  logic         [     NUM_PIPES-1:0][        ACCT_W-1:0]             s1_need_shared_q;
  logic         [     NUM_PIPES-1:0][        ACCT_W-1:0]             s1_need_class_q;
  acct_value_t  [     NUM_PIPES-1:0]                                 s1_avail_q;
  drop_reason_e [     NUM_PIPES-1:0]                                 s1_reason_q;
  decision_t    [     NUM_PIPES-1:0]                                 s1_dec_q;

  // Checks
  logic         [     NUM_PIPES-1:0]                                 admit;
  drop_reason_e [     NUM_PIPES-1:0]                                 reason;
  logic                                                              move_ok;
  logic                                                              group_ok_q;

  // Settings and group floor
  logic         [     NUM_PORTS-1:0]                                 port_enable_q;
  logic         [     NUM_PORTS-1:0][     RESERVE_W-1:0]             reserve_cells_q;
  logic         [     RESERVE_W-1:0]                                 shared_cells_q;
  logic         [NUM_BE_CLASSES-1:0][       ALPHA_W-1:0]             alpha_log2_q;
  logic         [        ACCT_W+2:0]                                 floor_q;
  logic         [        ACCT_W+2:0]                                 headroom_q;
  logic         [     NUM_PORTS-1:0][        ACCT_W+2:0]             slack_q;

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

endmodule
