// Descriptor block decoder

module gt_qm_block_dec
  import gt_pkg::*;
  import gt_qm_pkg::*;
(
    input  logic [BLOCK_CODE_W-1:0] code,
    output logic [BLOCK_DATA_W-1:0] data,
    output logic [BLOCK_CODE_W-1:0] code_fixed,
    output logic                    error_single,
    output logic                    error_double
);

  logic [BLOCK_CHUNKS-1:0] chunk_single;
  logic [BLOCK_CHUNKS-1:0] chunk_double;

  for (genvar c = 0; c < BLOCK_CHUNKS; c++) begin : g_chunk
    localparam int DATA_LO = c * ECC_DATA_W;
    localparam int CODE_LO = c * CHUNK_CODE_W;
    localparam int WIDTH = (c == BLOCK_CHUNKS - 1) ? LAST_CHUNK_W : ECC_DATA_W;
    localparam int CODE_WIDTH = (c == BLOCK_CHUNKS - 1) ? LAST_CODE_W : CHUNK_CODE_W;
    localparam int CHECK_WIDTH = CODE_WIDTH - WIDTH;

    logic [ CODE_WIDTH-1:0] raw;
    // Only the check bits of the recomputed word are compared
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ CODE_WIDTH-1:0] recoded;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [CHECK_WIDTH-1:0] syndrome;
    logic [CHECK_WIDTH-1:0] check_flip;

    assign raw = code[CODE_LO+:CODE_WIDTH];

    // Correct the data bits and classify
    gt_secded_dec #(
        .DATA_W(WIDTH)
    ) u_dec (
        .code(raw),
        .data(data[DATA_LO+:WIDTH]),
        .error_single(chunk_single[c]),
        .error_double(chunk_double[c])
    );

    // Recompute the syndrome to put right a flipped check bit, whose syndrome is one-hot
    gt_secded_enc #(
        .DATA_W(WIDTH)
    ) u_syndrome (
        .data(raw[WIDTH-1:0]),
        .code(recoded)
    );
    assign syndrome = recoded[CODE_WIDTH-1:WIDTH] ^ raw[CODE_WIDTH-1:WIDTH];

    // Recode a double error's data as it stands, so its copies count it no more
    assign check_flip = (($countones(syndrome) == 1) || chunk_double[c]) ? syndrome : '0;

    assign code_fixed[CODE_LO+:CODE_WIDTH] = {
      raw[CODE_WIDTH-1:WIDTH] ^ check_flip, data[DATA_LO+:WIDTH]
    };
  end

  assign error_single = |chunk_single;
  assign error_double = |chunk_double;

endmodule
