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

# Count signal and clock nets with and without routing. Only the supply nets are left out,
# because the clock nets are routed by the same router and must be complete too.
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts "krn layout: no routing on net [$net getName]"
    }
  } else {
    incr routed
  }
}
puts $report "routed_nets $routed"
puts $report "unrouted_nets $unrouted"

# A group_path would put register and reset checks into one group, where the worst path of
# the group hides the others, so every named group is counted and must be absent.
puts $report "named_path_groups [llength [sta::group_path_names]]"

# Worst slack of one corner, either of the register, port, macro and clock gating checks or
# of the recovery and removal checks of the asynchronous resets. OpenSTA keeps the reset
# checks in their own group (asynchronous), so the worst path of each group is enough.
# Nothing is returned when no path has such a check.
proc krn_worst_slack {corner delay reset_checks} {
  set worst ""
  foreach path [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
                  -endpoint_path_count 1] {
    set is_reset [expr {[$path check_role] in {recovery removal}}]
    if {$is_reset != $reset_checks} {
      continue
    }
    set slack [expr {[$path slack] * 1e12}]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

# Write slacks in ps with every digit, so that a slack just below zero cannot print as -0.0
foreach corner $::env(CORNERS) {
  foreach {name delay reset_checks} {setup_ps max 0 hold_ps min 0 recovery_ps max 1 removal_ps min 1} {
    set slack [krn_worst_slack $corner $delay $reset_checks]
    if {$slack ne ""} {
      puts $report [format "%s %s %.17g" $name $corner $slack]
    }
  }

  # Take the worst slack over every endpoint as well. The checker compares it with the
  # figures above, so a path that the groups miss shows as a mismatch.
  set scene [sta::find_scene $corner]
  foreach limit {max min} {
    set slack [expr {[sta::worst_slack_scene $scene $limit] * 1e12}]
    puts $report [format "worst_%s_ps %s %.17g" $limit $corner $slack]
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

# Tell a cell output that drives nothing, such as the dummy loads of the clock tree
proc krn_dangling {pin} {
  if {![sta::Pin_is_driver $pin] || [sta::Pin_is_top_level_port $pin]} {
    return 0
  }
  set net [sta::Pin_net $pin]
  if {$net eq "NULL"} {
    return 1
  }
  foreach other [get_pins -quiet -of_objects $net] {
    if {[sta::Pin_is_load $other]} {
      return 0
    }
  }
  return [expr {[llength [get_ports -quiet -of_objects $net]] == 0}]
}

# Tell a macro input that its Liberty model marks as a clock, such as the write clock of a
# register file, which ends no timing path and has no check of its own
proc krn_macro_clock_pin {pin} {
  if {[sta::Pin_is_top_level_port $pin] || ![sta::Pin_is_load $pin]} {
    return 0
  }
  set master [[ord::get_db] findMaster [get_property [sta::Pin_instance $pin] ref_name]]
  if {$master eq "NULL" || ![$master isBlock]} {
    return 0
  }
  return [get_property $pin is_clock]
}

# List the slacks that an endpoint must have, max, min or both. An output port needs both. A
# cell pin needs those of its timing checks, and a macro input without any check needs both
# as well, so that a gap in its Liberty model counts as unconstrained. A macro clock input
# needs none, as the clock check below counts it when no clock reaches it. Other pins without
# a check, such as the input of an antenna diode, need none.
proc krn_needed_slacks {pin} {
  if {[sta::Pin_is_top_level_port $pin]} {
    return {max min}
  }
  set needed {}
  foreach edge [get_timing_edges -to $pin] {
    switch -- [$edge role] {
      setup - recovery - "non-sequential setup" {
        lappend needed max
      }
      hold - removal - "non-sequential hold" {
        lappend needed min
      }
    }
  }
  if {$needed eq "" && [sta::Pin_is_load $pin] && ![krn_macro_clock_pin $pin]} {
    set master [[ord::get_db] findMaster [get_property [sta::Pin_instance $pin] ref_name]]
    if {$master ne "NULL" && [$master isBlock]} {
      return {max min}
    }
  }
  return [lsort -unique $needed]
}

# count endpoints without a setup or hold check, leaving out pins tied to a constant
set unconstrained 0
foreach pin [sta::endpoints] {
  set value [sta::pin_sim_logic_value $pin]
  if {$value eq "0" || $value eq "1" || [krn_dangling $pin]} {
    continue
  }
  set missing {}
  foreach limit [krn_needed_slacks $pin] {
    if {[get_property $pin slack_$limit] eq "INF"} {
      lappend missing $limit
    }
  }
  if {$missing ne ""} {
    incr unconstrained
    if {$unconstrained <= 10} {
      puts "krn layout: no $missing slack at endpoint [get_full_name $pin]"
    }
  }
}
puts $report "unconstrained_endpoints $unconstrained"

# count register and macro clock pins that no clock reaches
set clock_pins [get_pins -quiet [all_registers -clock_pins]]
foreach pin [sta::endpoints] {
  if {[krn_macro_clock_pin $pin]} {
    lappend clock_pins $pin
  }
}
set unclocked 0
foreach pin [lsort -unique $clock_pins] {
  if {[llength [get_property $pin clocks]] == 0} {
    incr unclocked
    if {$unclocked <= 10} {
      puts "krn layout: no clock at [get_full_name $pin]"
    }
  }
}
puts $report "unclocked_register_pins $unclocked"

# check the clocks
set clocks [all_clocks]
set clock_sources {}
set ideal 0
set period 0.0
foreach clock $clocks {
  set period [expr {max($period, [get_property $clock period])}]
  if {![get_property $clock is_propagated]} {
    incr ideal
  }
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }
}
puts $report "clocks [llength $clocks]"
puts $report "ideal_clocks $ideal"
puts $report [format "clock_period_ps %.6f" $period]

# Read the constraints back as the timer holds them. The file that write_sdc gives is run in
# a safe interpreter, which records every port delay and the name of every other command.
set sdc_copy $::env(REPORTS_DIR)/krn_layout.sdc
write_sdc -no_timestamp $sdc_copy
set sdc_channel [open $sdc_copy]
set sdc_text [read $sdc_channel]
close $sdc_channel
set reader [interp create -safe]
$reader eval {
  array set delays {}
  array set commands {}

  foreach query {get_ports get_clocks get_pins get_cells get_nets get_lib_cells get_lib_pins} {
    proc $query {args} {
      return [lindex $args end]
    }
  }

  proc record {kind words} {
    global delays
    set edges {}
    set limits {}
    set clock ""
    set values {}
    for {set i 0} {$i < [llength $words]} {incr i} {
      set word [lindex $words $i]
      switch -- $word {
        -rise - -fall {
          lappend edges [string range $word 1 end]
        }
        -min - -max {
          lappend limits [string range $word 1 end]
        }
        -clock {
          incr i
          set clock [lindex $words $i]
        }
        -add_delay {}
        default {
          lappend values $word
        }
      }
    }
    if {[llength $values] != 2 || ![string is double -strict [lindex $values 0]]} {
      error "cannot read set_${kind}_delay $words"
    }
    if {$edges eq ""} {
      set edges {rise fall}
    }
    if {$limits eq ""} {
      set limits {min max}
    }
    foreach port [lindex $values 1] {
      foreach edge $edges {
        foreach limit $limits {
          lappend delays($kind,[string map {\\ {}} $port],$edge,$limit) [list $clock [lindex $values 0]]
        }
      }
    }
  }

  proc set_input_delay {args} {
    record input $args
  }
  proc set_output_delay {args} {
    record output $args
  }
  proc unknown {args} {
    global commands
    incr commands([lindex $args 0])
    return ""
  }
}
$reader eval $sdc_text
array set port_delays [$reader eval {array get delays}]
array set sdc_commands [$reader eval {array get commands}]
interp delete $reader

# Every data port needs a minimum and a maximum delay for both edges, taken from a clock of
# the design. The loosest value of each kind goes to the report.
set clock_names {}
foreach clock $clocks {
  lappend clock_names [get_name $clock]
}
set missing 0
array set loosest {}
foreach {kind ports} [list input [all_inputs] output [all_outputs]] {
  foreach port $ports {
    set name [string map {\\ {}} [get_full_name $port]]
    if {$kind eq "input" && $name in $clock_sources} {
      continue
    }
    foreach edge {rise fall} {
      foreach limit {min max} {
        set key $kind,$name,$edge,$limit
        if {![info exists port_delays($key)] || [llength $port_delays($key)] != 1
            || [lindex $port_delays($key) 0 0] ni $clock_names} {
          incr missing
          if {$missing <= 10} {
            puts "krn layout: no single $limit $kind delay for the $edge edge at port $name"
          }
          continue
        }
        set value [lindex $port_delays($key) 0 1]
        set slot $kind,$limit
        if {![info exists loosest($slot)]
            || ($limit eq "max" && $value < $loosest($slot))
            || ($limit eq "min" && $value > $loosest($slot))} {
          set loosest($slot) $value
        }
      }
    }
  }
}
puts $report "ports_without_delays $missing"
foreach kind {input output} {
  foreach limit {max min} {
    if {[info exists loosest($kind,$limit)]} {
      puts $report [format "%s_delay_%s_ps %.6f" $kind $limit $loosest($kind,$limit)]
    }
  }
}

# Count every other constraint. The layout takes a clock, port delays and the propagated
# clock of the flow, so an exception, a case value, a derate or a latency counts here.
set expected {current_design create_clock set_propagated_clock}
set others 0
foreach command [lsort [array names sdc_commands]] {
  if {$command ni $expected} {
    incr others $sdc_commands($command)
    puts "krn layout: constraint $command appears $sdc_commands($command) times"
  }
}
puts $report "other_constraints $others"

# count driven nets without extracted parasitics
sta::redirect_string_begin
set failed [catch {report_parasitic_annotation -report_unannotated} message]
set annotation [sta::redirect_string_end]
if {$failed} {
  error "report_parasitic_annotation failed: $message"
}
set unannotated 0
set sections 0
foreach line [split $annotation "\n"] {
  if {[regexp {^Found \d+ (partially )?unannotated drivers\.$} $line]} {
    incr sections
  } elseif {[string trim $line] ne ""} {
    set pin [sta::find_pin [string trim $line]]
    if {$pin eq "NULL"} {
      error "cannot read the parasitic annotation: $line"
    }
    if {![krn_dangling $pin]} {
      incr unannotated
      if {$unannotated <= 10} {
        puts "krn layout: no parasitics at [string trim $line]"
      }
    }
  }
}
if {$sections != 2} {
  error "cannot read the parasitic annotation: $annotation"
}
puts $report "unannotated_drivers $unannotated"
close $report
puts "krn layout figures written to $::env(REPORTS_DIR)/krn_layout.rpt"
