// Parser result of one pipe

// One result per frame, LAT_PARSE clocks after its last beat is accepted.
interface gt_parse_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  logic          valid;
  parse_result_t result;

  modport parser(output valid, output result);
  modport mapper(input valid, input result);
  modport mon(input valid, input result);
endinterface
