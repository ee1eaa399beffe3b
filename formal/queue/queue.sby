[tasks]
k2_heads
k2_order
k2_reach

[options]
k2_heads: mode bmc
k2_heads: depth 16
k2_order: mode bmc
k2_order: depth 13
k2_reach: mode cover
k2_reach: depth 24

[engines]
k2_heads: smtbmc yices
k2_order: abc bmc3
k2_reach: smtbmc yices

[script]
k2_heads: read_slang -D FORMAL -U SYNTHESIS -G CHECK=1 --top gt_qm_queue_formal gt_pkg_small_desc.sv gt_qm_pkg_k2.sv gt_qm_queue.sv gt_qm_queue_formal.sv
k2_order: read_slang -D FORMAL -U SYNTHESIS -G CHECK=2 --top gt_qm_queue_formal gt_pkg_small_desc.sv gt_qm_pkg_k2.sv gt_qm_queue.sv gt_qm_queue_formal.sv
k2_reach: read_slang -D FORMAL -U SYNTHESIS -G CHECK=3 --top gt_qm_queue_formal gt_pkg_small_desc.sv gt_qm_pkg_k2.sv gt_qm_queue.sv gt_qm_queue_formal.sv
prep -top gt_qm_queue_formal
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
