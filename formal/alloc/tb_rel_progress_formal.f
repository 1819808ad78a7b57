rtl/common/krn_pkg.sv
rtl/alloc/krn_rel_queue.sv
rtl/alloc/krn_rel_xbar.sv
formal/alloc/krn_rel_progress_formal.sv
formal/alloc/tb_rel_progress_formal.sv
