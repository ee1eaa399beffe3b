// SECDED stand-ins for the queue manager proof

// The encoder appends zero check bits and the decoder passes the data through unflagged. The code
// itself is proved by the SECDED proofs, and the queue manager proof injects no error, so only its
// parity trees are left out, which the solvers handle poorly through the block and free RAMs.
module gt_secded_enc #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = gt_pkg::secded_check_w(DATA_W),
    localparam int CODE_W  = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  assign code = {CHECK_W'(0), data};

endmodule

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
