// Default build

// Common
rtl/common/gt_pkg.sv
rtl/common/gt_acct_move_if.sv
rtl/common/gt_axis_if.sv
rtl/common/gt_cell_event_if.sv
rtl/common/gt_cfg_if.sv
rtl/common/gt_commit_if.sv
rtl/common/gt_counter_if.sv
rtl/common/gt_cycle_if.sv
rtl/common/gt_decision_if.sv
rtl/common/gt_depart_if.sv
rtl/common/gt_egress_if.sv
rtl/common/gt_enq_if.sv
rtl/common/gt_occupancy_if.sv
rtl/common/gt_parse_if.sv
rtl/common/gt_port_stat_if.sv
rtl/common/gt_queue_port_if.sv
rtl/common/gt_reclaim_if.sv
rtl/common/gt_store_if.sv
rtl/common/gt_table_if.sv
rtl/common/gt_timer_if.sv
rtl/common/gt_ram_sp.sv
rtl/common/gt_ram_1r1w.sv
rtl/common/gt_secded_enc.sv
rtl/common/gt_secded_dec.sv
rtl/common/gt_fifo.sv
rtl/common/gt_rmw_pipe.sv

// Ingress
rtl/ingress/gt_parser.sv
rtl/ingress/gt_mapper.sv

// PE regulator
rtl/ingress/gt_pe_service.sv
rtl/ingress/gt_pe_regulator.sv

// Statistics
rtl/stats/gt_flow_counters.sv
rtl/stats/gt_statistics.sv

// Register block
rtl/regs/gt_regs_pkg.sv
rtl/regs/gt_reg_tables.sv
rtl/regs/gt_reg_interrupts.sv
rtl/regs/gt_register_block.sv

// Queue manager
rtl/queue/gt_qm_pkg.sv
rtl/queue/gt_qm_rr_arbiter.sv
rtl/queue/gt_qm_queue.sv
rtl/queue/gt_qm_reclaim.sv
rtl/queue/gt_qm_block_enc.sv
rtl/queue/gt_qm_block_dec.sv
rtl/queue/gt_qm_fill_code.sv
rtl/queue/gt_qm_head_ram.sv
rtl/queue/gt_qm_read_arbiter.sv
rtl/queue/gt_qm_list.sv
rtl/queue/gt_qm_wb_ram.sv
rtl/queue/gt_qm_block_store.sv
rtl/queue/gt_qm_detach.sv
rtl/queue/gt_qm_errors.sv
rtl/queue/gt_qm_read_track.sv
rtl/queue/gt_queue_manager.sv

// Admission
rtl/admission/gt_admission_pkg.sv
rtl/admission/gt_admission_verdict.sv
rtl/admission/gt_admission_accounts.sv
rtl/admission/gt_admission_enqueue.sv
rtl/admission/gt_admission.sv

// Cycle timer, egress scheduler and header rewriter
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

// Buffer manager
rtl/buffer/gt_free_list.sv
rtl/buffer/gt_cell_bank.sv
rtl/buffer/gt_write_pick.sv
rtl/buffer/gt_write_cell_list.sv
rtl/buffer/gt_write_lane.sv
rtl/buffer/gt_read_reorder.sv
rtl/buffer/gt_read_lane.sv
rtl/buffer/gt_reclaim_walker.sv
rtl/buffer/gt_buffer_manager.sv

// Top level
rtl/top/gt_ingress_gate.sv
rtl/top/gt_tcqf_top.sv
