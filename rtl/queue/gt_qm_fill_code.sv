// Block code of the fills of one clock

module gt_qm_fill_code
  import gt_pkg::*;
  import gt_qm_pkg::*;
#(
    localparam int PICK_W = $clog2(FREE_DEPTH + 1)
) (
    input logic clk,

    // Fresh blocks at the head of the free buffer, and the one each source takes as its link
    input logic [NUM_TAKES-1:0][BLOCK_W-1:0] fresh_next,
    input logic [SRC_REDIRECT0-1:0][PICK_W-1:0] fresh_pick,
    input logic [NUM_SOURCES-1:0][BLOCK_W-1:0] fresh_block,

    // Filled blocks and their code words, those of the redirects a clock later
    input  block_t [NUM_SOURCES-1:0]                   push_data,
    output logic   [NUM_SOURCES-1:0][BLOCK_CODE_W-1:0] push_code
);

  localparam int LAST_CODE_LO = (BLOCK_CHUNKS - 1) * CHUNK_CODE_W;
  localparam int LAST_CHECK_W = LAST_CODE_W - LAST_CHUNK_W;
  localparam int LINK_LO = LAST_CODE_LO + LAST_CHUNK_W - BLOCK_W;
  localparam int LAST_CHECK_LO = LAST_CODE_LO + LAST_CHUNK_W;

  // Only the check bits of a link's own code word are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_TAKES-1:0][LAST_CODE_W-1:0] fresh_code;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_TAKES-1:0][LAST_CHECK_W-1:0] fresh_check;
  logic [SRC_REDIRECT0-1:0][BLOCK_CODE_W-1:0] desc_code;

  // Code the link's share of the last check bits from every fresh block, because the pick of a
  // fill's link comes late in the clock and SECDED is linear
  for (genvar k = 0; k < NUM_TAKES; k++) begin : g_fresh
    gt_secded_enc #(
        .DATA_W(LAST_CHUNK_W)
    ) u_enc (
        .data({fresh_next[k], {(LAST_CHUNK_W - BLOCK_W) {1'b0}}}),
        .code(fresh_code[k])
    );
    assign fresh_check[k] = fresh_code[k][LAST_CODE_W-1-:LAST_CHECK_W];
  end

  // Code the descriptors with a zero link, then add the picked link and its share
  for (genvar s = 0; s < SRC_REDIRECT0; s++) begin : g_source
    gt_qm_block_enc u_enc (
        .data({BLOCK_W'(0), push_data[s]}),
        .code(desc_code[s])
    );

    always_comb begin
      push_code[s] = desc_code[s];
      push_code[s][LINK_LO+:BLOCK_W] = fresh_block[s];
      push_code[s][LAST_CHECK_LO+:LAST_CHECK_W] = desc_code[s][LAST_CHECK_LO+:LAST_CHECK_W] ^
          fresh_check[fresh_pick[s]];
    end
  end

  // Register a redirect fill and code it on the next clock. Its descriptor comes from the dequeue
  // port through the head select, which leaves no time for the code in the clock of the fill
  for (genvar s = SRC_REDIRECT0; s < NUM_SOURCES; s++) begin : g_redirect
    logic [BLOCK_DATA_W-1:0] data_q;

    // Load on every clock: an enable would put the late fill flag on every bit
    always_ff @(posedge clk) begin
      data_q <= {fresh_block[s], push_data[s]};
    end

    gt_qm_block_enc u_enc (
        .data(data_q),
        .code(push_code[s])
    );
  end

endmodule
