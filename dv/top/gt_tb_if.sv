// Top-level testbench buses

`timescale 1ps / 1ps

interface gt_tb_axis_if #(
    parameter int USER_W = 22
) (
    input logic clk
);
  logic              tvalid;
  logic              tready;
  logic [511:0]      tdata;
  logic [63:0]       tkeep;
  logic              tlast;
  logic [USER_W-1:0] tuser;
endinterface

interface gt_tb_axil_if (
    input logic clk
);
  logic        awvalid;
  logic        awready;
  logic [19:0] awaddr;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [3:0]  wstrb;
  logic        bvalid;
  logic        bready;
  logic [1:0]  bresp;
  logic        arvalid;
  logic        arready;
  logic [19:0] araddr;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [1:0]  rresp;
endinterface

interface gt_tb_ptp_if (
    input logic clk
);
  logic [63:0] ns;
  logic [15:0] frac;
  logic        step;
endinterface
