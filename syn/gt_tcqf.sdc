# Goji-TCQF timing constraints

# Core clock, 400 MHz (ASAP7 time unit is ps)
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Inputs and outputs other than the clock
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set outputs [all_outputs]

# Neighbouring logic takes up to 40% of the period and holds for 5%
set_input_delay -clock clk -max [expr {0.4 * $clock_period}] $inputs
set_input_delay -clock clk -min [expr {0.05 * $clock_period}] $inputs
set_output_delay -clock clk -max [expr {0.4 * $clock_period}] $outputs
set_output_delay -clock clk -min [expr {0.05 * $clock_period}] $outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 $outputs

# Leave the reset untimed before placement, because synthesis sees its net
# unbuffered across every register. The layout flow times it once buffered.
if {[info exists ::env(GT_BEFORE_PLACEMENT)]} {
  set_false_path -from [get_ports rst_n]
}
