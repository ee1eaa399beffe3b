// PE regulator checks

module gt_pe_regulator_checker
  import gt_pkg::*;
#(
    parameter  int SLOTS     = MAX_N,
    parameter  int EPOCH_W   = 9,
    localparam int BYTES_W   = BUDGET_BYTES_W,
    localparam int CELLS_W   = BUDGET_CELLS_W,
    localparam int SLOT_BITS = EPOCH_W + BYTES_W + CELLS_W
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                parse_valid,
    input parse_result_t                       parse_result,
    input logic                                decision_valid,
    input decision_t                           decision,
    input logic                                hold,
    input logic                                init_done,
    input logic                                frame_slot,
    input logic                                service_valid,
    input logic                                slot_ready,
    input logic                                frame_valid,
    input flow_entry_t                         contract,
    input logic                                charge,
    input logic          [          SLOTS-1:0] chosen,
    input logic          [          SLOTS-1:0] allowed,
    input logic                                counter_write,
    input logic          [SLOTS*SLOT_BITS-1:0] write_word,
    input drop_reason_e                        drop,
    input logic                                table_req,
    input logic                                table_ack
);

  localparam int REGULATE_CLOCKS = LAT_DECISION - LAT_PARSE;
  localparam int SERVICE_GAP = 1024;
  localparam int TABLE_WAIT = 2 * SERVICE_GAP + RMW_LATENCY;

  logic                      pe_parse;
  flow_entry_t               contract_seen;
  logic        [BYTES_W-1:0] charged_bytes;
  logic        [CELLS_W-1:0] charged_cells;
  int unsigned               since_service;
  int unsigned               table_wait;

  assign pe_parse = parse_valid && (parse_result.cls == CLASS_PE);

  // One decision per PE frame at the fixed latency
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {parse_valid, decision_valid, hold, service_valid, frame_slot}
  ))
  else $error("regulator valid unknown");

  a_decision_follows_frame :
  assert property (@(posedge clk) disable iff (!rst_n) pe_parse |-> ##REGULATE_CLOCKS decision_valid)
  else $error("PE frame without a decision");

  a_decision_has_frame :
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid |-> $past(
      pe_parse, REGULATE_CLOCKS
  ))
  else $error("regulator decision without a PE frame");

  a_identity_kept :
  assert property (@(posedge clk) disable iff (!rst_n) pe_parse |-> ##REGULATE_CLOCKS
      (decision.port == $past(
      parse_result.port, REGULATE_CLOCKS
  )) && (decision.flow == $past(
      parse_result.flow, REGULATE_CLOCKS
  )) && (decision.length == $past(
      parse_result.length, REGULATE_CLOCKS
  )))
  else $error("regulator decision names another frame");

  a_parser_drop_kept :
  assert property (@(posedge clk) disable iff (!rst_n) pe_parse && (parse_result.drop != DROP_NONE)
      |-> ##REGULATE_CLOCKS (decision.drop == $past(
      parse_result.drop, REGULATE_CLOCKS
  )))
  else $error("parser drop reason lost");

  a_decision_known :
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid |-> !$isunknown(
      decision.drop
  ) && decision.detnet)
  else $error("regulator decision unknown");

  a_placed_known :
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid && (decision.drop == DROP_NONE)
      |-> !$isunknown(
      decision
  ))
  else $error("placed decision unknown");

  a_parse_known :
  assert property (@(posedge clk) disable iff (!rst_n) pe_parse && (parse_result.drop == DROP_NONE)
      |-> !$isunknown(
      parse_result
  ))
  else $error("PE parse result unknown");

  // One owner per slot, and every slot is taken by the counter pipeline
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_slot && service_valid))
  else $error("frame and service in one slot");

  a_slot_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (frame_slot || service_valid) |-> slot_ready)
  else $error("counter slot refused");

  // A charge goes to one slot of the window and stays within the contracts
  always_ff @(posedge clk) begin
    contract_seen <= contract;
  end

  always_comb begin
    charged_bytes = '0;
    charged_cells = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (chosen[slot]) begin
        charged_cells = charged_cells | write_word[slot*SLOT_BITS+:CELLS_W];
        charged_bytes = charged_bytes | write_word[slot*SLOT_BITS+CELLS_W+:BYTES_W];
      end
    end
  end

  a_one_choice :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chosen))
  else $error("more than one slot chosen");

  a_choice_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) (chosen & ~allowed) == '0)
  else $error("slot chosen outside the window");

  a_within_contract :
  assert property (@(posedge clk) disable iff (!rst_n) charge |->
      (charged_bytes <= contract_seen.contract_bytes) && (charged_cells <= contract_seen.contract_cells))
  else $error("charge exceeds the flow contract");

  a_charge_written :
  assert property (@(posedge clk) disable iff (!rst_n) frame_valid |->
      (counter_write == ((drop == DROP_NONE) || (drop == DROP_OVER_CONTRACT)))
      && (charge == (drop == DROP_NONE)))
  else $error("placed frame not charged, or dropped frame charged");

  // Holds are spaced and honored, so service slots keep coming
  a_hold_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> ##1 !hold [* SERVICE_GAP - 1])
  else $error("hold sooner than 1,024 clocks after the last");

  a_hold_honored :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> ##LAT_PARSE !parse_valid)
  else $error("a frame ended on a held clock");

  always_ff @(posedge clk) begin
    if (!rst_n || service_valid || !init_done) begin
      since_service <= 0;
    end else begin
      since_service <= since_service + 1;
    end
  end

  a_service_gap :
  assert property (@(posedge clk) disable iff (!rst_n) since_service < SERVICE_GAP)
  else $error("no service slot for 1,024 clocks");

  // Table accesses are answered
  always_ff @(posedge clk) begin
    if (!rst_n || !table_req || table_ack || !init_done) begin
      table_wait <= 0;
    end else begin
      table_wait <= table_wait + 1;
    end
  end

  a_table_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) table_ack |-> table_req)
  else $error("table acknowledge without a request");

  a_table_answered :
  assert property (@(posedge clk) disable iff (!rst_n) table_wait <= TABLE_WAIT)
  else $error("table access not acknowledged");

endmodule

// The MPLS-only build has no regulator to bind to
`ifndef GT_MPLS_ONLY
bind gt_pe_regulator gt_pe_regulator_checker #(
    .SLOTS  (SLOTS),
    .EPOCH_W(EPOCH_W)
) u_pe_regulator_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .parse_valid   (parse.valid),
    .parse_result  (parse.result),
    .decision_valid(outcome.valid),
    .decision      (outcome.decision),
    .hold          (hold),
    .init_done     (init_done),
    .frame_slot    (p2_valid),
    .service_valid (service_valid),
    .slot_ready    (counter_req_ready),
    .frame_valid   (p4_valid),
    .contract      (p3_contract),
    .charge        (charge),
    .chosen        (charge ? chosen : '0),
    .allowed       (p4_allowed),
    .counter_write (counter_wr_valid),
    .write_word    (counter_wr_data),
    .drop          (p4_drop),
    .table_req     (flow_table.req),
    .table_ack     (flow_table.ack)
);
`endif
