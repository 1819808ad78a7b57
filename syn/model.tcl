# Timing model of the design just timed, and the outputs it ties to a constant

write_timing_model -library_name $::env(KRN_TOP)_model -cell_name $::env(KRN_TOP) $::env(KRN_MODEL)
puts "sta: model written to $::env(KRN_MODEL)"

# List the outputs that the netlist ties to a constant. The model has no arc for them, so the
# design that instantiates it sets their value again instead of leaving them unconstrained.
set constants [open [file rootname $::env(KRN_MODEL)].const w]
foreach port [all_outputs] {
  set name [get_full_name $port]
  foreach driver [get_pins -quiet -of_objects [get_nets -quiet $name] -filter "direction==output"] {
    set value [sta::pin_sim_logic_value $driver]
    if {$value eq "0" || $value eq "1"} {
      puts $constants "$name $value"
    }
  }
}
close $constants
