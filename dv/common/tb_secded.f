// SECDED encoder and decoder
rtl/common/gt_pkg.sv
rtl/common/gt_secded_enc.sv
rtl/common/gt_secded_dec.sv
dv/common/tb_secded_harness.sv
dv/common/tb_secded.sv
