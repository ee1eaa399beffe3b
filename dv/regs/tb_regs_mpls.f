-f rtl/gt_tcqf_mpls.f
-f rtl/gt_checkers.f
dv/coverage/gt_tb_cover.sv
dv/regs/tb_regs.sv
