// Mapper checks

module gt_mapper_checker
  import gt_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               parse_valid,
    input parse_result_t                      parse_result,
    input logic                               decision_valid,
    input decision_t                          decision,
    input logic                               counter_req,
    input logic                               counter_req_ready,
    input logic                               counter_rsp_valid,
    input logic                               counter_wr_valid,
    input drop_reason_e                       drop,
    input logic                               table_req,
    input logic                               table_ack,
    input logic                               pe_valid,
    input logic          [   IF_W+PORT_W-1:0] charge_entry,
    input logic          [      BCOUNT_W-1:0] charge_target,
    input logic          [         LEN_W-1:0] charge_length,
    input logic          [BUDGET_BYTES_W-1:0] budget_bytes,
    input logic          [BUDGET_CELLS_W-1:0] budget_cells
);

  localparam int MAP_CLOCKS = LAT_DECISION - LAT_PARSE;

  // One decision per frame at the fixed latency
  a_decision_follows_parse :
  assert property (@(posedge clk) disable iff (!rst_n) parse_valid |-> ##MAP_CLOCKS decision_valid)
  else $error("parsed frame without a decision");

  a_decision_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid |-> $past(
      parse_valid, MAP_CLOCKS
  ))
  else $error("decision without a frame");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({parse_valid, decision_valid}))
  else $error("parse or decision valid unknown");

  a_decision_known :
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid && (decision.drop == DROP_NONE) |->
      !$isunknown(
      decision
  ))
  else $error("forwarded decision unknown");

  a_parse_known :
  assert property (@(posedge clk) disable iff (!rst_n) parse_valid && (parse_result.drop == DROP_NONE) |->
      !$isunknown(
      parse_result
  ))
  else $error("forwarded parse result unknown");

  // The frame's identity and a parser drop pass through unchanged
  a_identity_kept :
  assert property (@(posedge clk) disable iff (!rst_n) parse_valid |-> ##MAP_CLOCKS
      (decision.port == $past(
      parse_result.port, MAP_CLOCKS
  )) && (decision.iface == $past(
      parse_result.iface, MAP_CLOCKS
  )) && (decision.length == $past(
      parse_result.length, MAP_CLOCKS
  )))
  else $error("decision names another frame");

  a_parser_drop_kept :
  assert property (@(posedge clk) disable iff (!rst_n) parse_valid && (parse_result.drop != DROP_NONE)
      |-> ##MAP_CLOCKS (decision.drop == $past(
      parse_result.drop, MAP_CLOCKS
  )))
  else $error("parser drop reason lost");

  a_best_effort_class :
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid && !decision.detnet
      && (decision.drop == DROP_NONE) |-> (decision.tag_loc.kind == TAG_NONE))
  else $error("forwarded best-effort frame carries a tag location");

  // Every counter request is taken, answered, and charged only for a forwarded frame
  a_counter_taken :
  assert property (@(posedge clk) disable iff (!rst_n) counter_req |-> counter_req_ready)
  else $error("budget counter request refused");

  a_counter_answered :
  assert property (@(posedge clk) disable iff (!rst_n) counter_req |-> ##RMW_LATENCY counter_rsp_valid)
  else $error("budget counter request lost");

  a_charge_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) counter_wr_valid |-> (drop == DROP_NONE))
  else $error("budget charged for a dropped frame");

  a_forward_charged :
  assert property (@(posedge clk) disable iff (!rst_n) counter_rsp_valid && (drop == DROP_NONE) |->
      counter_wr_valid)
  else $error("transit frame forwarded without a charge");

  // Table access
  // The regulator decides PE frames, and only them, on the mapper's clock
  a_pe_decision_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) pe_valid |-> decision_valid)
  else $error("regulator decision without a mapper decision");

  a_pe_decision_class :
  assert property (@(posedge clk) disable iff (!rst_n) parse_valid |-> ##MAP_CLOCKS
      (pe_valid == (PE_EN && ($past(
      parse_result.cls, MAP_CLOCKS
  ) == CLASS_PE))))
  else $error("regulator decision missing or given for another class");

  a_table_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) table_ack |-> table_req)
  else $error("table acknowledge without a request");

  // Budgets against a ledger of every (interface, port, target count), also proved formally.
  // A record keeps the whole target count and is taken over by a later count of the same
  // record, because the count only moves forward between resets.
  localparam int ENTRY_W = IF_W + PORT_W;
  localparam int RECORDS = 16;
  localparam int RECORD_W = $clog2(RECORDS);
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);

  logic        [(1 << ENTRY_W)-1:0][       RECORDS-1:0] record_valid;
  logic        [      BCOUNT_W-1:0]                     record_target  [1 << ENTRY_W][RECORDS];
  int unsigned                                          record_bytes   [1 << ENTRY_W][RECORDS];
  int unsigned                                          record_cells   [1 << ENTRY_W][RECORDS];
  logic        [      RECORD_W-1:0]                     record;
  logic        [               1:0][BUDGET_BYTES_W-1:0] budget_bytes_q;
  logic        [               1:0][BUDGET_CELLS_W-1:0] budget_cells_q;
  logic                                                 ledger_live;
  int unsigned                                          ledger_bytes;
  int unsigned                                          ledger_cells;
  int unsigned                                          frame_beats;
  int unsigned                                          frame_cells;
  logic                                                 budget_fits;

  // Carry the entry's budgets from the counter request to the charge
  always_ff @(posedge clk) begin
    budget_bytes_q <= {budget_bytes_q[0], budget_bytes};
    budget_cells_q <= {budget_cells_q[0], budget_cells};
  end

  // Count the cells the length gives, and check the frame against its target's ledger
  always_comb begin
    record = charge_target[RECORD_W-1:0];
    ledger_live  = record_valid[charge_entry][record]
                && (record_target[charge_entry][record] == charge_target);
    ledger_bytes = ledger_live ? record_bytes[charge_entry][record] : 0;
    ledger_cells = ledger_live ? record_cells[charge_entry][record] : 0;
    frame_beats = (int'(charge_length) + BEAT_BYTES - 1) >> BEAT_SHIFT;
    frame_cells = (frame_beats <= 3) ? 1 : (frame_beats + 3 + BEATS_PER_CELL - 1) / BEATS_PER_CELL;
    budget_fits  = (ledger_bytes + int'(charge_length) <= int'(budget_bytes_q[1]))
                && (ledger_cells + frame_cells <= int'(budget_cells_q[1]));
  end

  // Add every charge, and start again at reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid <= '0;
    end else if (counter_wr_valid) begin
      record_valid[charge_entry][record] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (counter_wr_valid) begin
      record_target[charge_entry][record] <= charge_target;
      record_bytes[charge_entry][record]  <= ledger_bytes + int'(charge_length);
      record_cells[charge_entry][record]  <= ledger_cells + frame_cells;
    end
  end

  a_budget_held :
  assert property (@(posedge clk) disable iff (!rst_n) counter_wr_valid |-> budget_fits)
  else
    $error("frame of entry %0h charged past its budget for count %0h", charge_entry, charge_target);

  a_budget_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      counter_rsp_valid && (drop == DROP_OVER_BUDGET) |-> !budget_fits)
  else
    $error(
        "frame of entry %0h refused within its budget for count %0h", charge_entry, charge_target
    );

endmodule

bind gt_mapper gt_mapper_checker u_mapper_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .parse_valid      (parse.valid),
    .parse_result     (parse.result),
    .decision_valid   (outcome.valid),
    .decision         (outcome.decision),
    .counter_req      (m2_valid && m2.transit),
    .counter_req_ready(counter_req_ready),
    .counter_rsp_valid(counter_rsp_valid),
    .counter_wr_valid (counter_wr_valid),
    .drop             (m4_drop),
    .table_req        (iface_table.req),
    .table_ack        (iface_table.ack),
    .pe_valid         (pe_outcome.valid),
    .charge_entry     (counter_rsp_addr),
    .charge_target    (m4_target),
    .charge_length    (m4.length),
    .budget_bytes     (m2_budget_bytes),
    .budget_cells     (m2_budget_cells)
);
