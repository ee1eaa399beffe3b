// Descriptor block encoder

module gt_qm_block_enc
  import gt_pkg::*;
  import gt_qm_pkg::*;
(
    input  logic [BLOCK_DATA_W-1:0] data,
    output logic [BLOCK_CODE_W-1:0] code
);

  // Encode each part on its own
  for (genvar c = 0; c < BLOCK_CHUNKS; c++) begin : g_chunk
    localparam int DATA_LO = c * ECC_DATA_W;
    localparam int CODE_LO = c * CHUNK_CODE_W;
    localparam int WIDTH = (c == BLOCK_CHUNKS - 1) ? LAST_CHUNK_W : ECC_DATA_W;
    localparam int CODE_WIDTH = (c == BLOCK_CHUNKS - 1) ? LAST_CODE_W : CHUNK_CODE_W;

    gt_secded_enc #(
        .DATA_W(WIDTH)
    ) u_enc (
        .data(data[DATA_LO+:WIDTH]),
        .code(code[CODE_LO+:CODE_WIDTH])
    );
  end

endmodule
