[tasks]
k2_heads : k2
k2_order : k2
k2_reach : k2
qm_queues : qm
qm_queues_reach : qm
qm_flush : qm
qm_flush_reach : qm

[options]
k2_heads: mode bmc
k2_heads: depth 16
k2_order: mode bmc
k2_order: depth 13
k2_reach: mode cover
k2_reach: depth 24
qm_queues: mode bmc
qm_queues: depth 7
qm_queues_reach: mode cover
qm_queues_reach: depth 8
qm_flush: mode bmc
qm_flush: depth 7
qm_flush_reach: mode cover
qm_flush_reach: depth 15

[engines]
k2_heads: smtbmc yices
k2_order: abc bmc3
k2_reach: smtbmc yices
qm: smtbmc yices

[script]
k2_heads: read_slang -D FORMAL -U SYNTHESIS -G CHECK=1 --top gt_qm_queue_formal gt_pkg_small_desc.sv gt_qm_pkg_k2.sv gt_qm_queue.sv gt_qm_queue_formal.sv
k2_order: read_slang -D FORMAL -U SYNTHESIS -G CHECK=2 --top gt_qm_queue_formal gt_pkg_small_desc.sv gt_qm_pkg_k2.sv gt_qm_queue.sv gt_qm_queue_formal.sv
k2_reach: read_slang -D FORMAL -U SYNTHESIS -G CHECK=3 --top gt_qm_queue_formal gt_pkg_small_desc.sv gt_qm_pkg_k2.sv gt_qm_queue.sv gt_qm_queue_formal.sv
k2: prep -top gt_qm_queue_formal
qm_queues: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G CHECK=1 -G SCOPE=1 --top gt_queue_manager_formal gt_pkg_qm.sv gt_qm_pkg_qm.sv gt_enq_if.sv gt_queue_port_if.sv gt_acct_move_if.sv gt_reclaim_if.sv gt_cycle_if.sv gt_cfg_if.sv gt_ram_1r1w.sv gt_fifo.sv gt_secded_enc_free.sv gt_secded_dec_free.sv gt_qm_rr_arbiter.sv gt_qm_queue.sv gt_qm_reclaim.sv gt_qm_block_enc.sv gt_qm_block_dec.sv gt_qm_fill_code.sv gt_qm_head_ram.sv gt_qm_read_arbiter.sv gt_qm_list.sv gt_qm_wb_ram.sv gt_qm_block_store.sv gt_qm_detach.sv gt_qm_errors.sv gt_qm_read_track.sv gt_queue_manager.sv gt_queue_manager_checker_unbound.sv gt_queue_manager_formal.sv
qm_queues_reach: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G CHECK=2 -G SCOPE=1 --top gt_queue_manager_formal gt_pkg_qm.sv gt_qm_pkg_qm.sv gt_enq_if.sv gt_queue_port_if.sv gt_acct_move_if.sv gt_reclaim_if.sv gt_cycle_if.sv gt_cfg_if.sv gt_ram_1r1w.sv gt_fifo.sv gt_secded_enc_free.sv gt_secded_dec_free.sv gt_qm_rr_arbiter.sv gt_qm_queue.sv gt_qm_reclaim.sv gt_qm_block_enc.sv gt_qm_block_dec.sv gt_qm_fill_code.sv gt_qm_head_ram.sv gt_qm_read_arbiter.sv gt_qm_list.sv gt_qm_wb_ram.sv gt_qm_block_store.sv gt_qm_detach.sv gt_qm_errors.sv gt_qm_read_track.sv gt_queue_manager.sv gt_queue_manager_checker_unbound.sv gt_queue_manager_formal.sv
qm_flush: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G CHECK=1 --top gt_queue_manager_formal gt_pkg_qm.sv gt_qm_pkg_qm.sv gt_enq_if.sv gt_queue_port_if.sv gt_acct_move_if.sv gt_reclaim_if.sv gt_cycle_if.sv gt_cfg_if.sv gt_ram_1r1w.sv gt_fifo.sv gt_secded_enc_free.sv gt_secded_dec_free.sv gt_qm_rr_arbiter.sv gt_qm_queue.sv gt_qm_reclaim.sv gt_qm_block_enc.sv gt_qm_block_dec.sv gt_qm_fill_code.sv gt_qm_head_ram.sv gt_qm_read_arbiter.sv gt_qm_list.sv gt_qm_wb_ram.sv gt_qm_block_store.sv gt_qm_detach.sv gt_qm_errors.sv gt_qm_read_track.sv gt_queue_manager.sv gt_queue_manager_checker_unbound.sv gt_queue_manager_formal.sv
qm_flush_reach: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G CHECK=2 --top gt_queue_manager_formal gt_pkg_qm.sv gt_qm_pkg_qm.sv gt_enq_if.sv gt_queue_port_if.sv gt_acct_move_if.sv gt_reclaim_if.sv gt_cycle_if.sv gt_cfg_if.sv gt_ram_1r1w.sv gt_fifo.sv gt_secded_enc_free.sv gt_secded_dec_free.sv gt_qm_rr_arbiter.sv gt_qm_queue.sv gt_qm_reclaim.sv gt_qm_block_enc.sv gt_qm_block_dec.sv gt_qm_fill_code.sv gt_qm_head_ram.sv gt_qm_read_arbiter.sv gt_qm_list.sv gt_qm_wb_ram.sv gt_qm_block_store.sv gt_qm_detach.sv gt_qm_errors.sv gt_qm_read_track.sv gt_queue_manager.sv gt_queue_manager_checker_unbound.sv gt_queue_manager_formal.sv
qm: prep -top gt_queue_manager_formal
qm_queues_reach: chformal -assert -remove
qm_flush_reach: chformal -assert -remove
flatten
splitcells
splitnets
opt_clean -purge
opt -fast

[files]
../../build/formal/src/gt_pkg_small_desc.sv
../../build/formal/src/gt_qm_pkg_k2.sv
../../rtl/queue/gt_qm_queue.sv
gt_qm_queue_formal.sv
../../build/formal/src/gt_pkg_qm.sv
../../build/formal/src/gt_qm_pkg_qm.sv
../../build/formal/src/gt_queue_manager_checker_unbound.sv
../../rtl/common/gt_enq_if.sv
../../rtl/common/gt_queue_port_if.sv
../../rtl/common/gt_acct_move_if.sv
../../rtl/common/gt_reclaim_if.sv
../../rtl/common/gt_cycle_if.sv
../../rtl/common/gt_cfg_if.sv
../../rtl/common/gt_ram_1r1w.sv
../../rtl/common/gt_fifo.sv
../../rtl/queue/gt_qm_rr_arbiter.sv
../../rtl/queue/gt_qm_queue.sv
../../rtl/queue/gt_qm_reclaim.sv
../../rtl/queue/gt_qm_block_enc.sv
../../rtl/queue/gt_qm_block_dec.sv
../../rtl/queue/gt_qm_fill_code.sv
../../rtl/queue/gt_qm_head_ram.sv
../../rtl/queue/gt_qm_read_arbiter.sv
../../rtl/queue/gt_qm_list.sv
../../rtl/queue/gt_qm_wb_ram.sv
../../rtl/queue/gt_qm_block_store.sv
../../rtl/queue/gt_qm_detach.sv
../../rtl/queue/gt_qm_errors.sv
../../rtl/queue/gt_qm_read_track.sv
../../rtl/queue/gt_queue_manager.sv
gt_queue_manager_formal.sv
gt_secded_enc_free.sv
gt_secded_dec_free.sv
