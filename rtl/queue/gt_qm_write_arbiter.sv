// Block write arbiter

module gt_qm_write_arbiter
  import gt_qm_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [NUM_QUEUE_LISTS-1:0]             waiting,
    input  logic [NUM_QUEUE_LISTS-1:0][FILL_W-1:0] active_cnt,
    output logic [NUM_QUEUE_LISTS-1:0]             take
);

  localparam int NUM_LEVELS = BLOCK_DESCS + 1;

  logic [NUM_QUEUE_LISTS-1:0]                      candidate;
  logic [     NUM_LEVELS-1:0]                      level_any;
  logic [     NUM_LEVELS-1:0][NUM_QUEUE_LISTS-1:0] level_mask;
  logic [NUM_QUEUE_LISTS-1:0]                      chosen_mask;
  logic [NUM_QUEUE_LISTS-1:0]                      pick;
  logic [NUM_QUEUE_LISTS-1:0]                      take_q;

  // Skip the list being written now, its waiting flag clears at the end of this clock
  assign candidate = waiting & ~take_q;

  // Group candidates by the fill of their active block
  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_level
    for (genvar q = 0; q < NUM_QUEUE_LISTS; q++) begin : g_queue
      assign level_mask[level][q] = candidate[q] && (active_cnt[q] == FILL_W'(level));
    end
    assign level_any[level] = |level_mask[level];
  end

  // Serve the fullest active block first, it is closest to losing a descriptor
  always_comb begin
    chosen_mask = '0;
    for (int level = 0; level < NUM_LEVELS; level++) begin
      if (level_any[level]) begin
        chosen_mask = level_mask[level];
      end
    end
  end

  // Take the lowest list of that group
  always_comb begin
    pick = '0;
    for (int q = NUM_QUEUE_LISTS - 1; q >= 0; q--) begin
      if (chosen_mask[q]) begin
        pick = '0;
        pick[q] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q <= '0;
    end else begin
      take_q <= pick;
    end
  end

  assign take = take_q;

endmodule
