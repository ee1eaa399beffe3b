// AXI4-Stream beat

interface gt_axis_if #(
    parameter int DATA_W = gt_pkg::DATA_W,
    parameter int USER_W = gt_pkg::IN_USER_W
) (
    input logic clk,
    input logic rst_n
);
  logic                tvalid;
  logic                tready;
  logic [DATA_W-1:0]   tdata;
  logic [DATA_W/8-1:0] tkeep;
  logic                tlast;
  logic [USER_W-1:0]   tuser;

  modport src(output tvalid, output tdata, output tkeep, output tlast, output tuser, input tready);
  modport dst(input tvalid, input tdata, input tkeep, input tlast, input tuser, output tready);
  modport mon(input tvalid, input tready, input tdata, input tkeep, input tlast, input tuser);
endinterface
