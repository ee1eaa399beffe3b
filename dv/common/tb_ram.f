// RAM wrappers, behavioral
rtl/common/gt_pkg.sv
rtl/common/gt_ram_sp.sv
rtl/common/gt_ram_1r1w.sv
rtl/checkers/gt_ram_checker.sv
dv/common/tb_ram_sp_harness.sv
dv/common/tb_ram_1r1w_harness.sv
dv/common/tb_ram.sv
