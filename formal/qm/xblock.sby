[options]
mode prove
depth 2
multiclock off

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL krn_pkg.sv krn_qm_xblock.sv krn_xblock_formal.sv --top krn_xblock_formal
prep -top krn_xblock_formal

[files]
rtl/common/krn_pkg.sv
rtl/qm/krn_qm_xblock.sv
formal/qm/krn_xblock_formal.sv
