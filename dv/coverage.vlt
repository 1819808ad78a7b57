`verilator_config
// Leave the testbenches and the simulator's own library uninstrumented, because
// only the RTL is measured. Cover properties keep their counts.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
coverage_off -file "*/verilated_std.sv"
