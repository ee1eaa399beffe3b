// Top-level testbench around the layout build's netlist
+define+GT_LAYOUT_BUILD
+incdir+dv/top
rtl/common/gt_pkg.sv
dv/top/gt_tb_if.sv
dv/top/gt_tb_pkg.sv
dv/top/tb_top.sv
dv/model/gt_ref_model.c
