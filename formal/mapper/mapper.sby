[tasks]
budget
budget_cover

[options]
budget: mode bmc
budget: depth 11
budget_cover: mode cover
budget_cover: depth 11

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -U SYNTHESIS --top gt_mapper_formal gt_pkg.sv gt_parse_if.sv gt_cfg_if.sv gt_cycle_if.sv gt_table_if.sv gt_decision_if.sv gt_ram_1r1w.sv gt_rmw_pipe.sv gt_mapper.sv gt_mapper_formal.sv
prep -top gt_mapper_formal

[files]
../../rtl/common/gt_pkg.sv
../../rtl/common/gt_parse_if.sv
../../rtl/common/gt_cfg_if.sv
../../rtl/common/gt_cycle_if.sv
../../rtl/common/gt_table_if.sv
../../rtl/common/gt_decision_if.sv
../../rtl/common/gt_ram_1r1w.sv
../../rtl/common/gt_rmw_pipe.sv
../../rtl/ingress/gt_mapper.sv
gt_mapper_formal.sv
