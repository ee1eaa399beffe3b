[tasks]
w4
w14
w16
w52
w64

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
w4: read_slang -D FORMAL -U SYNTHESIS -G DATA_W=4 --top gt_secded_formal gt_pkg.sv gt_secded_enc.sv gt_secded_dec.sv gt_secded_formal.sv
w14: read_slang -D FORMAL -U SYNTHESIS -G DATA_W=14 --top gt_secded_formal gt_pkg.sv gt_secded_enc.sv gt_secded_dec.sv gt_secded_formal.sv
w16: read_slang -D FORMAL -U SYNTHESIS -G DATA_W=16 --top gt_secded_formal gt_pkg.sv gt_secded_enc.sv gt_secded_dec.sv gt_secded_formal.sv
w52: read_slang -D FORMAL -U SYNTHESIS -G DATA_W=52 --top gt_secded_formal gt_pkg.sv gt_secded_enc.sv gt_secded_dec.sv gt_secded_formal.sv
w64: read_slang -D FORMAL -U SYNTHESIS -G DATA_W=64 --top gt_secded_formal gt_pkg.sv gt_secded_enc.sv gt_secded_dec.sv gt_secded_formal.sv
prep -top gt_secded_formal

[files]
../../rtl/common/gt_pkg.sv
../../rtl/common/gt_secded_enc.sv
../../build/formal/src/gt_secded_dec.sv
gt_secded_formal.sv
