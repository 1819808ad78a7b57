// Karnal-TM top-level testbench

`timescale 1ps / 1ps

module tb_top;
  import krn_pkg::*;
  import krn_tb_pkg::*;

  localparam krn_cfg_t Cfg = KrnCfgBuild;

  logic clk = 1'b0;

  // 320 MHz core clock
  always #1562 clk = ~clk;

  krn_tb_if #(.Cfg(Cfg)) tb_if (.clk(clk));

  krn_tm #(
      .Cfg(Cfg)
  ) dut (
      .clk           (clk),
      .rst_n         (tb_if.rst_n),
      .rx_tdata      (tb_if.rx_tdata),
      .rx_tkeep      (tb_if.rx_tkeep),
      .rx_tlast      (tb_if.rx_tlast),
      .rx_tvalid     (tb_if.rx_tvalid),
      .rx_tready     (tb_if.rx_tready),
      .rx_tuser      (tb_if.rx_tuser),
      .tx_tdata      (tb_if.tx_tdata),
      .tx_tkeep      (tb_if.tx_tkeep),
      .tx_tlast      (tb_if.tx_tlast),
      .tx_tvalid     (tb_if.tx_tvalid),
      .tx_tready     (tb_if.tx_tready),
      .tx_tuser      (tb_if.tx_tuser),
      .s_axil_awaddr (tb_if.awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_awvalid(tb_if.awvalid),
      .s_axil_awready(tb_if.awready),
      .s_axil_wdata  (tb_if.wdata),
      .s_axil_wstrb  (tb_if.wstrb),
      .s_axil_wvalid (tb_if.wvalid),
      .s_axil_wready (tb_if.wready),
      .s_axil_bresp  (tb_if.bresp),
      .s_axil_bvalid (tb_if.bvalid),
      .s_axil_bready (tb_if.bready),
      .s_axil_araddr (tb_if.araddr),
      .s_axil_arprot (3'b000),
      .s_axil_arvalid(tb_if.arvalid),
      .s_axil_arready(tb_if.arready),
      .s_axil_rdata  (tb_if.rdata),
      .s_axil_rresp  (tb_if.rresp),
      .s_axil_rvalid (tb_if.rvalid),
      .s_axil_rready (tb_if.rready),
      .irq           (tb_if.irq)
  );

  krn_tb_cover #(
      .Cfg(Cfg)
  ) cover_points (
      .clk      (clk),
      .rst_n    (tb_if.rst_n),
      .rx_tdata (tb_if.rx_tdata),
      .rx_tkeep (tb_if.rx_tkeep),
      .rx_tlast (tb_if.rx_tlast),
      .rx_tvalid(tb_if.rx_tvalid),
      .rx_tready(tb_if.rx_tready),
      .rx_tuser (tb_if.rx_tuser),
      .tx_tdata (tb_if.tx_tdata),
      .tx_tkeep (tb_if.tx_tkeep),
      .tx_tlast (tb_if.tx_tlast),
      .tx_tvalid(tb_if.tx_tvalid),
      .tx_tready(tb_if.tx_tready),
      .tx_tuser (tb_if.tx_tuser)
  );

  // Run the test named by +TEST
  initial begin
    string test_name = "smoke";
    string out_dir = ".";
    krn_env env;
    krn_tests tests;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("OUT=%s", out_dir));

    // Start from a released reset and assert it, so that the reset edge is seen
    // whatever initial value the simulator picked.
    tb_if.rst_n = 1'b1;
    #100 tb_if.rst_n = 1'b0;
    env   = new(tb_if, test_name, out_dir);
    tests = new(env, test_name);
    $display("test %s, %0d ports of %0d bits", test_name, Cfg.num_ports, Cfg.port_data_bits);
    fork
      env.run();
    join_none
    tests.run();
  end

  // No port takes or offers a transfer while reset is asserted
  //
  // The first edge after power-up is skipped. A flop whose synchronized reset
  // powered up low sees no reset edge in simulation and keeps its random value
  // until that clock edge, a state that the level-sensitive reset of the real
  // flop never shows.
  bit power_up_edge_seen = 1'b0;

  always @(posedge clk) begin
    if (!power_up_edge_seen) power_up_edge_seen = 1'b1;
    else if (!tb_if.rst_n) begin
      assert (tb_if.rx_tready == '0)
      else $error("rx_tready high in reset");
      assert (tb_if.tx_tvalid == '0)
      else $error("tx_tvalid high in reset");
      assert (!tb_if.awready && !tb_if.wready && !tb_if.arready)
      else $error("AXI4-Lite ready in reset");
    end
  end
endmodule
