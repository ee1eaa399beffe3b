[tasks]
free_list_s3
free_list_s9

[options]
mode prove

[engines]
abc pdr

[script]
free_list_s3: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G NUM_SRC=3 -G OUT_DEPTH=4 --top gt_free_list_formal gt_pkg.sv gt_ram_1r1w.sv gt_secded_enc.sv gt_secded_dec.sv gt_free_list.sv gt_free_list_formal.sv
free_list_s9: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G NUM_SRC=9 -G OUT_DEPTH=8 --top gt_free_list_formal gt_pkg.sv gt_ram_1r1w.sv gt_secded_enc.sv gt_secded_dec.sv gt_free_list.sv gt_free_list_formal.sv
prep -top gt_free_list_formal

[files]
../../rtl/common/gt_pkg.sv
../../rtl/common/gt_ram_1r1w.sv
../../rtl/common/gt_secded_enc.sv
../../build/formal/src/gt_secded_dec.sv
../../rtl/buffer/gt_free_list.sv
gt_free_list_formal.sv
