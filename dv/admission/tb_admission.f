// Admission unit testbench
rtl/common/gt_pkg.sv
rtl/common/gt_cfg_if.sv
rtl/common/gt_decision_if.sv
rtl/common/gt_store_if.sv
rtl/common/gt_cell_event_if.sv
rtl/common/gt_acct_move_if.sv
rtl/common/gt_enq_if.sv
rtl/admission/gt_admission.sv
dv/admission/tb_admission.sv
