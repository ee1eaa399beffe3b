// Lint waivers while no top level is listed
`verilator_config

// A unit linted alone leaves the far side of its interfaces open
lint_off -rule UNDRIVEN -file "*rtl/common/gt_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gt_*_if.sv"

// Every unit is a top level until the top module is listed
lint_off -rule MULTITOP
