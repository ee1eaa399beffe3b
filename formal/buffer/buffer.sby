[tasks]
free_list_s2 : free_list proof
free_list_s3 : free_list proof
read_position : proof
read_position_l1 : read_position_any proof
read_position_l2 : read_position_any proof
read_position_l3 : read_position_any proof
read_position_c32 : read_position_any proof
write_quiet : write_cells_any proof
write_cells : write_cells_any bmc
write_cells_cover : write_cells_any cover
read_cells : read_cells_any induction
read_cells_cover : read_cells_any cover
reclaim_cells : reclaim_cells_any induction
reclaim_cells_cover : reclaim_cells_any cover
bank_access : bank_any proof
bank_access_cover : bank_any cover

[options]
proof: mode prove
bmc: mode bmc
induction: mode prove
cover: mode cover
write_cells: depth 20
write_cells_cover: depth 20
read_cells: depth 2
read_cells_cover: depth 8
reclaim_cells: depth 2
reclaim_cells_cover: depth 8
bank_access_cover: depth 8

[engines]
proof: abc pdr
bmc: smtbmc bitwuzla
induction: smtbmc bitwuzla
cover: smtbmc yices

[script]
free_list_s2: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G NUM_SRC=2 -G OUT_DEPTH=2 --top gt_free_list_formal gt_pkg.sv gt_ram_1r1w.sv gt_secded_enc.sv gt_secded_dec.sv gt_free_list.sv gt_free_list_formal.sv
free_list_s3: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G NUM_SRC=3 -G OUT_DEPTH=2 --top gt_free_list_formal gt_pkg.sv gt_ram_1r1w.sv gt_secded_enc.sv gt_secded_dec.sv gt_free_list.sv gt_free_list_formal.sv
free_list: prep -top gt_free_list_formal
read_position: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G NUM_CTX=2 --top gt_read_lane_formal gt_pkg.sv gt_egress_if.sv gt_ram_1r1w.sv gt_fifo.sv gt_secded_enc.sv gt_secded_dec.sv gt_read_reorder.sv gt_read_lane.sv gt_read_lane_formal.sv
read_position_l1: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G NUM_CTX=2 -G LANE=1 --top gt_read_lane_formal gt_pkg.sv gt_egress_if.sv gt_ram_1r1w.sv gt_fifo.sv gt_secded_enc.sv gt_secded_dec.sv gt_read_reorder.sv gt_read_lane.sv gt_read_lane_formal.sv
read_position_l2: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G NUM_CTX=2 -G LANE=2 --top gt_read_lane_formal gt_pkg.sv gt_egress_if.sv gt_ram_1r1w.sv gt_fifo.sv gt_secded_enc.sv gt_secded_dec.sv gt_read_reorder.sv gt_read_lane.sv gt_read_lane_formal.sv
read_position_l3: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G NUM_CTX=2 -G LANE=3 --top gt_read_lane_formal gt_pkg.sv gt_egress_if.sv gt_ram_1r1w.sv gt_fifo.sv gt_secded_enc.sv gt_secded_dec.sv gt_read_reorder.sv gt_read_lane.sv gt_read_lane_formal.sv
read_position_c32: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G NUM_CTX=32 --top gt_read_lane_formal gt_pkg.sv gt_egress_if.sv gt_ram_1r1w.sv gt_fifo.sv gt_secded_enc.sv gt_secded_dec.sv gt_read_reorder.sv gt_read_lane.sv gt_read_lane_formal.sv
read_position: prep -flatten -top gt_read_lane_formal
read_position: splitnets -driver
read_position: opt_clean
read_position_any: prep -flatten -top gt_read_lane_formal
read_position_any: splitnets -driver
read_position_any: opt_clean
write_cells_any: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS --top gt_write_cells_formal gt_pkg_cells.sv gt_axis_if.sv gt_ram_1r1w.sv gt_secded_enc.sv gt_write_pick.sv gt_write_cell_list.sv gt_write_lane.sv gt_write_cells_formal.sv
write_cells_any: prep -flatten -top gt_write_cells_formal
read_cells_any: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G NUM_CTX=2 --top gt_read_cells_formal gt_pkg.sv gt_egress_if.sv gt_ram_1r1w.sv gt_fifo.sv gt_secded_enc.sv gt_secded_dec.sv gt_read_reorder.sv gt_read_lane.sv gt_read_cells_formal.sv
read_cells_any: prep -flatten -top gt_read_cells_formal
reclaim_cells_any: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS --top gt_reclaim_cells_formal gt_pkg.sv gt_reclaim_if.sv gt_ram_1r1w.sv gt_fifo.sv gt_reclaim_walker.sv gt_reclaim_cells_formal.sv
reclaim_cells_any: prep -flatten -top gt_reclaim_cells_formal
write_cells_any: memory_map
read_cells_any: memory_map
reclaim_cells_any: memory_map
write_cells_any: opt_clean
read_cells_any: opt_clean
reclaim_cells_any: opt_clean
write_cells_any: splitnets -driver
read_cells_any: splitnets -driver
reclaim_cells_any: splitnets -driver
write_cells_any: opt_clean
read_cells_any: opt_clean
reclaim_cells_any: opt_clean
write_quiet: select -assert-count 1 t:$check n:*f_write_quiet %i
write_quiet: chformal -assert -remove t:$check n:*f_write_quiet %d
bank_any: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS --top gt_bank_access_formal gt_pkg.sv gt_axis_if.sv gt_store_if.sv gt_cell_event_if.sv gt_commit_if.sv gt_egress_if.sv gt_reclaim_if.sv gt_cfg_if.sv gt_ram_sp_free.sv gt_ram_1r1w_free.sv gt_secded_enc.sv gt_secded_dec.sv gt_fifo.sv gt_free_list.sv gt_read_lane_free.sv gt_write_lane_free.sv gt_reclaim_walker_free.sv gt_cell_bank.sv gt_buffer_manager.sv gt_bank_access_formal.sv
bank_any: prep -flatten -top gt_bank_access_formal
bank_any: memory_map
bank_any: opt_clean

[files]
../../rtl/common/gt_pkg.sv
../../build/formal/src/gt_pkg_cells.sv
../../rtl/common/gt_ram_1r1w.sv
../../rtl/common/gt_secded_enc.sv
../../build/formal/src/gt_secded_dec.sv
../../rtl/common/gt_egress_if.sv
../../rtl/common/gt_axis_if.sv
../../rtl/common/gt_reclaim_if.sv
../../rtl/common/gt_store_if.sv
../../rtl/common/gt_cell_event_if.sv
../../rtl/common/gt_commit_if.sv
../../rtl/common/gt_cfg_if.sv
../../rtl/common/gt_fifo.sv
../../rtl/buffer/gt_free_list.sv
../../rtl/buffer/gt_read_reorder.sv
../../rtl/buffer/gt_read_lane.sv
../../rtl/buffer/gt_write_pick.sv
../../rtl/buffer/gt_write_cell_list.sv
../../rtl/buffer/gt_write_lane.sv
../../rtl/buffer/gt_reclaim_walker.sv
../../rtl/buffer/gt_cell_bank.sv
../../rtl/buffer/gt_buffer_manager.sv
gt_free_list_formal.sv
gt_read_lane_formal.sv
gt_write_cells_formal.sv
gt_read_cells_formal.sv
gt_reclaim_cells_formal.sv
gt_bank_access_formal.sv
gt_ram_sp_free.sv
gt_ram_1r1w_free.sv
gt_read_lane_free.sv
gt_write_lane_free.sv
gt_reclaim_walker_free.sv
