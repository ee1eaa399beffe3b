// RAM wrapper checks

module gt_ram_checker #(
    parameter int DEPTH  = 256,
    parameter int ADDR_W = 8
) (
    input logic              clk,
    input logic              en,
    input logic [ADDR_W-1:0] addr
);

  // Skip the first clock after power-up
  // A unit that registers its reset gates its RAM enables with that register, which holds no
  // known value until the first clock has passed, so the enable and address are not yet defined.
  bit clocked;

  initial clocked = 1'b0;

  always @(posedge clk) begin
    clocked <= 1'b1;
  end

  a_addr_known :
  assert property (@(posedge clk) clocked && en |-> !$isunknown(addr))
  else $error("RAM address unknown while enabled");

  a_addr_range :
  assert property (@(posedge clk) clocked && en && !$isunknown(addr) |-> (32'(addr) < DEPTH))
  else $error("RAM address %0d outside depth %0d", $sampled(addr), DEPTH);

endmodule

bind gt_ram_sp gt_ram_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_checker (
    .clk (clk),
    .en  (en),
    .addr(addr)
);

bind gt_ram_1r1w gt_ram_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_write_checker (
    .clk (clk),
    .en  (wr_en),
    .addr(wr_addr)
);

bind gt_ram_1r1w gt_ram_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_read_checker (
    .clk (clk),
    .en  (rd_en),
    .addr(rd_addr)
);
