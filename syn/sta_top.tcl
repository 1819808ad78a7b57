# Static timing of krn_tm assembled from the unit models, or of a unit from its part models

# Read cells, macros, models and the glue netlist
foreach lib $::env(KRN_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(KRN_NETLIST)
# A unit or part without a model links as an empty black box, and paths through it go untimed
link_design $::env(KRN_TOP)
read_sdc $::env(KRN_SDC)

# Name the masters that stand for a unit or part
set masters {}
foreach file [glob -nocomplain [file join $::env(KRN_MODEL_DIR) *.lib]] {
  lappend masters [file rootname [file tail $file]]
}

# Check that a constant only reaches unit pins, ports and single-input cells. The value is
# that of the first instance, and another instance may hold the other value, so a constant
# must not reach a gate where it could block another path.
proc krn_constant_loads {pin} {
  foreach net [get_nets -quiet -of_objects $pin] {
    foreach load [get_pins -quiet -of_objects $net -filter "direction==input"] {
      set cell [get_cells -of_objects $load]
      if {[get_property $cell ref_name] in $::masters} {
        continue
      }
      set inputs [get_pins -of_objects $cell -filter "direction==input"]
      if {[llength $inputs] != 1} {
        error "constant [get_full_name $pin] reaches [get_full_name $load], which has other inputs"
      }
      foreach output [get_pins -of_objects $cell -filter "direction==output"] {
        krn_constant_loads $output
      }
    }
  }
}

# Set the outputs that the unit or part netlists tie to a constant
foreach file [glob -nocomplain [file join $::env(KRN_MODEL_DIR) *.const]] {
  set master [file rootname [file tail $file]]
  set lines [split [string trim [read [set channel [open $file]]]] "\n"]
  close $channel
  foreach cell [get_cells -quiet -filter "ref_name==$master" *] {
    foreach line $lines {
      lassign $line pin value
      if {$pin eq ""} {
        continue
      }
      set target [get_pins [get_full_name $cell]/$pin]
      krn_constant_loads $target
      if {$value eq "1"} {
        set_logic_one $target
      } else {
        set_logic_zero $target
      }
    }
  }
}

# Separate register paths from port paths
group_path -name reg_to_reg -from [all_registers] -to [all_registers]
group_path -name from_inputs -from [all_inputs]
group_path -name to_outputs -to [all_outputs]

# Write the reports
set report $::env(KRN_REPORT)
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} \
  -digits 1 > $report.rpt
report_wns -digits 1 > $report.wns.rpt
report_tns -digits 1 >> $report.wns.rpt
check_setup -verbose -unconstrained_endpoints > $report.unconstrained.rpt

# Worst path through each unit or part instance, one line per instance
set rows [open $report.units.tsv w]
foreach cell [get_cells *] {
  set master [get_property $cell ref_name]
  if {$master ni $masters} {
    continue
  }

  # Find the pin of least slack first. One search through every pin of a large model at once
  # took over an hour.
  set worst ""
  foreach pin [get_pins -of_objects $cell] {
    set slack [get_property $pin slack_max]
    if {$slack ne "INF" && ($worst eq "" || $slack < $worst_slack)} {
      set worst $pin
      set worst_slack $slack
    }
  }
  if {$worst eq ""} {
    puts $rows "[get_full_name $cell]\t$master\tnone"
    continue
  }
  set path [lindex [find_timing_paths -path_delay max -through $worst -group_path_count 1 \
    -sort_by_slack] 0]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $rows "[get_full_name $cell]\t$master\t[format %.1f [get_property $path slack]]\t$start\t$end"
}
close $rows
puts "sta: [exec cat $report.wns.rpt]"

# Write the model of a unit assembled from its parts
if {[info exists ::env(KRN_MODEL)] && $::env(KRN_MODEL) ne ""} {
  source [file join [file dirname [info script]] model.tcl]
}
