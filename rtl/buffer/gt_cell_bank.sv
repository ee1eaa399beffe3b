// Data banks and cell links of one group

module gt_cell_bank
  import gt_pkg::*;
(
    input logic clk,

    // Beat write at the position of this clock
    input logic [       POS_W-1:0] write_pos,
    input logic                    write_valid,
    input logic [       ROW_W-1:0] write_row,
    input logic [BEAT_STORE_W-1:0] write_code,

    // Beat reads at the other positions, data one clock later
    input  logic [BEATS_PER_CELL-1:0]                   read_valid,
    input  logic [BEATS_PER_CELL-1:0][       ROW_W-1:0] read_row,
    output logic [BEATS_PER_CELL-1:0][BEAT_STORE_W-1:0] read_code,

    // Link written with the first beat of a cell
    input logic              link_write_valid,
    input logic [ ROW_W-1:0] link_write_row,
    input logic [CELL_W-1:0] link_write_cell,
    input logic [       1:0] link_inject_flip,

    // Link read, decoded one clock later
    input  logic              link_read_valid,
    input  logic [ ROW_W-1:0] link_read_row,
    output logic [CELL_W-1:0] link_read_cell,
    output logic              link_read_single,
    output logic              link_read_double
);

  localparam int LINK_CODE_W = secded_code_w(CELL_W);

  logic [LINK_CODE_W-1:0] link_write_code;
  logic [LINK_CODE_W-1:0] link_read_code;

  // One-port bank per beat position
  for (genvar pos = 0; pos < BEATS_PER_CELL; pos++) begin : g_bank
    logic bank_write;
    assign bank_write = write_valid && (write_pos == POS_W'(pos));

    gt_ram_sp #(
        .DEPTH(GROUP_ROWS),
        .WIDTH(BEAT_STORE_W)
    ) u_data (
        .clk(clk),
        .en(bank_write || read_valid[pos]),
        .we(bank_write),
        .addr(bank_write ? write_row : read_row[pos]),
        .wdata(write_code),
        .rdata(read_code[pos])
    );
  end

  // Cell links with SECDED
  gt_secded_enc #(
      .DATA_W(CELL_W)
  ) u_link_enc (
      .data(link_write_cell),
      .code(link_write_code)
  );

  gt_ram_1r1w #(
      .DEPTH(GROUP_ROWS),
      .WIDTH(LINK_CODE_W)
  ) u_link (
      .clk(clk),
      .wr_en(link_write_valid),
      .wr_addr(link_write_row),
      .wr_data(link_write_code ^ LINK_CODE_W'(link_inject_flip)),
      .rd_en(link_read_valid),
      .rd_addr(link_read_row),
      .rd_data(link_read_code)
  );

  gt_secded_dec #(
      .DATA_W(CELL_W)
  ) u_link_dec (
      .code(link_read_code),
      .data(link_read_cell),
      .error_single(link_read_single),
      .error_double(link_read_double)
  );

endmodule
