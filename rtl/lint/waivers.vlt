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
