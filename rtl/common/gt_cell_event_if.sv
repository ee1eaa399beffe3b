// Cell allocations and frees reported to admission

// Sources of frees: read lanes 0..3, write-lane releases 4..7, reclaim 8.
interface gt_cell_event_if (
    input logic clk,
    input logic rst_n
);
  import gt_pkg::*;

  localparam int NUM_FREE_SRC = 2 * NUM_PIPES + 1;
  localparam int FREE_SRC_RECLAIM = 2 * NUM_PIPES;

  logic [NUM_PIPES-1:0][1:0]    alloc_cells;
  logic [NUM_FREE_SRC-1:0]      free_valid;
  acct_t [NUM_FREE_SRC-1:0]     free_acct;
  logic [NUM_FREE_SRC-1:0][2:0] free_cells;

  // Free cells of each group, for the group floor of best-effort admission
  logic [NUM_GROUPS-1:0][ROW_W:0] group_free;

  modport buffer(output alloc_cells, output free_valid, output free_acct, output free_cells,
                 output group_free);
  modport admission(input alloc_cells, input free_valid, input free_acct, input free_cells,
                    input group_free);
  modport mon(input alloc_cells, input free_valid, input free_acct, input free_cells,
              input group_free);
endinterface
