[tasks]
frames
frames_reach
moves

[options]
frames: mode prove
frames: depth 6
frames_reach: mode cover
frames_reach: depth 14
moves: mode bmc
moves: depth 12

[engines]
frames: smtbmc yices
frames_reach: smtbmc yices
moves: smtbmc yices

[script]
frames: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G SCOPE=0 --top gt_admission_formal gt_pkg_admission.sv gt_decision_if.sv gt_store_if.sv gt_cell_event_if.sv gt_acct_move_if.sv gt_enq_if.sv gt_cfg_if.sv gt_ram_1r1w_word.sv gt_fifo_one.sv gt_admission.sv gt_admission_accounts_checker.sv gt_admission_formal.sv
frames_reach: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G SCOPE=0 -G REACH=1 --top gt_admission_formal gt_pkg_admission.sv gt_decision_if.sv gt_store_if.sv gt_cell_event_if.sv gt_acct_move_if.sv gt_enq_if.sv gt_cfg_if.sv gt_ram_1r1w_word.sv gt_fifo_one.sv gt_admission.sv gt_admission_accounts_checker.sv gt_admission_formal.sv
moves: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G SCOPE=1 --top gt_admission_formal gt_pkg_admission.sv gt_decision_if.sv gt_store_if.sv gt_cell_event_if.sv gt_acct_move_if.sv gt_enq_if.sv gt_cfg_if.sv gt_ram_1r1w_word.sv gt_fifo_one.sv gt_admission.sv gt_admission_accounts_checker.sv gt_admission_formal.sv
prep -top gt_admission_formal

[files]
../../build/formal/src/gt_pkg_admission.sv
../../rtl/common/gt_decision_if.sv
../../rtl/common/gt_store_if.sv
../../rtl/common/gt_cell_event_if.sv
../../rtl/common/gt_acct_move_if.sv
../../rtl/common/gt_enq_if.sv
../../rtl/common/gt_cfg_if.sv
../../rtl/admission/gt_admission.sv
../../rtl/checkers/gt_admission_accounts_checker.sv
gt_ram_1r1w_word.sv
gt_fifo_one.sv
gt_admission_formal.sv
