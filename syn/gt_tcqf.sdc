# Goji-TCQF timing constraints

# Core clock, 400 MHz (ASAP7 time unit is ps)
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Registers of the neighbouring units
# In the chip, the registers that drive and capture a unit's ports sit on the
# same clock tree as the unit's own, so the ports are timed against a virtual
# clock that reaches them at the tree's insertion delay. Against the ideal
# clock a unit laid out alone missed hold on its inputs by about its own
# insertion delay. The latency is given as source latency, because the
# layout drops a virtual clock's network latency once clocks are propagated.
# One figure serves every unit and both corners. Insertion delay measured in
# the unit layouts, earliest to latest register, in ps:
#   unit                 slow corner   fast corner
#   gt_cycle_timer       91 to 114     56 to 75
#   gt_parser            195 to 221    123 to 141
#   gt_register_block    191 to 433    120 to 263
# The figure lies between the fast and slow corners of the larger units, which
# keeps port hold at both corners within reach of hold repair.
set insertion_delay 200
create_clock -name clk_ports -period $clock_period
set_clock_latency -source $insertion_delay [get_clocks clk_ports]
set_clock_uncertainty 50 [get_clocks clk_ports]

# Give the core clock the same latency until its tree is built, so that
# synthesis and placement see the port paths as the layout will
set_clock_latency $insertion_delay [get_clocks clk]

# Inputs and outputs other than the clock
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set outputs [all_outputs]

# Neighbouring logic takes up to 40% of the period and holds for 5%, after
# the latency of its clock
set_input_delay -clock clk_ports -max [expr {0.4 * $clock_period}] $inputs
set_input_delay -clock clk_ports -min [expr {0.05 * $clock_period}] $inputs
set_output_delay -clock clk_ports -max [expr {0.4 * $clock_period}] $outputs
set_output_delay -clock clk_ports -min [expr {0.05 * $clock_period}] $outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 $outputs

# Leave the reset untimed before placement, because synthesis sees its net
# unbuffered across every register. The layout flow times it once buffered.
if {[info exists ::env(GT_BEFORE_PLACEMENT)]} {
  set_false_path -from [get_ports rst_n]
}
