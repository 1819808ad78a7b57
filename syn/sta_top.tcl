# Static timing of krn_tm assembled from the unit timing models

# Read cells, macros, unit models and the glue netlist
foreach lib $::env(KRN_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(KRN_NETLIST)
# A unit without a model links as an empty black box, and paths through it go untimed
link_design krn_tm
read_sdc $::env(KRN_SDC)

# Check that a constant only reaches unit pins, ports and single-input cells. The value is
# that of the first instance, and another instance may hold the other value, so a constant
# must not reach a gate where it could block another path.
proc krn_constant_loads {pin} {
  foreach net [get_nets -quiet -of_objects $pin] {
    foreach load [get_pins -quiet -of_objects $net -filter "direction==input"] {
      set cell [get_cells -of_objects $load]
      if {[string match "krn_*" [get_property $cell ref_name]]} {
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

# Set the unit outputs that their netlists tie to a constant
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

# Write the reports
set report $::env(KRN_REPORT)
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} \
  -digits 1 > $report.rpt
report_wns -digits 1 > $report.wns.rpt
report_tns -digits 1 >> $report.wns.rpt
check_setup -verbose -unconstrained_endpoints > $report.unconstrained.rpt

# Worst path through each unit instance, one line per instance
set rows [open $report.units.tsv w]
foreach cell [get_cells *] {
  set master [get_property $cell ref_name]
  if {![string match "krn_*" $master]} {
    continue
  }
  set paths [find_timing_paths -path_delay max -through [get_pins -of_objects $cell] \
    -group_path_count 1]
  if {[llength $paths] == 0} {
    puts $rows "[get_full_name $cell]\t$master\tnone"
    continue
  }
  set path [lindex $paths 0]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $rows "[get_full_name $cell]\t$master\t[format %.1f [get_property $path slack]]\t$start\t$end"
}
close $rows
puts "sta: [exec cat $report.wns.rpt]"
