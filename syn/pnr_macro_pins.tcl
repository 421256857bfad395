# Macro pins between M5 tracks
# The register files bring their pins out in M4 as 0.024 um squares at the macro edge, with
# the macro's own supply stripes starting 0.024 um behind them. Where an M5 track crosses
# such a pin, the router drops its via onto the pin, and the M4 around that via comes too
# close to the stripes, some 350 violations on each such macro. We therefore move each
# macro by at most half an M5 pitch, so that its column of pins sits midway between two
# tracks. The M5 tracks just inside the edge pass over gaps between the stripes, where the
# router still dropped vias and shorted a pin wire to a stripe. V4 is therefore closed over
# the strip from the stripes' start at twice the pin width to the macro's M4 obstruction.

set block [ord::get_db_block]
set via_layer [[ord::get_db_tech] findLayer V4]
set tracks [[$block findTrackGrid [[ord::get_db_tech] findLayer M5]] getGridX]
set origin [lindex $tracks 0]
set pitch [expr {[lindex $tracks 1] - $origin}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Column that holds most signal pins
  set columns {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    set center [expr {([$box xMin] + [$box xMax]) / 2}]
    dict incr columns $center
    set pin_width [expr {[$box xMax] - [$box xMin]}]
  }
  if {[dict size $columns] == 0} {
    continue
  }
  set column [lindex [lsort -integer -stride 2 -index 1 -decreasing $columns] 0]

  # Move
  set shift [expr {$pitch / 2 - ($column - $origin) % $pitch}]
  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "Macro [$inst getName] moved by $shift database units"

  # No vias behind the pins
  set box [$inst getBBox]
  if {$column < ([$box xMin] + [$box xMax]) / 2} {
    set strip_left [expr {[$box xMin] + 2 * $pin_width}]
    set strip_right [expr {$strip_left + 2 * $pitch}]
  } else {
    set strip_right [expr {[$box xMax] - 2 * $pin_width}]
    set strip_left [expr {$strip_right - 2 * $pitch}]
  }
  odb::dbObstruction_create $block $via_layer $strip_left [$box yMin] $strip_right [$box yMax]
}
