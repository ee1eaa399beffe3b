// SECDED decoder stand-in for the queue manager proof

module gt_secded_dec #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = gt_pkg::secded_check_w(DATA_W),
    localparam int CODE_W  = DATA_W + CHECK_W
) (
    input  logic [CODE_W-1:0] code,
    output logic [DATA_W-1:0] data,
    output logic              error_single,
    output logic              error_double
);

  // The check bits are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CHECK_W-1:0] check;
  /* verilator lint_on UNUSEDSIGNAL */

  assign check = code[CODE_W-1:DATA_W];
  assign data = code[DATA_W-1:0];
  assign error_single = 1'b0;
  assign error_double = 1'b0;

endmodule
