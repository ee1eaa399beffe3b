-f rtl/gt_tcqf_mpls.f
-f rtl/gt_checkers.f
dv/regs/tb_regs.sv
