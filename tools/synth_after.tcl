# Extra timing reports after synthesis, run by the flow's SYNTH_GATESYN_TCL
proc after_synthesis {} {
  # List the latest paths of each kind by the layout estimate
  report_estimate -path_count 4 > $::env(REPORTS_DIR)/synth_paths.txt

  # List the late endpoints by ideal clocks, one line each
  report_checks -group_count 400 -slack_max 0 -format end \
    > $::env(REPORTS_DIR)/synth_late_ends.txt
}
