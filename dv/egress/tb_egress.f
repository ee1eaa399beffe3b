// Egress testbench: timer, scheduler and rewriter of one port
rtl/common/gt_pkg.sv
rtl/common/gt_cfg_if.sv
rtl/common/gt_timer_if.sv
rtl/common/gt_port_stat_if.sv
rtl/common/gt_queue_port_if.sv
rtl/common/gt_commit_if.sv
rtl/common/gt_cycle_if.sv
rtl/common/gt_depart_if.sv
rtl/common/gt_egress_if.sv
rtl/common/gt_axis_if.sv
rtl/common/gt_ram_1r1w.sv
rtl/common/gt_fifo.sv
rtl/timer/gt_timer_pkg.sv
rtl/timer/gt_timer_measure.sv
rtl/timer/gt_timer_derive.sv
rtl/timer/gt_timer_schedule.sv
rtl/timer/gt_cycle_timer.sv
rtl/egress/gt_egress_divider.sv
rtl/egress/gt_egress_tx_model.sv
rtl/egress/gt_egress_pkg.sv
rtl/egress/gt_egress_dwrr.sv
rtl/egress/gt_egress_boundary.sv
rtl/egress/gt_egress_commit.sv
rtl/egress/gt_egress_scheduler.sv
rtl/egress/gt_header_rewriter.sv
rtl/checkers/gt_ram_checker.sv
rtl/checkers/gt_fifo_checker.sv
rtl/checkers/gt_timer_measure_checker.sv
rtl/checkers/gt_timer_derive_checker.sv
rtl/checkers/gt_timer_schedule_checker.sv
rtl/checkers/gt_egress_scheduler_checker.sv
rtl/checkers/gt_header_rewriter_checker.sv
dv/egress/tb_egress.sv
