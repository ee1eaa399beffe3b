// Head RAM of one port: cached blocks of its visible queues

module gt_qm_head_ram
  import gt_pkg::*;
  import gt_qm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // One write a bank: enqueue lanes 0 to 3, then block reads and merges
    input logic   [HEAD_BANKS-1:0]                  wr_valid,
    input logic   [HEAD_BANKS-1:0][HEAD_ADDR_W-1:0] wr_addr,
    input block_t [HEAD_BANKS-1:0]                  wr_data,

    // One read a clock, the word of the given bank comes out on the next clock
    input  logic                   rd_valid,
    input  logic [HEAD_ADDR_W-1:0] rd_addr,
    input  logic [     BANK_W-1:0] rd_bank,
    output block_t                 rd_data
);

  logic   [HEAD_BANKS-1:0][BLOCK_DESC_W-1:0] bank_data;
  logic   [    BANK_W-1:0]                   bank_q;

  for (genvar b = 0; b < HEAD_BANKS; b++) begin : g_bank
    gt_ram_1r1w #(
        .DEPTH(HEAD_WORDS),
        .WIDTH(BLOCK_DESC_W)
    ) u_bank (
        .clk(clk),
        .wr_en(wr_valid[b] && rst_n),
        .wr_addr(wr_addr[b]),
        .wr_data(wr_data[b]),
        .rd_en(rd_valid && rst_n),
        .rd_addr(rd_addr),
        .rd_data(bank_data[b])
    );
  end

  // Select the bank of the read
  always_ff @(posedge clk) begin
    if (rd_valid) begin
      bank_q <= rd_bank;
    end
  end

  assign rd_data = block_t'(bank_data[bank_q]);

endmodule
