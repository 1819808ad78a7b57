# Core clock at 320 MHz, in picoseconds
set clock_period 3125
set io_fraction 0.3

create_clock -name clk -period $clock_period [get_ports clk]

# Time data pins only: the reset tree is not buffered before placement.
set data_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni {clk rst_n}} {
    lappend data_inputs $port
  }
}
set_input_delay -max [expr {$clock_period * $io_fraction}] -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max [expr {$clock_period * $io_fraction}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# RAM black boxes need no constraint here. Their Liberty models from syn/ram_macro_lib.py carry an
# assumed 400 ps clock to read data and 100 ps setup, so their pins are timed against clk.
