// Table access from the register block

// One access at a time. ack pulses when a write is done or rdata is valid.
interface gt_table_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  logic        req;
  logic        write;
  table_e      table_sel;
  logic        bank;
  logic [15:0] addr;
  logic [63:0] wdata;
  logic        ack;
  logic [63:0] rdata;

  modport regs(output req, output write, output table_sel, output bank, output addr, output wdata,
               input ack, input rdata);
  modport table_owner(input req, input write, input table_sel, input bank, input addr, input wdata,
                      output ack, output rdata);
endinterface
