// Transmit cycle of every port, published by the schedulers

// A new cycle is published after the old queue has been flushed.
interface gt_cycle_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  logic [NUM_PORTS-1:0]                running;
  logic [NUM_PORTS-1:0]                boundary;
  logic [NUM_PORTS-1:0][CYCLE_W-1:0]   cycle_id;
  logic [NUM_PORTS-1:0][BCOUNT_W-1:0]  bcount;
  logic [NUM_PORTS-1:0][N_W-1:0]       n;
  logic [NUM_PORTS-1:0]                bank;

  modport sched(output running, output boundary, output cycle_id, output bcount, output n, output bank);
  modport user(input running, input boundary, input cycle_id, input bcount, input n, input bank);
endinterface
