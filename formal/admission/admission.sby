[tasks]
accounts_lemmas : accounts
accounts_inflight : accounts ledger
accounts_shared : accounts ledger
accounts_reserve : accounts ledger
accounts_class : accounts ledger
accounts_reclaim : accounts ledger
answers
traffic_reach
frames
moves

[options]
accounts: mode prove
accounts: depth 2
answers: mode prove
answers: depth 6
traffic_reach: mode cover
traffic_reach: depth 12
frames: mode prove
frames: depth 6
moves: mode bmc
moves: depth 12

[engines]
accounts: smtbmc bitwuzla
answers: smtbmc bitwuzla
traffic_reach: smtbmc yices
frames: smtbmc yices
moves: smtbmc yices

[script]
accounts: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS --top gt_admission_formal gt_pkg_admission.sv gt_decision_if.sv gt_store_if.sv gt_cell_event_if.sv gt_acct_move_if.sv gt_enq_if.sv gt_cfg_if.sv gt_ram_1r1w_word.sv gt_fifo_one.sv gt_admission_pkg.sv gt_admission_verdict.sv gt_admission_accounts.sv gt_admission_enqueue.sv gt_admission.sv gt_admission_accounts_checker.sv gt_admission_formal.sv
answers: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS --top gt_admission_formal gt_pkg_admission.sv gt_decision_if.sv gt_store_if.sv gt_cell_event_if.sv gt_acct_move_if.sv gt_enq_if.sv gt_cfg_if.sv gt_ram_1r1w_word.sv gt_fifo_one.sv gt_admission_pkg.sv gt_admission_verdict.sv gt_admission_accounts.sv gt_admission_enqueue.sv gt_admission.sv gt_admission_accounts_checker.sv gt_admission_formal.sv
traffic_reach: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G REACH=1 --top gt_admission_formal gt_pkg_admission.sv gt_decision_if.sv gt_store_if.sv gt_cell_event_if.sv gt_acct_move_if.sv gt_enq_if.sv gt_cfg_if.sv gt_ram_1r1w_word.sv gt_fifo_one.sv gt_admission_pkg.sv gt_admission_verdict.sv gt_admission_accounts.sv gt_admission_enqueue.sv gt_admission.sv gt_admission_accounts_checker.sv gt_admission_formal.sv
frames: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G SCOPE=1 --top gt_admission_formal gt_pkg_admission.sv gt_decision_if.sv gt_store_if.sv gt_cell_event_if.sv gt_acct_move_if.sv gt_enq_if.sv gt_cfg_if.sv gt_ram_1r1w_word.sv gt_fifo_one.sv gt_admission_pkg.sv gt_admission_verdict.sv gt_admission_accounts.sv gt_admission_enqueue.sv gt_admission.sv gt_admission_accounts_checker.sv gt_admission_formal.sv
moves: read_slang -D FORMAL -D GT_FORMAL_BUILD -U SYNTHESIS -G SCOPE=2 --top gt_admission_formal gt_pkg_admission.sv gt_decision_if.sv gt_store_if.sv gt_cell_event_if.sv gt_acct_move_if.sv gt_enq_if.sv gt_cfg_if.sv gt_ram_1r1w_word.sv gt_fifo_one.sv gt_admission_pkg.sv gt_admission_verdict.sv gt_admission_accounts.sv gt_admission_enqueue.sv gt_admission.sv gt_admission_accounts_checker.sv gt_admission_formal.sv
prep -top gt_admission_formal
accounts_lemmas: select -assert-min 20 t:$check n:*f_lemma_* %i
accounts_lemmas: chformal -assert -remove t:$check n:*f_lemma_* %d
ledger: chformal -assert2assume t:$check n:*f_lemma_* %i
ledger: chformal -assert2assume t:$check n:*.f_admit_charged n:*.f_charged_answered n:*.f_demotion_answered %u %u %i
traffic_reach: chformal -remove t:$check n:*f_lemma_* %i
frames: chformal -remove t:$check n:*f_lemma_* %i
moves: chformal -remove t:$check n:*f_lemma_* %i
answers: chformal -remove t:$check n:*f_lemma_* %i
accounts_inflight: select -assert-count 1 t:$check n:*.f_inflight_ledger %i
accounts_inflight: chformal -assert -remove t:$check n:*.f_inflight_ledger n:*.f_admit_charged n:*.f_charged_answered n:*.f_demotion_answered %u %u %u %d
accounts_shared: select -assert-count 1 t:$check n:*.f_shared_ledger %i
accounts_shared: chformal -assert -remove t:$check n:*.f_shared_ledger n:*.f_admit_charged n:*.f_charged_answered n:*.f_demotion_answered %u %u %u %d
accounts_reserve: select -assert-count 2 t:$check n:*.f_reserve_ledger %i
accounts_reserve: chformal -assert -remove t:$check n:*.f_reserve_ledger n:*.f_admit_charged n:*.f_charged_answered n:*.f_demotion_answered %u %u %u %d
accounts_class: select -assert-count 4 t:$check n:*.f_class_ledger %i
accounts_class: chformal -assert -remove t:$check n:*.f_class_ledger n:*.f_admit_charged n:*.f_charged_answered n:*.f_demotion_answered %u %u %u %d
accounts_reclaim: select -assert-count 2 t:$check n:*.f_reclaim_ledger %i
accounts_reclaim: chformal -assert -remove t:$check n:*.f_reclaim_ledger n:*.f_admit_charged n:*.f_charged_answered n:*.f_demotion_answered %u %u %u %d
answers: select -assert-count 9 t:$check n:*.f_admit_charged n:*.f_charged_answered n:*.f_demotion_answered %u %u %i
answers: chformal -assert -remove t:$check n:*.f_admit_charged n:*.f_charged_answered n:*.f_demotion_answered %u %u %d

[files]
../../build/formal/src/gt_pkg_admission.sv
../../rtl/common/gt_decision_if.sv
../../rtl/common/gt_store_if.sv
../../rtl/common/gt_cell_event_if.sv
../../rtl/common/gt_acct_move_if.sv
../../rtl/common/gt_enq_if.sv
../../rtl/common/gt_cfg_if.sv
../../rtl/admission/gt_admission_pkg.sv
../../rtl/admission/gt_admission_verdict.sv
../../rtl/admission/gt_admission_accounts.sv
../../rtl/admission/gt_admission_enqueue.sv
../../rtl/admission/gt_admission.sv
../../rtl/checkers/gt_admission_accounts_checker.sv
gt_ram_1r1w_word.sv
gt_fifo_one.sv
gt_admission_formal.sv
