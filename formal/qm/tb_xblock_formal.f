rtl/common/krn_pkg.sv
rtl/qm/krn_qm_xblock.sv
formal/qm/krn_xblock_formal.sv
formal/qm/tb_xblock_formal.sv
