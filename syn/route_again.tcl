# Further detailed routing

# Around the RAM macro pins the router can stop with a few faults left. A
# further call starts from the wires it left and can clear them, so call it up
# to five more times while the report lists faults.
proc route_faults {report} {
  if {![file exists $report]} {
    return 0
  }
  set faults 0
  set file [open $report]
  while {[gets $file line] >= 0} {
    if {[string match "violation type:*" $line]} {
      incr faults
    }
  }
  close $file
  return $faults
}

set report $::env(REPORTS_DIR)/5_route_drc.rpt
for {set pass 1} {$pass <= 5} {incr pass} {
  set faults [route_faults $report]
  if {$faults == 0} {
    break
  }
  puts "route again: pass $pass on $faults faults"
  detailed_route -output_drc $report -verbose 1
}
