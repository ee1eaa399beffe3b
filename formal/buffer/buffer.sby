[tasks]
free_list_s2 : free_list
free_list_s3 : free_list
read_position

[options]
mode prove

[engines]
abc pdr

[script]
free_list_s2: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G NUM_SRC=2 -G OUT_DEPTH=2 --top gt_free_list_formal gt_pkg.sv gt_ram_1r1w.sv gt_secded_enc.sv gt_secded_dec.sv gt_free_list.sv gt_free_list_formal.sv
free_list_s3: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G NUM_SRC=3 -G OUT_DEPTH=2 --top gt_free_list_formal gt_pkg.sv gt_ram_1r1w.sv gt_secded_enc.sv gt_secded_dec.sv gt_free_list.sv gt_free_list_formal.sv
free_list: prep -top gt_free_list_formal
read_position: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G NUM_CTX=2 --top gt_read_lane_formal gt_pkg.sv gt_egress_if.sv gt_ram_1r1w.sv gt_fifo.sv gt_secded_enc.sv gt_secded_dec.sv gt_read_reorder.sv gt_read_lane.sv gt_read_lane_formal.sv
read_position: prep -flatten -top gt_read_lane_formal
read_position: splitnets -driver
read_position: opt_clean

[files]
../../rtl/common/gt_pkg.sv
../../rtl/common/gt_ram_1r1w.sv
../../rtl/common/gt_secded_enc.sv
../../build/formal/src/gt_secded_dec.sv
../../rtl/common/gt_egress_if.sv
../../rtl/common/gt_fifo.sv
../../rtl/buffer/gt_free_list.sv
../../rtl/buffer/gt_read_reorder.sv
../../rtl/buffer/gt_read_lane.sv
gt_free_list_formal.sv
gt_read_lane_formal.sv
