// Settings from the register block

// port_cfg holds both banks of each port. A unit uses the bank that its port's timer shows.
interface gt_cfg_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  port_cfg_t   [NUM_PORTS-1:0][1:0] port_cfg;
  global_cfg_t                      global_cfg;
  logic        [NUM_PORTS-1:0]      swap_arm;
  logic        [NUM_PORTS-1:0][BCOUNT_W-1:0] swap_bcount;
  logic                             init_done;

  // Interface table fields every parser and mapper needs each clock, both banks
  logic [NUM_IFS-1:0][NUM_PORTS-1:0][1:0]       iface_enable;
  logic [NUM_IFS-1:0][NUM_PORTS-1:0][1:0][2:0]  iface_tag_mode;

  // Error injection on the next write to the chosen memory
  logic                             inject_valid;
  mem_sel_e                         inject_mem;
  logic                             inject_double;

  modport regs(output port_cfg, output global_cfg, output swap_arm, output swap_bcount, input init_done,
               output inject_valid, output inject_mem, output inject_double,
               output iface_enable, output iface_tag_mode);
  modport unit(input port_cfg, input global_cfg, input swap_arm, input swap_bcount, input init_done,
               input inject_valid, input inject_mem, input inject_double,
               input iface_enable, input iface_tag_mode);
endinterface
