# Core clock at 320 MHz, in picoseconds
set clock_period 3125

create_clock -name clk -period $clock_period [get_ports clk]

# Budget the data ports. A unit is timed alone with no port budget, because the assembled top
# times every path between units against the real neighbour. The ports of krn_tm face the
# MACs and the CSR host and take 30% of the period on each side.
if {[info exists ::env(KRN_PORT_BUDGET)]} {
  set port_budget $::env(KRN_PORT_BUDGET)
} else {
  set port_budget 0.0
}

set data_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni {clk rst_n}} {
    lappend data_inputs $port
  }
}
set_input_delay -max [expr {$clock_period * $port_budget}] -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max [expr {$clock_period * $port_budget}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# Leave the reset out. Its tree is built during placement, so an unbuffered reset net before
# placement has no meaningful delay.
set_false_path -from [get_ports rst_n]

# RAM black boxes need no constraint here. Their Liberty models from syn/ram_macro_lib.py carry
# an assumed 400 ps clock to read data and 100 ps setup, so their pins are timed against clk.
