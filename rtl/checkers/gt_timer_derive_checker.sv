// Cycle timer derivation checks

module gt_timer_derive_checker
  import gt_pkg::*;
#(
    parameter int REM_W   = 40,
    parameter int SPLIT_W = REM_W + 3,
    parameter int FULL_W  = TIME_W + FRAC_W
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      enabled,
    input logic        [        3:0] div_state,
    input logic        [        1:0] div_kind,
    input logic        [       49:0] step_acc,
    input logic                      step_start,
    input logic                      step_seen,
    input logic        [SPLIT_W-1:0] remain,
    input logic        [SPLIT_W-1:0] remain_new,
    input logic        [       49:0] step_ahead,
    input logic        [       49:0] distance,
    input logic        [ FULL_W-1:0] div_time,
    input logic        [  REM_W-1:0] div_offset,
    input logic        [ TIME_W-1:0] div_phase,
    input logic        [ TIME_W-1:0] dividend,
    input logic        [ FRAC_W-1:0] div_frac,
    input logic        [   TC_W-1:0] div_tc,
    input logic signed [   TC_W+3:0] tc_multiple[MAX_N+1]
);

  localparam logic [3:0] DIV_FIRST = 4'd1;
  localparam logic [3:0] DIV_START = 4'd4;
  localparam logic [3:0] DIV_CLASSIFY = 4'd11;
  localparam logic [3:0] DIV_RESULT = 4'd7;
  localparam logic [1:0] KIND_STEP = 2'd1;

  // The divider reaches its result within the bound
  a_divide_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !enabled || step_start || step_seen)
      (div_state == DIV_FIRST) |-> ##[1:DIVIDE_MAX_CLOCKS] (div_state == DIV_RESULT))
  else $error("derivation took more than %0d clocks", DIVIDE_MAX_CLOCKS);

  // Steps add up only while a step derivation runs
  a_step_sum_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((div_state != '0) && (div_kind == KIND_STEP)) |-> (step_acc == '0))
  else $error("step sum %0d held outside a step derivation", $sampled(step_acc));

  // The forward part of the step sum follows the sum
  a_step_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) step_ahead == ($signed(
      step_acc
  ) < 0 ? '0 : step_acc))
  else $error("forward step sum %0d does not follow the sum %0d", step_ahead, $signed(step_acc));

  // The dividend formed in slices equals the snapshot plus the offset less the phase
  a_dividend_slices :
  assert property (@(posedge clk) disable iff (!rst_n)
      (div_state == DIV_START) |->
      {dividend, div_frac} == div_time + FULL_W'($signed(
      div_offset
  )) - {div_phase, FRAC_W'(0)})
  else $error("dividend formed in slices is wrong");

  // Whole value of a time kept in halves: upper half plus its pending carry, then the lower half
  function automatic logic signed [REM_W-1:0] whole(input logic [SPLIT_W-1:0] value);
    return {
      value[REM_W-1:REM_W/2] + (REM_W / 2)'($signed(value[SPLIT_W-1:REM_W])), value[REM_W/2-1:0]
    };
  endfunction

  // The distance is the gap at the derivation's end plus the step sum, and the class multiples
  // of Tc are in place when it is classified
  a_distance :
  assert property (@(posedge clk) disable iff (!rst_n) (div_state == DIV_CLASSIFY) |-> $signed(
      distance
  ) == 50'($past(
      whole(remain_new), 3
  )) - 50'($past(
      whole(remain), 3
  )) + $signed(
      step_acc
  ))
  else $error("distance %0d is not the gap plus the step sum", $signed(distance));

  a_class_multiples :
  assert property (@(posedge clk) disable iff (!rst_n)
      (div_state == DIV_CLASSIFY) |->
      (tc_multiple[0] == -(TC_W + 4)'(div_tc)) && (tc_multiple[1] == '0) &&
      (tc_multiple[MAX_N] == (TC_W + 4)'(MAX_N - 1) * (TC_W + 4)'(div_tc)))
  else $error("multiples of Tc not in place for the classification");

  c_divide_done :
  cover property (@(posedge clk) disable iff (!rst_n) div_state == DIV_RESULT);

endmodule

bind gt_timer_derive gt_timer_derive_checker u_gt_timer_derive_checker (
    .clk(clk),
    .rst_n(rst_n),
    .enabled(enabled),
    .div_state(div_state),
    .div_kind(div_kind),
    .step_acc(step_acc),
    .step_start(step_start),
    .step_seen(step_seen),
    .remain(remain),
    .remain_new(remain_new),
    .step_ahead(step_ahead),
    .distance(distance),
    .div_time(div_time),
    .div_offset(div_offset),
    .div_phase(div_phase),
    .dividend(dividend),
    .div_frac(div_frac),
    .div_tc(div_tc),
    .tc_multiple(tc_multiple)
);
