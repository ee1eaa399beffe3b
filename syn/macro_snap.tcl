# Macro pins on the routing tracks

# The RAM macros have small square pins on a horizontal layer along one edge,
# with their supply stripes on that layer starting just inside the pins. A via
# centred on a pin brings its metal too close to the stripes, and one a little
# off the pin leaves a notch, so either way the router left a spacing fault at
# most pins. Move each macro by less than one pitch so that a vertical track
# of the layer above runs along the outer edge of its pins, and each pin centre
# sits on a track of its own layer.
set block [ord::get_db_block]

# Find the distance from a position to the nearest track of a pattern
proc track_offset {position grid_pattern} {
  lassign $grid_pattern origin count step
  set track [expr {$origin + round(double($position - $origin) / $step) * $step}]
  return [expr {$track - $position}]
}

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }

  # Take the first pin shape on a horizontal routing layer
  set shape ""
  foreach mterm [$master getMTerms] {
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer ne "NULL" && [$layer getType] eq "ROUTING" && [$layer getDirection] eq "HORIZONTAL"} {
          set shape $box
          break
        }
      }
      if {$shape ne ""} {
        break
      }
    }
    if {$shape ne ""} {
      break
    }
  }
  if {$shape eq ""} {
    continue
  }

  # Find the track offsets of the via place and of the pin centre
  set transform [$inst getTransform]
  set rect [odb::Rect]
  $rect init [$shape xMin] [$shape yMin] [$shape xMax] [$shape yMax]
  $transform apply $rect
  set upper [[$layer getUpperLayer] getUpperLayer]
  set upper_pattern [[$block findTrackGrid $upper] getGridPatternX 0]
  set box [$inst getBBox]
  if {[$rect xMin] + [$rect xMax] < [$box xMin] + [$box xMax]} {
    set via_x [$rect xMin]
  } else {
    set via_x [$rect xMax]
  }
  set center_y [expr {([$rect yMin] + [$rect yMax]) / 2}]
  set dy [track_offset $center_y [[$block findTrackGrid $layer] getGridPatternY 0]]
  set dx [track_offset $via_x $upper_pattern]
  if {$dx == 0 && $dy == 0} {
    continue
  }
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $dx}] [expr {$y + $dy}]
  $inst setPlacementStatus $status
  puts "macro snap: [$inst getName] moved by [expr {double($dx) / [$block getDbUnitsPerMicron]}],\
    [expr {double($dy) / [$block getDbUnitsPerMicron]}] um"
}
