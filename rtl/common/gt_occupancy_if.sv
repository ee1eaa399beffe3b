// Buffer occupancy and unit health seen by the register block and the top checker

// Values are sampled at the top level from the unit outputs, each as its unit updates it.
interface gt_occupancy_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  localparam int ACCT_W = CELL_CNT_W + 2;
  localparam int BLOCKS_W = 16;

  // Buffer manager
  logic        [NUM_GROUPS-1:0][           ROW_W:0]             group_free;

  // Admission accounts
  logic signed [    ACCT_W-1:0]                                 inflight;
  logic        [ NUM_PORTS-1:0][        ACCT_W-1:0]             reserve_used;
  logic signed [    ACCT_W-1:0]                                 shared_used;
  logic        [ NUM_PORTS-1:0][NUM_BE_CLASSES-1:0][ACCT_W-1:0] class_used;
  logic        [ NUM_PORTS-1:0][        ACCT_W-1:0]             reclaim_used;
  logic        [CELL_CNT_W-1:0]                                 group_floor;

  // Queue manager; queue cells are watched by the top checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [NUM_QUEUES-1:0][    CELL_CNT_W-1:0]             queue_cells;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  BLOCKS_W-1:0]                                 blocks_used;
  logic                                                         queue_fatal;

  modport regs(
      input group_free,
      input inflight,
      input reserve_used,
      input shared_used,
      input class_used,
      input reclaim_used,
      input group_floor,
      input blocks_used,
      input queue_fatal
  );
  modport mon(
      input group_free,
      input inflight,
      input reserve_used,
      input shared_used,
      input class_used,
      input reclaim_used,
      input group_floor,
      input queue_cells,
      input blocks_used,
      input queue_fatal
  );
endinterface
