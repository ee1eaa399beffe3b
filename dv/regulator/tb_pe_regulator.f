// PE regulator unit testbench
rtl/common/gt_pkg.sv
rtl/common/gt_parse_if.sv
rtl/common/gt_cfg_if.sv
rtl/common/gt_cycle_if.sv
rtl/common/gt_table_if.sv
rtl/common/gt_decision_if.sv
rtl/common/gt_ram_sp.sv
rtl/common/gt_ram_1r1w.sv
rtl/common/gt_rmw_pipe.sv
rtl/ingress/gt_pe_service.sv
rtl/ingress/gt_pe_regulator.sv
rtl/checkers/gt_ram_checker.sv
rtl/checkers/gt_rmw_pipe_checker.sv
rtl/checkers/gt_pe_regulator_checker.sv
dv/regulator/tb_pe_regulator.sv
