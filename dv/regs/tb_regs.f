-f rtl/gt_tcqf.f
-f rtl/gt_checkers.f
dv/regs/tb_regs.sv
