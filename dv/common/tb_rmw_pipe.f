// Read-modify-write pipeline
rtl/common/gt_pkg.sv
rtl/common/gt_ram_1r1w.sv
rtl/common/gt_rmw_pipe.sv
rtl/checkers/gt_ram_checker.sv
rtl/checkers/gt_rmw_pipe_checker.sv
dv/common/tb_rmw_pipe_harness.sv
dv/common/tb_rmw_pipe.sv
