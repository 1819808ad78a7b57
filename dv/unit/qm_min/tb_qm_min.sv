// Queue manager unit testbench at the layout size

module tb_qm_min;
  import krn_pkg::*;

  // Take the sizes of krn_pnr_qm_min
  function automatic krn_cfg_t layout_cfg();
    krn_cfg_t cfg;
    cfg                = KrnCfgReduced;
    cfg.descs_per_port = 128;
    cfg.stamp_bits     = 12;
    cfg.window_frames  = 2;
    return cfg;
  endfunction

  localparam krn_cfg_t KrnCfgLayoutQm = layout_cfg();

  logic start_layout;
  logic done_layout;

  tb_qm_bench #(
      .Cfg (KrnCfgLayoutQm),
      .Name("layout")
  ) u_layout (
      .start(start_layout),
      .done (done_layout)
  );

  initial begin
    start_layout = 1'b0;
    #10;
    start_layout = 1'b1;
    wait (done_layout);
    $display("PASS");
    $finish;
  end

endmodule
