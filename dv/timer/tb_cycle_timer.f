// Cycle timer unit testbench
-f rtl/gt_tcqf.f
-f rtl/gt_checkers.f
dv/timer/tb_cycle_timer.sv
