# Die size for cells, macros and pins

# A unit laid out alone can have more pins than cells, and a die sized by the
# utilization alone then has too few pin places on its edges. Lower the
# utilization until the edges are at most three quarters full at the pin
# spacing of two tracks. Macro halos count as used area, so that macros and
# their pin channels fit at the configured utilization.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Add up the pins, the cell area and the halo area
set pins [llength [$block getBTerms]]
set area 0.0
set halo_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set area [expr {$area + $width * $height}]
  if {[$master isBlock]} {
    set halo_area [expr {$halo_area + ($width + 2 * $halo_x) * ($height + 2 * $halo_y) - $width * $height}]
  }
}
set utilization [expr {$::env(CORE_UTILIZATION) * $area / ($area + $halo_area)}]

# Take the coarser pitch of the two pin layers
set pitch 0.0
foreach name $::env(PIN_LAYERS) {
  set pitch [expr {max($pitch, double([[$tech findLayer $name] getPitch]) / $dbu)}]
}

# Size the die so that a quarter of the pins fills three quarters of one edge
set pin_side [expr {$pins / 4.0 * 2 * $pitch / 0.75}]
set core_side [expr {$pin_side - 2.0 * $::env(CORE_MARGIN)}]
if {$core_side > 0 && $area > 0} {
  set pin_utilization [expr {100.0 * $area / ($core_side * $core_side * $::env(CORE_ASPECT_RATIO))}]
  set utilization [expr {min($utilization, $pin_utilization)}]
}
set utilization [format %.2f $utilization]
puts [format "floorplan: %d pins, %.0f um2 of cells and macros, %.0f um2 of macro halos, utilization %s%% (configured %s%%)" \
  $pins $area $halo_area $utilization $::env(CORE_UTILIZATION)]
set ::env(CORE_UTILIZATION) $utilization
