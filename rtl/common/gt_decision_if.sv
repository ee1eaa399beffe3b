// Forwarding decision of one pipe

// One decision per frame, LAT_DECISION clocks after its last beat is accepted.
interface gt_decision_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  logic      valid;
  decision_t decision;

  modport mapper(output valid, output decision);
  modport admission(input valid, input decision);
  modport mon(input valid, input decision);
endinterface
