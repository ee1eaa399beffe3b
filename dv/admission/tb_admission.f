// Admission unit testbench
-f rtl/gt_tcqf.f
-f rtl/gt_checkers.f
dv/admission/tb_admission.sv
