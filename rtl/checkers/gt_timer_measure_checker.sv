// Cycle timer step measurement checks

module gt_timer_measure_checker
  import gt_pkg::*;
#(
    parameter int FULL_W = TIME_W + FRAC_W
) (
    input logic              clk,
    input logic              rst_n,
    input logic [FULL_W-1:0] ptp_q,
    input logic [FULL_W-1:0] ptp_qq,
    input logic [      47:0] adv_last,
    input logic [FULL_W-1:0] step_full
);

  // The step measured in slices equals the jump less the last advance
  a_step_slices :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) |-> step_full == $past(
      ptp_q - ptp_qq - FULL_W'(adv_last), 2
  ))
  else $error("step measured in slices is wrong");

endmodule

bind gt_timer_measure gt_timer_measure_checker u_gt_timer_measure_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ptp_q(ptp_q),
    .ptp_qq(ptp_qq),
    .adv_last(adv_last),
    .step_full(step_full)
);
