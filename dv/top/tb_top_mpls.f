-f rtl/gt_tcqf_mpls.f
-f rtl/gt_checkers.f
+incdir+dv/top
dv/coverage/gt_tb_cover.sv
dv/top/gt_tb_if.sv
dv/top/gt_tb_pkg.sv
dv/top/tb_top.sv
dv/model/gt_ref_model.c
