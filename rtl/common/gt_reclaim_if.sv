// Dropped frames sent to the buffer for freeing

interface gt_reclaim_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  logic              valid;
  logic              ready;
  desc_t             desc;
  logic [PORT_W-1:0] port;

  modport queue(output valid, output desc, output port, input ready);
  modport buffer(input valid, input desc, input port, output ready);
  modport mon(input valid, input ready, input desc, input port);
endinterface
