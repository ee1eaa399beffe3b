[tasks]
k4_counts
k4_order
k4_reach

[options]
k4_counts: mode prove
k4_order: mode bmc
k4_order: depth 8
k4_reach: mode cover
k4_reach: depth 12

[engines]
k4_counts: abc pdr
k4_order: abc bmc3
k4_reach: smtbmc yices

[script]
k4_counts: read_slang -D FORMAL -U SYNTHESIS -G CHECK=1 --top gt_qm_list_formal gt_pkg_small_desc.sv gt_qm_pkg_k4.sv gt_qm_list.sv gt_qm_list_formal.sv
k4_order: read_slang -D FORMAL -U SYNTHESIS -G CHECK=2 --top gt_qm_list_formal gt_pkg_small_desc.sv gt_qm_pkg_k4.sv gt_qm_list.sv gt_qm_list_formal.sv
k4_reach: read_slang -D FORMAL -U SYNTHESIS -G CHECK=3 --top gt_qm_list_formal gt_pkg_small_desc.sv gt_qm_pkg_k4.sv gt_qm_list.sv gt_qm_list_formal.sv
prep -top gt_qm_list_formal
flatten
splitcells
splitnets
opt_clean -purge
opt -fast

[files]
../../build/formal/src/gt_pkg_small_desc.sv
../../build/formal/src/gt_qm_pkg_k4.sv
../../rtl/queue/gt_qm_list.sv
gt_qm_list_formal.sv
