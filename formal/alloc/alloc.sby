[options]
mode bmc
depth 20
multiclock off

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS krn_pkg.sv krn_ram_1r1w.sv krn_free_list.sv krn_cell_alloc.sv krn_alloc_formal.sv --top krn_alloc_formal
prep -top krn_alloc_formal

[files]
rtl/common/krn_pkg.sv
rtl/common/krn_params.svh
rtl/common/krn_types.svh
rtl/common/krn_ram_1r1w.sv
rtl/alloc/krn_free_list.sv
rtl/alloc/krn_cell_alloc.sv
formal/alloc/krn_alloc_formal.sv
