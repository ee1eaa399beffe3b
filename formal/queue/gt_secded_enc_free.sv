// SECDED encoder stand-in for the queue manager proof

// The encoder appends zero check bits and the decoder stand-in passes the data through unflagged.
// The code itself is proved by the SECDED proofs, and the queue manager proof injects no error.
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
