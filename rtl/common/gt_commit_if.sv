// Scheduler commits to the read lanes

interface gt_commit_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  logic    [NUM_PORTS-1:0] valid;
  logic    [NUM_PORTS-1:0] ready;
  commit_t [NUM_PORTS-1:0] commit;

  modport sched(output valid, output commit, input ready);
  modport buffer(input valid, input commit, output ready);
  modport mon(input valid, input ready, input commit);
endinterface
