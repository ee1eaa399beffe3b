// Cycle timer unit testbench
rtl/common/gt_pkg.sv
rtl/common/gt_cfg_if.sv
rtl/common/gt_timer_if.sv
rtl/common/gt_port_stat_if.sv
rtl/timer/gt_cycle_timer.sv
rtl/checkers/gt_cycle_timer_checker.sv
dv/timer/tb_cycle_timer.sv
