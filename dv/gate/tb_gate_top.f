// Top-level testbench around the layout build's netlist
+define+GT_LAYOUT_BUILD
+incdir+dv/top
rtl/common/gt_pkg.sv
dv/top/gt_tb_if.sv
dv/top/gt_tb_pkg.sv
dv/top/tb_top.sv
dv/gate/gt_gate_x_watch.sv
dv/gate/gt_gate_x_bind.sv
dv/model/gt_ref_model.c
