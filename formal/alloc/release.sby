[options]
mode bmc
depth 13
multiclock off

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS krn_pkg.sv krn_ram_1r1w.sv krn_rel_queue.sv krn_rel_xbar.sv krn_rel_unit.sv krn_cell_buffer.sv krn_release_formal.sv --top krn_release_formal
prep -top krn_release_formal

[files]
rtl/common/krn_pkg.sv
rtl/common/krn_params.svh
rtl/common/krn_types.svh
rtl/common/krn_ram_1r1w.sv
rtl/alloc/krn_rel_queue.sv
rtl/alloc/krn_rel_xbar.sv
rtl/alloc/krn_rel_unit.sv
rtl/alloc/krn_cell_buffer.sv
formal/alloc/krn_release_formal.sv
