# Static timing of a synthesized unit and its timing model

# Read cells, macros and the netlist
foreach lib $::env(KRN_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(KRN_NETLIST)
link_design -no_black_boxes $::env(KRN_TOP)
read_sdc $::env(KRN_SDC)

# Separate register paths from port paths
group_path -name reg_to_reg -from [all_registers] -to [all_registers]
group_path -name from_inputs -from [all_inputs]
group_path -name to_outputs -to [all_outputs]

# Write the reports
set report $::env(KRN_REPORT)
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} -digits 1 \
  > $report.rpt
report_wns -digits 1 > $report.wns.rpt
report_tns -digits 1 >> $report.wns.rpt
check_setup -verbose -unconstrained_endpoints > $report.unconstrained.rpt
puts "sta: [exec cat $report.wns.rpt]"

# Write the model that the assembled top is timed with
if {$::env(KRN_MODEL) ne ""} {
  source [file join [file dirname [info script]] model.tcl]
}
