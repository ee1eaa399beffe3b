# Repair after global routing

# Repair slew and capacitance once more after the hold buffers that global
# routing adds, because the flow repairs them before its hold repair and a
# hold buffer can then drive a net past the slew limit. Repair hold again on
# what that moved, and close with one more design repair.
global_route -start_incremental
repair_design_helper
repair_timing_helper -hold
repair_design_helper
global_route -end_incremental
estimate_parasitics -global_routing
report_check_types -max_slew -max_capacitance -violators
