# Sign-off figures of the final layout, one "name value" pair a line

set summary [open [file join $::env(REPORTS_DIR) 6_signoff.rpt] w]

# Timing at each corner
foreach corner $::env(CORNERS) {
  foreach side {max min} check {setup hold} {
    puts $summary [format "%s_%s_worst %.2f" $corner $check [worst_slack -$side -corner $corner]]
    puts $summary [format "%s_%s_total %.2f" $corner $check [total_negative_slack -$side -corner $corner]]
  }
}

# Area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set cell_area 0.0
set cells 0
set macros 0
set physical 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    incr physical
    continue
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}
puts $summary [format "core_area %.1f" $core_area]
puts $summary [format "cell_area %.1f" $cell_area]
puts $summary [format "utilization %.2f" [expr {100.0 * $cell_area / $core_area}]]
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary "physical_cells $physical"

# Routing
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "nets $nets"
puts $summary "unrouted_nets $unrouted"
close $summary
