# Routed design wiring check
read_db $::env(ROUTED_DB)
set faults [check_wiring]
puts "wiring faults $faults"
exit [expr {$faults > 0}]
