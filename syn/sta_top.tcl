# Static timing of krn_tm assembled from the unit timing models

# Read cells, macros, unit models and the glue netlist
foreach lib $::env(KRN_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(KRN_NETLIST)
# A unit without a model links as an empty black box, and paths through it go untimed
link_design krn_tm
read_sdc $::env(KRN_SDC)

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
      if {$value eq "1"} {
        set_logic_one $target
      } else {
        set_logic_zero $target
      }
    }
  }
}

# Leave the synchronized reset out, for the same reason as the reset port
set_false_path -through [get_nets rst_sync_n]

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
