[options]
mode bmc
depth 20
multiclock off

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL krn_pkg.sv krn_rel_queue.sv krn_rel_xbar.sv krn_rel_progress_formal.sv --top krn_rel_progress_formal
prep -top krn_rel_progress_formal

[files]
rtl/common/krn_pkg.sv
rtl/common/krn_params.svh
rtl/common/krn_types.svh
rtl/alloc/krn_rel_queue.sv
rtl/alloc/krn_rel_xbar.sv
formal/alloc/krn_rel_progress_formal.sv
