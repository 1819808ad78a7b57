`verilator_config
// The shared size include defines every derived size, and each unit uses a subset.
lint_off -rule UNUSEDPARAM -file "*/krn_params.svh"
