`verilator_config
// The shared size include defines every derived size, and each unit uses a subset.
lint_off -rule UNUSEDPARAM -file "*/krn_params.svh"
// Package constants serve different units, and each width function reads one field of the whole configuration.
lint_off -rule UNUSEDPARAM -file "*/krn_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/krn_pkg.sv" -match "*function variable*"
// Register access functions take a whole setting set and touch one field of it.
lint_off -rule UNUSEDSIGNAL -file "*/krn_csr.sv" -match "*function variable*"
// AXI4-Lite protection bits are accepted and have no effect.
lint_off -rule UNUSEDSIGNAL -file "*/krn_csr.sv" -match "*_axil_*prot*"
