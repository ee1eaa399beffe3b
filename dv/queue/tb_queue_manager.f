// Queue manager unit testbench
rtl/common/gt_pkg.sv
rtl/common/gt_cfg_if.sv
rtl/common/gt_enq_if.sv
rtl/common/gt_queue_port_if.sv
rtl/common/gt_acct_move_if.sv
rtl/common/gt_reclaim_if.sv
rtl/common/gt_cycle_if.sv
rtl/common/gt_ram_sp.sv
rtl/common/gt_ram_1r1w.sv
rtl/common/gt_secded_enc.sv
rtl/common/gt_secded_dec.sv
rtl/common/gt_fifo.sv
rtl/queue/gt_qm_pkg.sv
rtl/queue/gt_qm_rr_arbiter.sv
rtl/queue/gt_qm_write_arbiter.sv
rtl/queue/gt_qm_list.sv
rtl/queue/gt_qm_block_store.sv
rtl/queue/gt_queue_manager.sv
rtl/checkers/gt_ram_checker.sv
rtl/checkers/gt_fifo_checker.sv
dv/queue/tb_queue_manager.sv
