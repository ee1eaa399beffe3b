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

  typedef logic signed [ACCT_W-1:0] acct_value_t;

  // Requests
  logic         [ NUM_PIPES-1:0]                                         dec_valid;
  decision_t    [ NUM_PIPES-1:0]                                         dec;
  logic         [ NUM_PIPES-1:0]                                         rec_valid;

  // Charges and the demotion checked
  logic         [ NUM_PORTS-1:0][        ACCT_W-1:0]                     s1_charge_reserve_q;
  logic         [    ACCT_W-1:0]                                         s1_charge_shared_q;
  logic         [ NUM_PORTS-1:0][NUM_BE_CLASSES-1:0][        ACCT_W-1:0] s1_charge_class_q;
  logic         [    ACCT_W-1:0]                                         s1_charge_total_q;
  logic                                                                  move_check;
  logic         [    ACCT_W-1:0]                                         move_cells;

  // Stage 2 registers
  logic         [ NUM_PIPES-1:0]                                         s2_dec_valid_q;
  logic         [ NUM_PIPES-1:0]                                         s2_rec_valid_q;
  logic         [ NUM_PIPES-1:0]                                         s2_admit_q;
  logic         [ NUM_PIPES-1:0]                                         s2_refund_q;
  logic         [ NUM_PIPES-1:0]                                         s2_detnet_q;
  logic         [ NUM_PIPES-1:0][        ACCT_W-1:0]                     s2_cells_q;
  drop_reason_e [ NUM_PIPES-1:0]                                         s2_reason_q;
  decision_t    [ NUM_PIPES-1:0]                                         s2_dec_q;
  logic                                                                  answer_grant_q;
  logic                                                                  answer_deny_q;
  logic         [    PORT_W-1:0]                                         answer_port_q;
  logic         [BE_CLASS_W-1:0]                                         answer_cls_q;
  logic         [    ACCT_W-1:0]                                         answer_cells_q;

  // Accounts
  logic signed  [    ACCT_W-1:0]                                         inflight_q;
  acct_value_t  [ NUM_PORTS-1:0]                                         reserve_q;
  logic signed  [    ACCT_W-1:0]                                         shared_q;
  acct_value_t  [ NUM_PORTS-1:0][NUM_BE_CLASSES-1:0]                     class_q;
  acct_value_t  [ NUM_PORTS-1:0]                                         reclaim_q;

  // Refunds
  logic         [ NUM_PIPES-1:0][     NUM_PORTS-1:0]                     s2_reserve_hot_q;
  logic         [ NUM_PIPES-1:0][     NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] s2_class_hot_q;
  acct_value_t  [ NUM_PIPES-1:0]                                         excess_q;
  logic         [ NUM_PIPES-1:0]                                         excess_shared_q;
  logic         [ NUM_PIPES-1:0][     NUM_PORTS-1:0]                     excess_reserve_hot_q;
  logic         [ NUM_PIPES-1:0][     NUM_PORTS-1:0][NUM_BE_CLASSES-1:0] excess_class_hot_q;

  // Enqueues
  logic         [ NUM_PIPES-1:0]                                         enq_due;
  logic         [ NUM_PIPES-1:0]                                         place_held;
  logic         [ NUM_PIPES-1:0]                                         place_ready;

  // Take the decisions off their interfaces
  for (genvar k = 0; k < NUM_PIPES; k++) begin : g_decision
    assign dec_valid[k] = decision[k].valid;
    assign dec[k] = decision[k].decision;
  end

  // Checks and verdicts
  gt_admission_verdict u_verdict (
      .clk                (clk),
      .rst_n              (rst_n),
      .store              (store),
      .cell_event         (cell_event),
      .acct_move          (acct_move),
      .cfg                (cfg),
      .dec_valid          (dec_valid),
      .dec                (dec),
      .shared_q           (shared_q),
      .reserve_q          (reserve_q),
      .class_q            (class_q),
      .rec_valid          (rec_valid),
      .s1_charge_reserve_q(s1_charge_reserve_q),
      .s1_charge_shared_q (s1_charge_shared_q),
      .s1_charge_class_q  (s1_charge_class_q),
      .s1_charge_total_q  (s1_charge_total_q),
      .move_check         (move_check),
      .move_cells         (move_cells),
      .s2_dec_valid_q     (s2_dec_valid_q),
      .s2_rec_valid_q     (s2_rec_valid_q),
      .s2_admit_q         (s2_admit_q),
      .s2_refund_q        (s2_refund_q),
      .s2_detnet_q        (s2_detnet_q),
      .s2_cells_q         (s2_cells_q),
      .s2_reason_q        (s2_reason_q),
      .s2_dec_q           (s2_dec_q),
      .s2_reserve_hot_q   (s2_reserve_hot_q),
      .s2_class_hot_q     (s2_class_hot_q),
      .answer_grant_q     (answer_grant_q),
      .answer_deny_q      (answer_deny_q),
      .answer_port_q      (answer_port_q),
      .answer_cls_q       (answer_cls_q),
      .answer_cells_q     (answer_cells_q),
      .group_floor        (group_floor)
  );

  // Accounts
  gt_admission_accounts u_accounts (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cell_event          (cell_event),
      .acct_move           (acct_move),
      .move_check          (move_check),
      .move_cells          (move_cells),
      .s1_charge_reserve_q (s1_charge_reserve_q),
      .s1_charge_shared_q  (s1_charge_shared_q),
      .s1_charge_class_q   (s1_charge_class_q),
      .s1_charge_total_q   (s1_charge_total_q),
      .s2_refund_q         (s2_refund_q),
      .s2_detnet_q         (s2_detnet_q),
      .s2_cells_q          (s2_cells_q),
      .s2_reserve_hot_q    (s2_reserve_hot_q),
      .s2_class_hot_q      (s2_class_hot_q),
      .answer_grant_q      (answer_grant_q),
      .answer_deny_q       (answer_deny_q),
      .answer_port_q       (answer_port_q),
      .answer_cls_q        (answer_cls_q),
      .answer_cells_q      (answer_cells_q),
      .excess_q            (excess_q),
      .excess_shared_q     (excess_shared_q),
      .excess_reserve_hot_q(excess_reserve_hot_q),
      .excess_class_hot_q  (excess_class_hot_q),
      .inflight_q          (inflight_q),
      .reserve_q           (reserve_q),
      .shared_q            (shared_q),
      .class_q             (class_q),
      .reclaim_q           (reclaim_q)
  );

  // Enqueue delay
  gt_admission_enqueue u_enqueue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .store               (store),
      .enq                 (enq),
      .s2_admit_q          (s2_admit_q),
      .s2_dec_q            (s2_dec_q),
      .s2_cells_q          (s2_cells_q),
      .enq_due             (enq_due),
      .place_held          (place_held),
      .place_ready         (place_ready),
      .excess_q            (excess_q),
      .excess_shared_q     (excess_shared_q),
      .excess_reserve_hot_q(excess_reserve_hot_q),
      .excess_class_hot_q  (excess_class_hot_q)
  );

  // Present verdicts and events
  for (genvar k = 0; k < NUM_PIPES; k++) begin : g_out
    assign store.verdict_valid[k] = s2_rec_valid_q[k];
    assign store.release_frame[k] = !s2_admit_q[k];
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
