// Mapper checks

module gt_mapper_checker
  import gt_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          parse_valid,
    input parse_result_t parse_result,
    input logic          decision_valid,
    input decision_t     decision,
    input logic          counter_req,
    input logic          counter_req_ready,
    input logic          counter_rsp_valid,
    input logic          counter_wr_valid,
    input drop_reason_e  drop,
    input logic          table_req,
    input logic          table_ack,
    input logic          pe_valid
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
    .pe_valid         (pe_outcome.valid)
);
