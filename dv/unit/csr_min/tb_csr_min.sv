// CSR block testbench at one port

`include "dv/unit/csr/tb_csr_model.sv"
`include "dv/unit/csr/tb_csr.sv"

module tb_csr_min;
  import krn_pkg::*;

  // Build the configuration of krn_pnr_csr_min, one port of the reduced build
  function automatic krn_cfg_t layout_cfg();
    krn_cfg_t cfg;
    cfg           = KrnCfgReduced;
    cfg.num_ports = 1;
    cfg.num_banks = 2 * cfg.num_ports;
    cfg.num_cells = cfg.num_banks * cfg.bank_rows;
    return cfg;
  endfunction

  localparam krn_cfg_t KrnCfgLayoutCsr = layout_cfg();

  tb_csr #(
      .Cfg(KrnCfgLayoutCsr)
  ) u_bench ();

endmodule
