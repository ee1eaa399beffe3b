// Bound checkers, simulation only

// Common
rtl/checkers/gt_ram_checker.sv
rtl/checkers/gt_fifo_checker.sv
rtl/checkers/gt_rmw_pipe_checker.sv

// Ingress
rtl/checkers/gt_parser_checker.sv
rtl/checkers/gt_mapper_checker.sv

// PE regulator
rtl/checkers/gt_pe_regulator_checker.sv

// Statistics
rtl/checkers/gt_flow_counters_checker.sv

// Register block
rtl/checkers/gt_register_block_checker.sv

// Queue manager
rtl/checkers/gt_queue_manager_checker.sv

// Admission
rtl/checkers/gt_admission_checker.sv
rtl/checkers/gt_admission_accounts_checker.sv

// Cycle timer, egress scheduler and header rewriter
rtl/checkers/gt_timer_measure_checker.sv
rtl/checkers/gt_timer_derive_checker.sv
rtl/checkers/gt_timer_schedule_checker.sv
rtl/checkers/gt_egress_scheduler_checker.sv
rtl/checkers/gt_header_rewriter_checker.sv

// Buffer manager
rtl/checkers/gt_buffer_manager_checker.sv
rtl/checkers/gt_write_pick_checker.sv

// Top
rtl/checkers/gt_tcqf_top_checker.sv
