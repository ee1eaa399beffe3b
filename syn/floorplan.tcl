# Die size for cells and pins

# A unit laid out alone can have more pins than cells, and a die sized by the
# utilization alone then has too few pin places on its edges. Lower the
# utilization until the edges are at most three quarters full at the pin
# spacing of two tracks.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]

# Add up the pins and the cell area
set pins [llength [$block getBTerms]]
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

# Take the coarser pitch of the two pin layers
set pitch 0.0
foreach name $::env(PIN_LAYERS) {
  set pitch [expr {max($pitch, double([[$tech findLayer $name] getPitch]) / $dbu)}]
}

# Size the die so that a quarter of the pins fills three quarters of one edge
set pin_side [expr {$pins / 4.0 * 2 * $pitch / 0.75}]
set core_side [expr {$pin_side - 2.0 * $::env(CORE_MARGIN)}]
set utilization $::env(CORE_UTILIZATION)
if {$core_side > 0 && $area > 0} {
  set pin_utilization [expr {100.0 * $area / ($core_side * $core_side * $::env(CORE_ASPECT_RATIO))}]
  if {$pin_utilization < $utilization} {
    set utilization [format %.2f $pin_utilization]
  }
}
puts [format "floorplan: %d pins, %.0f um2 of cells, utilization %s%% (configured %s%%)" \
  $pins $area $utilization $::env(CORE_UTILIZATION)]
set ::env(CORE_UTILIZATION) $utilization
