// Karnal-TM gate-level testbench

`timescale 1ps / 1ps

module tb_gate;
  import krn_pkg::*;
  import krn_tb_pkg::*;

  localparam krn_cfg_t Cfg = KrnCfgBuild;

  logic clk = 1'b0;

  // 320 MHz core clock
  always #1562 clk = ~clk;

  krn_tb_if #(.Cfg(Cfg)) tb_if (.clk(clk));

  // The netlist has flat vector ports of the same widths as the packed arrays
  krn_tm dut (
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

  krn_env env;

  // Run the test named by +TEST
  initial begin
    string test_name = "smoke";
    string out_dir = ".";
    krn_tests tests;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("OUT=%s", out_dir));

    tb_if.rst_n = 1'b1;
    #100 tb_if.rst_n = 1'b0;
    env   = new(tb_if, test_name, out_dir);
    tests = new(env, test_name);
    $display("gate: test %s on the netlist, %0d ports of %0d bits", test_name, Cfg.num_ports,
             Cfg.port_data_bits);
    fork
      env.run();
    join_none
    tests.run();
  end
endmodule
