// CSR block at its smallest layout size, every port behind a flop

module krn_pnr_csr_min
  import krn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic load_in,
  output logic load_out
);

  // Take one port, because the settings, counters and watermarks of each port have sizes fixed
  // in the packages. The banks and cells follow the port count as in the other builds.
  function automatic krn_cfg_t layout_cfg();
    krn_cfg_t cfg;
    cfg           = KrnCfgReduced;
    cfg.num_ports = 1;
    cfg.num_banks = 2 * cfg.num_ports;
    cfg.num_cells = cfg.num_banks * cfg.bank_rows;
    return cfg;
  endfunction

  localparam krn_cfg_t KrnCfgLayoutCsr = layout_cfg();

  krn_pnr_csr #(
    .Cfg(KrnCfgLayoutCsr)
  ) u_layout (
    .clk     (clk),
    .rst_n   (rst_n),
    .load_in (load_in),
    .load_out(load_out)
  );

endmodule
