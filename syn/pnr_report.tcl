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

# Worst slack of one corner, either of the register and port checks or of the recovery and
# removal checks of the asynchronous resets. Nothing is returned when no path has such a check.
proc krn_worst_slack {corner delay reset_checks} {
  set worst ""
  foreach path [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
                  -endpoint_path_count 1] {
    set is_reset [expr {[$path check_role] in {recovery removal}}]
    if {$is_reset != $reset_checks} {
      continue
    }
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

# worst slack of each corner
foreach corner $::env(CORNERS) {
  foreach {name delay reset_checks} {setup_ps max 0 hold_ps min 0 recovery_ps max 1 removal_ps min 1} {
    set slack [krn_worst_slack $corner $delay $reset_checks]
    if {$slack ne ""} {
      puts $report [format "%s %s %.1f" $name $corner $slack]
    }
  }
}

# count the asynchronous set and reset pins, timed or tied off
set timed 0
set untimed 0
foreach pin [get_pins -quiet [all_registers -async_pins]] {
  set value [sta::pin_sim_logic_value $pin]
  if {$value eq "0" || $value eq "1"} {
    continue
  }
  if {[get_property $pin slack_max] eq "INF" || [get_property $pin slack_min] eq "INF"} {
    incr untimed
    if {$untimed <= 10} {
      puts "krn layout: no recovery or removal check at [get_full_name $pin]"
    }
  } else {
    incr timed
  }
}
puts $report "reset_pins_timed $timed"
puts $report "reset_pins_untimed $untimed"
close $report
puts "krn layout figures written to $::env(REPORTS_DIR)/krn_layout.rpt"
