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

  krn_tb_idle_probe #(
      .Cfg(Cfg)
  ) idle_probe (
      .clk           (clk),
      .rst_n         (tb_if.rst_n),
      .nonempty      (dut.nonempty),
      .pop_valid     (dut.pop_valid),
      .pop_rsp_valid (dut.pop_rsp_valid),
      .window_free   (dut.window_free),
      .rd_frame_valid(dut.rd_frame_valid),
      .beat_valid    (dut.beat_valid)
  );

  // Record levels of the ingress writers and the release grants of the banks
  logic [Cfg.num_ports-1:0][8:0] record_level;
  logic [Cfg.num_ports-1:0]      record_full;
  logic [Cfg.num_banks-1:0]      bank_write;
  logic [Cfg.num_banks-1:0]      bank_discard;
  logic [Cfg.num_banks-1:0]      ingress_held;
  logic [Cfg.num_banks-1:0][7:0] ingress_waiting;

  for (genvar p = 0; p < Cfg.num_ports; p++) begin : g_record
    assign record_level[p] = 9'(dut.g_port[p].u_ingress.u_writer.rec_tail -
                                dut.g_port[p].u_ingress.u_writer.rec_oldest);
    assign record_full[p] = !dut.g_port[p].u_ingress.u_writer.rec_room;
  end

  always_comb begin
    bank_write = '0;
    for (int b = 0; b < Cfg.num_banks; b++) begin
      for (int p = 0; p < Cfg.num_ports; p++) begin
        if (dut.cell_wr_valid[p] && (int'(dut.cell_wr[p].addr.bank) == b)) bank_write[b] = 1'b1;
      end
      bank_discard[b] = dut.u_cell_buffer.unit_rel[b].discard;
      ingress_held[b] = (dut.u_cell_buffer.u_xbar.ingress_req[b] != '0) &&
          !dut.u_cell_buffer.u_xbar.serve_ingress[b] && !dut.u_cell_buffer.u_xbar.serve_urgent[b];
      ingress_waiting[b] = 8'($countones(dut.u_cell_buffer.u_xbar.ingress_req[b]));
    end
  end

  krn_tb_record_probe #(
      .Cfg(Cfg)
  ) record_probe (
      .clk         (clk),
      .rst_n       (tb_if.rst_n),
      .level       (record_level),
      .full        (record_full),
      .write       (bank_write),
      .discard     (bank_discard),
      .granted     (dut.u_cell_buffer.unit_valid),
      .ingress_held(ingress_held),
      .ingress_waiting(ingress_waiting)
  );

  krn_env env;

  // Run the test named by +TEST
  initial begin
    string test_name = "smoke";
    string out_dir = ".";
    krn_tests tests;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("OUT=%s", out_dir));

    // Start from a released reset, with the synchronizer released as well, and assert it, so
    // that every unit sees the reset edge whatever initial value the simulator picked.
    tb_if.rst_n = 1'b1;
    force dut.u_reset_sync.chain = '1;
    #50 release dut.u_reset_sync.chain;
    #50 tb_if.rst_n = 1'b0;
    env   = new(tb_if, test_name, out_dir);
    tests = new(env, test_name);
    $display("test %s, %0d ports of %0d bits", test_name, Cfg.num_ports, Cfg.port_data_bits);
    fork
      env.run();
    join_none
    tests.run();
  end

  // Settings in force, for the tests that check a commit
  always @(posedge clk) begin
    for (int p = 0; p < Cfg.num_ports; p++) cfg_in_force[p] = dut.port_cfg[p];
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

  // XOFF decision to PFC frame request
  //
  // A change of a group's XOFF state is met once a PFC frame request of its
  // port lists a priority of that group with the new state.
  localparam int XoffRequestBound = 8;

  longint xoff_cycle = 0;
  longint xoff_change_cycle[Cfg.num_ports][NumLossless];
  bit xoff_pending[Cfg.num_ports][NumLossless];
  bit xoff_target[Cfg.num_ports][NumLossless];
  bit xoff_late[Cfg.num_ports][NumLossless];
  logic [Cfg.num_ports-1:0][NumLossless-1:0] xoff_before = '0;
  longint xoff_request_worst = -1;
  int unsigned xoff_request_count = 0;
  int unsigned xoff_request_late = 0;

  function automatic int request_shows(int port, int group, bit state);
    int listed = 0;
    for (int r = 0; r < NumPrios; r++)
    if (dut.port_cfg[port].prio_group[r] == 3'(group) && dut.pfc_frame[port].class_enable[r]) begin
      if ((dut.pfc_frame[port].pause_time[r] != 0) != state) return 0;
      listed++;
    end
    return listed;
  endfunction

  function automatic bit group_listed(int port, int group);
    for (int r = 0; r < NumPrios; r++) if (dut.port_cfg[port].prio_group[r] == 3'(group)) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    xoff_cycle++;
    for (int p = 0; p < Cfg.num_ports; p++)
    for (int g = 0; g < NumLossless; g++) begin
      // start a measurement at every change
      if (!tb_if.rst_n) begin
        xoff_pending[p][g] = 0;
        xoff_before[p][g]  = 1'b0;
        continue;
      end
      if (dut.xoff[p][g] != xoff_before[p][g]) begin
        xoff_changes++;
        xoff_pending[p][g] = 1;
        xoff_late[p][g] = 0;
        xoff_target[p][g] = dut.xoff[p][g];
        xoff_change_cycle[p][g] = xoff_cycle;
      end
      xoff_before[p][g] = dut.xoff[p][g];
      if (!xoff_pending[p][g]) continue;

      // a port that sends no PFC, or a group without priorities, has nothing to request
      if (!dut.port_cfg[p].pfc_tx_en || !group_listed(p, g)) begin
        xoff_pending[p][g] = 0;
        continue;
      end

      // close it at the first request with the new state
      if (dut.pfc_valid[p] && request_shows(p, g, xoff_target[p][g]) != 0) begin
        longint latency = xoff_cycle - xoff_change_cycle[p][g];
        xoff_pending[p][g] = 0;
        xoff_request_count++;
        if (latency > xoff_request_worst) xoff_request_worst = latency;
      end else if (xoff_cycle - xoff_change_cycle[p][g] > XoffRequestBound && !xoff_late[p][g]) begin
        xoff_late[p][g] = 1;
        xoff_request_late++;
        if (env != null)
          env.error($sformatf(
                    "port %0d group %0d: no PFC frame request with %s within %0d cycles of the change",
                    p,
                    g,
                    xoff_target[p][g] ? "XOFF" : "XON",
                    XoffRequestBound
                    ));
      end
    end
  end

  final
    $display(
        "target: XOFF decision to PFC frame request worst %0d cycles over %0d changes, %0d late (goal %0d)",
        xoff_request_worst, xoff_request_count, xoff_request_late, XoffRequestBound);
endmodule
