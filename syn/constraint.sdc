# Core clock at 320 MHz, in picoseconds
set clock_period 3125
set io_fraction 0.3

create_clock -name clk -period $clock_period [get_ports clk]

# Time data pins only: the reset tree is not buffered before placement.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max [expr {$clock_period * $io_fraction}] -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max [expr {$clock_period * $io_fraction}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
