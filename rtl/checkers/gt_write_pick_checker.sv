// Write lane pick checks

module gt_write_pick_checker
  import gt_pkg::*;
#(
    parameter int HISTORY = 3
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [             3:0]                slot_phase,
    input logic [STAGE_FRAMES-1:0]                slot_decided,
    input logic [STAGE_FRAMES-1:0][HISTORY*5-1:0] history,
    input logic [STAGE_FRAMES-1:0]                history_hit
);

  // Match each decided frame's history against this slot directly. A history packs its valid bits
  // above its phases, newest in the low bits.
  logic [STAGE_FRAMES-1:0] direct_hit;

  always_comb begin
    for (int e = 0; e < STAGE_FRAMES; e++) begin
      direct_hit[e] = 1'b0;
      for (int h = 0; h < HISTORY; h++) begin
        if (history[e][HISTORY*4+h] && (history[e][h*4+:4] == slot_phase)) begin
          direct_hit[e] = 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < STAGE_FRAMES; e++) begin : g_frame
    a_history_hit :
    assert property (@(posedge clk) disable iff (!rst_n) slot_decided[e] |->
        (history_hit[e] == direct_hit[e]))
    else
      $error(
          "frame %0d history match %0b a clock ahead differs from %0b",
          e,
          $sampled(
              history_hit[e]
          ),
          $sampled(
              direct_hit[e]
          )
      );
  end

endmodule

bind gt_write_pick gt_write_pick_checker #(
    .HISTORY(HISTORY)
) u_write_pick_checker (
    .clk(clk),
    .rst_n(rst_n),
    .slot_phase(slot_phase),
    .slot_decided(slot_decided),
    .history(slot_history),
    .history_hit(history_hit)
);
