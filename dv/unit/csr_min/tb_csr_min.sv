// CSR block testbench at one port

`include "dv/unit/csr/tb_csr_model.sv"
`include "dv/unit/csr/tb_csr.sv"

module tb_csr_min;
  import krn_pkg::*;

  tb_csr #(
      .Cfg(KrnCfgLayoutCsr)
  ) u_bench ();

endmodule
