# Sign-off figures of the routed design
# Runs as the flow's POST_FINAL_REPORT_TCL hook, after extraction, and writes
# one line per figure for syn/layout_report.py.
set signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Report setup and hold at every corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    puts $signoff_file [format "slack %s %s worst %.3f total %.3f" $corner $check \
      [worst_slack $side -corner $corner] [total_negative_slack $side -corner $corner]]
  }
}

# Report the clock tree insertion delay at every corner, earliest and latest register
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -clock [get_clocks clk] -corner $corner
  set latency_report [sta::redirect_string_end]
  if {![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency$} $latency_report -> earliest latest]} {
    error "no clock latency for corner $corner"
  }
  puts $signoff_file [format "clock latency %s earliest %.3f latest %.3f" $corner $earliest $latest]
}

# Count open wiring
puts $signoff_file "wiring faults [check_wiring]"
close $signoff_file
