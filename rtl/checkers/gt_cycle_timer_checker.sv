// Cycle timer checks

module gt_cycle_timer_checker
  import gt_pkg::*;
(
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
    input logic [         3:0] div_state,
    input logic [         1:0] div_kind,
    input logic [        49:0] step_acc,
    input logic                step_start,
    input logic                step_seen,
    input logic [         4:0] skips,
    input logic [REMAIN_W-1:0] remain_ns,
    input logic [REMAIN_W-1:0] remain_now_ns
);

  localparam logic [3:0] DIV_FIRST = 4'd1;
  localparam logic [3:0] DIV_RESULT = 4'd7;
  localparam logic [1:0] KIND_STEP = 2'd1;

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

  // A step only ever shortens the time left shown to the scheduler
  a_remain_now :
  assert property (@(posedge clk) disable iff (!rst_n) remain_now_ns <= remain_ns)
  else $error("remain_now_ns %0d above remain_ns %0d", remain_now_ns, remain_ns);

  // No time left is offered while the port is disabled
  a_remain_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !port_enable |-> (remain_ns == '0) && (remain_now_ns == '0))
  else $error("time left %0d offered with port_enable low", $sampled(remain_ns));

  c_divide_done :
  cover property (@(posedge clk) disable iff (!rst_n) div_state == DIV_RESULT);

  c_resync :
  cover property (@(posedge clk) disable iff (!rst_n) accept && bnd_resync && !bnd_swap);

  c_swap :
  cover property (@(posedge clk) disable iff (!rst_n) accept && bnd_swap);

  c_skips_stacked :
  cover property (@(posedge clk) disable iff (!rst_n)
      running && (skips != '0) && (32'(skips) >= 32'(act_n)));


endmodule

bind gt_cycle_timer gt_cycle_timer_checker u_gt_cycle_timer_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .port_enable  (cfg.global_cfg.port_enable[PORT]),
    .enabled      (enabled),
    .running      (running),
    .bnd_valid    (bnd_valid),
    .accept       (accept),
    .bcount       (bcount),
    .cur_id       (cur_id),
    .bnd_id       (bnd_id),
    .bnd_mask     (bnd_mask),
    .bnd_resync   (bnd_resync),
    .bnd_swap     (bnd_swap),
    .act_n        (act_n),
    .oth_n        (oth_n),
    .div_state    (div_state),
    .div_kind     (div_kind),
    .step_acc     (step_acc),
    .step_start   (step_start),
    .step_seen    (step_seen),
    .skips        (skips),
    .remain_ns    (tmr.remain_ns),
    .remain_now_ns(tmr.remain_now_ns)
);
