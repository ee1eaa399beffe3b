# Sign-off figures of the routed design
# Runs as the flow's POST_FINAL_REPORT_TCL hook, after extraction, and writes
# one line per figure for syn/layout_report.py.
set signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Report setup and hold at every corner
# The slacks are written unrounded, so that one just below zero stays negative.
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    puts $signoff_file "slack $corner $check worst [worst_slack $side -corner $corner]\
      total [total_negative_slack $side -corner $corner]"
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

# Report the period of the core clock
puts $signoff_file [format "clock period clk %.3f" [get_property [get_clocks clk] period]]

# Count unclocked register pins and untimed endpoints
foreach {option label warning} {
  -no_clock {unclocked register pins} {unclocked register/latch pin}
  -unconstrained_endpoints {unconstrained endpoints} {unconstrained endpoint}
} {
  sta::redirect_string_begin
  check_setup $option
  set count 0
  foreach line [split [sta::redirect_string_end] \n] {
    if {[string trim $line] eq ""} {
      continue
    } elseif {[regexp {^\[(WARNING|INFO) } $line]} {
      puts $line
    } elseif {![regexp "^Warning: There (?:are|is) (\\d+) ${warning}s?\\.$" $line -> count]} {
      error "unparsed line of check_setup $option: $line"
    }
  }
  puts $signoff_file "$label $count"
}

# Count open wiring
puts $signoff_file "wiring faults [check_wiring]"
close $signoff_file
