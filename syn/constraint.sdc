# Core clock at 320 MHz, in picoseconds
set clock_period 3125

create_clock -name clk -period $clock_period [get_ports clk]

# Budget the data ports. A unit timed by make synth has no port budget, because the assembled
# top times every path between units against the real neighbour. The ports of krn_tm face the
# MACs and the CSR host and take 30% of the period on each side. A unit laid out alone by
# make pnr takes the budget that the Makefile passes.
if {[info exists ::env(KRN_PORT_BUDGET)]} {
  set port_budget $::env(KRN_PORT_BUDGET)
} else {
  set port_budget 0.0
}

# Hold margins at the ports. The earliest input comes from a neighbour flop (about 20 ps
# clock to output at the fast corner), and an output must stay 10 ps past the edge for the
# hold time of the receiving flop.
set input_min_ps 20
set output_min_ps -10

set data_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ne "clk"} {
    lappend data_inputs $port
  }
}
set port_max_ps [expr {$clock_period * $port_budget}]
set_input_delay -max $port_max_ps -clock clk $data_inputs
set_input_delay -min $input_min_ps -clock clk $data_inputs
set_output_delay -max $port_max_ps -clock clk [all_outputs]
set_output_delay -min $output_min_ps -clock clk [all_outputs]

# Leave the reset out of make synth. Its tree is built during placement, so before placement an
# unbuffered reset net has no meaningful delay. make pnr sets KRN_LAYOUT and keeps the reset,
# so the recovery and removal of every flop are timed from the reset input of the unit.
if {![info exists ::env(KRN_LAYOUT)]} {
  set_false_path -from [get_ports rst_n]

  # The synchronized reset of an assembled krn_tm reaches every unit, so it is left out too.
  set reset_nets [get_nets -quiet rst_sync_n]
  if {[llength $reset_nets] > 0} {
    set_false_path -through $reset_nets
  }
}

# RAM black boxes and register-file macros need no constraint here. Their Liberty models carry
# the clock to read data and the setup and hold of the platform's fakeregfile, so their pins
# are timed against clk.
