// RAM wrappers mapped to the ASAP7 macro models, as synthesis maps them
+define+SYNTHESIS
rtl/common/gt_pkg.sv
rtl/common/gt_ram_sp.sv
rtl/common/gt_ram_1r1w.sv
rtl/checkers/gt_ram_checker.sv
rtl/common/macros/fakeram7_64x21.sv
rtl/common/macros/fakeram7_64x25.sv
rtl/common/macros/fakeram7_64x28.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeram7_256x34.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
dv/common/tb_ram_sp_harness.sv
dv/common/tb_ram_1r1w_harness.sv
dv/common/tb_ram.sv
