// Cycle timer schedule checks

module gt_timer_schedule_checker
  import gt_pkg::*;
#(
    parameter int REM_W   = 40,
    parameter int SPLIT_W = REM_W + 3
) (
    input logic                clk,
    input logic                rst_n,
    input logic                port_enable,
    input logic                enabled,
    input logic                running,
    input logic                bnd_valid,
    input logic                accept,
    input logic [BCOUNT_W-1:0] bcount,
    input logic [ CYCLE_W-1:0] cur_id,
    input logic [ CYCLE_W-1:0] bnd_id,
    input logic [   MAX_N-1:0] bnd_mask,
    input logic                bnd_resync,
    input logic                bnd_swap,
    input logic [     N_W-1:0] act_n,
    input logic [     N_W-1:0] oth_n,
    input logic [   REM_W-1:0] step_acc_low,
    input logic [         4:0] skips,
    input logic [REMAIN_W-1:0] remain_ns,
    input logic [REMAIN_W-1:0] remain_now_ns,
    input logic [REMAIN_W-1:0] remain_commit_ns,
    input logic                ahead,
    input logic [BCOUNT_W-1:0] bcount_next,
    input logic [BCOUNT_W-1:0] bcount_after,
    input logic [ SPLIT_W-1:0] remain,
    input logic [ SPLIT_W-1:0] remain_new,
    input logic [ SPLIT_W-1:0] elapsed,
    input logic [ SPLIT_W-1:0] adv_q,
    input logic [ SPLIT_W-1:0] remain_less,
    input logic [ SPLIT_W-1:0] remain_with_tc,
    input logic [ SPLIT_W-1:0] remain_cut,
    input logic [ SPLIT_W-1:0] remain_new_less,
    input logic [ SPLIT_W-1:0] derived_left,
    input logic [ SPLIT_W-1:0] swap_left,
    input logic [ SPLIT_W-1:0] elapsed_more,
    input logic [ SPLIT_W-1:0] elapsed_less,
    input logic [   REM_W-1:0] to_next,
    input logic [   REM_W-1:0] swap_to_next,
    input logic [   REM_W-1:0] tc_wide,
    input logic                due
);

  // Boundary count moves by one per boundary taken
  a_bcount_step :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> bcount == $past(bcount) + 1'b1)
  else $error("boundary count did not advance by one at a boundary");

  a_bcount_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !accept |=> bcount == $past(bcount))
  else $error("boundary count changed without a boundary");

  // A boundary is held unchanged until taken
  a_boundary_held :
  assert property (@(posedge clk) disable iff (!rst_n || !enabled)
      bnd_valid && !accept |=> bnd_valid && $stable(
      bnd_id
  ) && $stable(
      bnd_mask
  ) && $stable(
      bnd_resync
  ) && $stable(
      bnd_swap
  ))
  else $error("boundary changed or fell before it was taken");

  // A held boundary implies running, so port_enable alone decides whether it is shown
  a_boundary_running :
  assert property (@(posedge clk) disable iff (!rst_n) bnd_valid |-> running)
  else $error("boundary held while the timer is not running");

  // IDs stay below N
  a_id_range :
  assert property (@(posedge clk) disable iff (!rst_n) running && !bnd_valid |-> (32'(cur_id) < 32'(act_n)))
  else $error("cycle ID %0d not below N %0d", cur_id, act_n);

  a_boundary_id_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnd_valid |-> (32'(bnd_id) < 32'(bnd_swap ? oth_n : act_n)))
  else $error("boundary ID %0d not below N", bnd_id);

  // A normal boundary flushes the queue of the cycle that ends
  a_flush_old :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnd_valid && !bnd_resync |-> bnd_mask == (MAX_N'(1) << cur_id))
  else $error("boundary flushes %b, not the ending cycle %0d", bnd_mask, cur_id);

  a_flush_resync :
  assert property (@(posedge clk) disable iff (!rst_n) bnd_valid && bnd_resync |-> &bnd_mask)
  else $error("resynchronizing boundary does not flush every cycle queue");

  // A step only ever shortens the time left shown to the scheduler
  a_remain_now :
  assert property (@(posedge clk) disable iff (!rst_n) remain_now_ns <= remain_ns)
  else $error("remain_now_ns %0d above remain_ns %0d", remain_now_ns, remain_ns);

  // No time left is offered while the port is disabled
  a_remain_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !port_enable |-> (remain_ns == '0) && (remain_now_ns == '0))
  else $error("time left %0d offered with port_enable low", $sampled(remain_ns));

  // Whole value of a time kept in halves: upper half plus its pending carry, then the lower half
  function automatic logic signed [REM_W-1:0] whole(input logic [SPLIT_W-1:0] value);
    return {
      value[REM_W-1:REM_W/2] + (REM_W / 2)'($signed(value[SPLIT_W-1:REM_W])), value[REM_W/2-1:0]
    };
  endfunction

  // The next boundary counts stay one and two ahead
  a_bcount_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bcount_next == bcount + 1'b1) && (bcount_after == bcount + 32'd2))
  else
    $error(
        "boundary counts ahead %0d and %0d do not follow %0d", bcount_next, bcount_after, bcount
    );

  // Every time kept in halves equals the sum taken on the whole values
  a_split_remain_less :
  assert property (@(posedge clk) disable iff (!rst_n) whole(
      remain_less
  ) == whole(
      remain
  ) - whole(
      adv_q
  ))
  else $error("time left less the advance is wrong in halves");

  a_split_remain_with_tc :
  assert property (@(posedge clk) disable iff (!rst_n) whole(
      remain_with_tc
  ) == whole(
      remain
  ) - whole(
      adv_q
  ) + tc_wide)
  else $error("time left plus Tc is wrong in halves");

  a_split_remain_cut :
  assert property (@(posedge clk) disable iff (!rst_n) whole(
      remain_cut
  ) == whole(
      remain
  ) - whole(
      adv_q
  ) - step_acc_low)
  else $error("time left less the step sum is wrong in halves");

  a_split_remain_new :
  assert property (@(posedge clk) disable iff (!rst_n) whole(
      remain_new_less
  ) == whole(
      remain_new
  ) - whole(
      adv_q
  ))
  else $error("new time left less the advance is wrong in halves");

  a_split_derived :
  assert property (@(posedge clk) disable iff (!rst_n) (whole(
      derived_left
  ) == to_next - whole(
      elapsed
  ) - whole(
      adv_q
  )) && (whole(
      swap_left
  ) == swap_to_next - whole(
      elapsed
  ) - whole(
      adv_q
  )))
  else $error("time left to a derived boundary is wrong in halves");

  a_split_elapsed :
  assert property (@(posedge clk) disable iff (!rst_n) (whole(
      elapsed_more
  ) == whole(
      elapsed
  ) + whole(
      adv_q
  )) && (whole(
      elapsed_less
  ) == whole(
      adv_q
  ) - whole(
      remain
  )))
  else $error("elapsed time is wrong in halves");

  // A boundary falls due exactly when the whole time left is at or below zero
  a_split_due :
  assert property (@(posedge clk) disable iff (!rst_n) due == (whole(remain) <= 0))
  else $error("due %0d against time left %0d", due, whole(remain));

  c_resync :
  cover property (@(posedge clk) disable iff (!rst_n) accept && bnd_resync && !bnd_swap);

  c_swap :
  cover property (@(posedge clk) disable iff (!rst_n) accept && bnd_swap);

  c_skips_stacked :
  cover property (@(posedge clk) disable iff (!rst_n)
      running && (skips != '0) && (32'(skips) >= 32'(act_n)));

  // The time left at the commit clock is never above the time left now
  a_remain_commit :
  assert property (@(posedge clk) disable iff (!rst_n) remain_commit_ns <= remain_now_ns)
  else $error("remain_commit_ns %0d above remain_now_ns %0d", remain_commit_ns, remain_now_ns);

  // A boundary is announced once, and only while none is held or pending
  a_ahead_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ahead |=> !ahead)
  else $error("boundary announced on two clocks in a row");

  a_ahead_normal :
  assert property (@(posedge clk) disable iff (!rst_n) ahead |-> running && !bnd_valid && (skips == '0))
  else $error("boundary announced while a boundary is held or skips are pending");

  // A boundary already due is never announced
  a_ahead_not_due :
  assert property (@(posedge clk) disable iff (!rst_n) ahead |-> !$past(due))
  else $error("boundary announced after it fell due");

  c_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) ahead);

endmodule

bind gt_timer_schedule gt_timer_schedule_checker u_gt_timer_schedule_checker (
    .clk(clk),
    .rst_n(rst_n),
    .port_enable(port_enable),
    .enabled(enabled),
    .running(running),
    .bnd_valid(bnd_valid),
    .accept(accept),
    .bcount(bcount),
    .cur_id(cur_id),
    .bnd_id(bnd_id),
    .bnd_mask(bnd_mask),
    .bnd_resync(bnd_resync),
    .bnd_swap(bnd_swap),
    .act_n(act_n),
    .oth_n(oth_n),
    .step_acc_low(step_acc_low),
    .skips(skips),
    .remain_ns(tmr.remain_ns),
    .remain_now_ns(tmr.remain_now_ns),
    .remain_commit_ns(tmr.remain_commit_ns),
    .ahead(tmr.ahead),
    .bcount_next(bcount_next),
    .bcount_after(bcount_after),
    .remain(remain),
    .remain_new(remain_new),
    .elapsed(elapsed),
    .adv_q(adv_q),
    .remain_less(remain_less),
    .remain_with_tc(remain_with_tc),
    .remain_cut(remain_cut),
    .remain_new_less(remain_new_less),
    .derived_left(derived_left),
    .swap_left(swap_left),
    .elapsed_more(elapsed_more),
    .elapsed_less(elapsed_less),
    .to_next(to_next),
    .swap_to_next(swap_to_next),
    .tc_wide(tc_wide),
    .due(due)
);
