`verilator_config
// Package constants serve different units, and each width function reads one field of the whole configuration.
lint_off -rule UNUSEDPARAM -file "*/krn_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/krn_pkg.sv" -match "*function variable*"
// Register access functions take a whole setting set and touch one field of it.
lint_off -rule UNUSEDSIGNAL -file "*/krn_csr.sv" -match "*function variable*"
// AXI4-Lite protection bits are accepted and have no effect.
lint_off -rule UNUSEDSIGNAL -file "*/krn_csr.sv" -match "*_axil_*prot*"
// The synchronized reset also gates the AXI4-Lite ready outputs, so that no channel accepts a
// transfer while the block is in reset. It is a flop output, so its use in logic is safe.
lint_off -rule SYNCASYNCNET -file "*/krn_reset_sync.sv"
lint_off -rule SYNCASYNCNET -file "*/krn_tm.sv"
