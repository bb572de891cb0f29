# Layout figures for syn/layout_report.py, run after the final report

set block [ord::get_db_block]
set summary [open $::env(REPORTS_DIR)/layout_summary.txt w]

# Timing per corner
foreach corner $::env(CORNERS) {
  puts $summary [format "setup_slack %s %.2f" $corner [sta::worst_slack -max -corner $corner]]
  puts $summary [format "hold_slack %s %.2f" $corner [sta::worst_slack -min -corner $corner]]
}

# Cells and area, without fill and tap cells
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_ANTENNACELL CORE_SPACER ENDCAP}} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "area_um2 %.1f" $area]
set die [$block getDieArea]
puts $summary [format "die_um %.2f %.2f" \
  [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]

# Signal nets with two or more pins and no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "signal_nets $nets"
puts $summary "unrouted_nets $unrouted"

close $summary
