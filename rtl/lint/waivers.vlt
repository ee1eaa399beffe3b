// Lint waivers
`verilator_config

// Package constants serve some units and builds only
lint_off -rule UNUSEDPARAM -file "*rtl/common/gt_pkg.sv"

// Interface clock and reset ports exist for the bound checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gt_*_if.sv" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gt_*_if.sv" -match "*'rst_n'*"

// Account, occupancy and health outputs of the units are observed by testbenches only
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/gt_tcqf_top.sv"

// The interface table uses the low bits of a table access and never reads back;
// the flow tables of the PE regulator use the rest
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gt_table_if.sv" -match "*'rdata'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gt_table_if.sv" -match "*'wdata'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gt_table_if.sv" -match "*'addr'*"

// The timer publishes its resync flag, step size, next boundary time and the time left in its
// own schedule and in the present node time for status and its unit testbench; the scheduler
// acts on flush_mask, the sign of the step and remain_commit_ns instead
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gt_timer_if.sv" -match "*'remain_ns'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gt_timer_if.sv" -match "*'remain_now_ns'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gt_timer_if.sv" -match "*'resync'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gt_timer_if.sv" -match "*'step_delta_ns'*"

// Units sample the broadcast every clock and need no strobe; the checkers watch it
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gt_cycle_if.sv" -match "*'boundary'*"

// The rewriter pops one log entry per first beat, which always finds its entry because a
// commit enters the log before its read lane can send; the checker asserts log_valid there
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gt_depart_if.sv" -match "*'log_valid'*"

// Names the reclaim source index for the units that decode free sources
lint_off -rule UNUSEDPARAM -file "*rtl/common/gt_cell_event_if.sv" -match "*'FREE_SRC_RECLAIM'*"
