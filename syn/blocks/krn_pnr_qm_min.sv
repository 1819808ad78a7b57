// Queue manager at its smallest layout size, every port behind a flop

module krn_pnr_qm_min
  import krn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic load_in,
  output logic load_out
);

  // Keep two ports, so that every pop picks between two ingress ports. Take 128 descriptors and
  // 12-bit stamps, the fewest that keep the link RAM of each pool over 4,096 bits (128 words of
  // 33 bits) and so in register files rather than flops.
  function automatic krn_cfg_t layout_cfg();
    krn_cfg_t cfg;
    cfg                = KrnCfgReduced;
    cfg.descs_per_port = 128;
    cfg.stamp_bits     = 12;
    cfg.window_frames  = 2;
    return cfg;
  endfunction

  localparam krn_cfg_t KrnCfgLayoutQm = layout_cfg();

  krn_pnr_qm #(
    .Cfg(KrnCfgLayoutQm)
  ) u_layout (
    .clk     (clk),
    .rst_n   (rst_n),
    .load_in (load_in),
    .load_out(load_out)
  );

endmodule
