// Stamp pick unit testbench across the stamp range

module tb_qm_stamp;
  import krn_pkg::*;

  // Narrow the stamp of a build so that it wraps every few dozen cycles
  function automatic krn_cfg_t with_stamp_bits(krn_cfg_t cfg, int unsigned bits);
    krn_cfg_t narrow = cfg;
    narrow.stamp_bits = bits;
    return narrow;
  endfunction

  localparam krn_cfg_t CfgSmall6 = with_stamp_bits(KrnCfgSmall, 6);
  localparam krn_cfg_t CfgLarge8 = with_stamp_bits(KrnCfgLarge, 8);

  logic start_small;
  logic done_small;
  logic start_large;
  logic done_large;

  tb_qm_stamp_bench #(
      .Cfg (CfgSmall6),
      .Name("small, 6-bit stamps")
  ) u_small (
      .start(start_small),
      .done (done_small)
  );

  tb_qm_stamp_bench #(
      .Cfg (CfgLarge8),
      .Name("large, 8-bit stamps")
  ) u_large (
      .start(start_large),
      .done (done_large)
  );

  initial begin
    start_small = 1'b0;
    start_large = 1'b0;
    #10;
    start_small = 1'b1;
    wait (done_small);
    start_large = 1'b1;
    wait (done_large);
    $display("PASS");
    $finish;
  end

endmodule
