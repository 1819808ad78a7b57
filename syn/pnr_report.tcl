# Layout figures for scripts/pnr_check.py

set report [open $::env(REPORTS_DIR)/krn_layout.rpt w]
set block [ord::get_db_block]

# count cells and area
set cells 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $report "cells $cells"
puts $report [format "area_um2 %.1f" $area]

# count signal nets with and without routing
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "routed_nets $routed"
puts $report "unrouted_nets $unrouted"

# worst slack of each corner
foreach corner $::env(CORNERS) {
  puts $report [format "setup_ps %s %.1f" $corner [sta::worst_slack -max -corner $corner]]
  puts $report [format "hold_ps %s %.1f" $corner [sta::worst_slack -min -corner $corner]]
}
close $report
puts "krn layout figures written to $::env(REPORTS_DIR)/krn_layout.rpt"
