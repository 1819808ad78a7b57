// CSR block testbench

module tb_csr;
  import krn_pkg::*;

  localparam krn_cfg_t Cfg = KrnCfgSmall;
  `include "krn_params.svh"

  localparam int unsigned WatchdogCycles = 200000;

  logic clk;
  logic rst_n;

  // AXI4-Lite
  logic [CsrAddrBits-1:0] awaddr;
  logic                   awvalid;
  logic                   awready;
  logic [31:0]            wdata;
  logic [3:0]             wstrb;
  logic                   wvalid;
  logic                   wready;
  logic [1:0]             bresp;
  logic                   bvalid;
  logic                   bready;
  logic [CsrAddrBits-1:0] araddr;
  logic                   arvalid;
  logic                   arready;
  logic [31:0]            rdata;
  logic [1:0]             rresp;
  logic                   rvalid;
  logic                   rready;

  krn_port_cfg_t [NumPorts-1:0] port_cfg;
  krn_glb_cfg_t                 glb_cfg;
  logic                         init_done;
  logic [NumPorts-1:0][NumPrios-1:0]    paused;
  logic [NumPorts-1:0][NumLossless-1:0] xoff;
  logic [CellCountBits-1:0]             free_cells;
  krn_ingress_evt_t [NumPorts-1:0]      ingress_evt;
  krn_adm_evt_t [NumPorts-1:0]          adm_evt;
  krn_pfc_evt_t [NumPorts-1:0]          pfc_evt;
  krn_egress_evt_t [NumPorts-1:0]       egress_evt;
  logic [NumPorts-1:0][NumQueues-1:0][ThreshBits-1:0]   queue_depth;
  logic [NumPorts-1:0][NumGroups-1:0][ThreshBits-1:0]   shared_use;
  logic [NumPorts-1:0][NumLossless-1:0][ThreshBits-1:0] headroom_use;
  logic                                 irq;

  krn_csr #(
    .Cfg(Cfg)
  ) dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (awaddr),
    .s_axil_awprot (3'b000),
    .s_axil_awvalid(awvalid),
    .s_axil_awready(awready),
    .s_axil_wdata  (wdata),
    .s_axil_wstrb  (wstrb),
    .s_axil_wvalid (wvalid),
    .s_axil_wready (wready),
    .s_axil_bresp  (bresp),
    .s_axil_bvalid (bvalid),
    .s_axil_bready (bready),
    .s_axil_araddr (araddr),
    .s_axil_arprot (3'b000),
    .s_axil_arvalid(arvalid),
    .s_axil_arready(arready),
    .s_axil_rdata  (rdata),
    .s_axil_rresp  (rresp),
    .s_axil_rvalid (rvalid),
    .s_axil_rready (rready),
    .port_cfg      (port_cfg),
    .glb_cfg       (glb_cfg),
    .init_done     (init_done),
    .paused        (paused),
    .xoff          (xoff),
    .free_cells    (free_cells),
    .ingress_evt   (ingress_evt),
    .adm_evt       (adm_evt),
    .pfc_evt       (pfc_evt),
    .egress_evt    (egress_evt),
    .queue_depth   (queue_depth),
    .shared_use    (shared_use),
    .headroom_use  (headroom_use),
    .irq           (irq)
  );

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "FAIL: cycle watchdog at %0d", cycle);
    end
  end

  int unsigned errors;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("FAIL: %s", what);
    end
  endtask

  // register model from the specification
  typedef struct {
    int unsigned offset;
    logic [31:0] mask;
    logic [31:0] reset;
    bit          shadowed;
    string       name;
  } reg_spec_t;

  reg_spec_t specs[$];

  function automatic void add_spec(int unsigned offset, logic [31:0] mask, logic [31:0] reset,
                                   bit shadowed, string name);
    reg_spec_t spec;
    spec.offset   = offset;
    spec.mask     = mask;
    spec.reset    = reset;
    spec.shadowed = shadowed;
    spec.name     = name;
    specs.push_back(spec);
  endfunction

  function automatic void build_specs();
    add_spec('h000, 32'h0000_0071, 32'h0, 0, "CLASS");
    add_spec('h004, 32'h7777_7777, 32'h7654_3210, 0, "PCP_MAP");
    add_spec('h008, 32'h3333_3333, 32'h3322_1100, 0, "TC_MCQ");
    add_spec('h00C, 32'h7777_7777, 32'h4444_4444, 1, "PRIO_GROUP");
    add_spec('h010, 32'h0000_000F, 32'h0, 1, "LOSSLESS");
    add_spec('h014, 32'h000F_FFFF, 32'h0, 1, "DESC_RESERVE");
    for (int n = 0; n < 8; n++) begin
      add_spec('h020 + 4 * n, 32'h7777_7777, 32'h1111_1111 * n, 0, $sformatf("DSCP_MAP%0d", n));
    end
    for (int g = 0; g < 5; g++) begin
      add_spec('h040 + 4 * g, 32'h000F_FFFF, 32'h0, 1, $sformatf("MIN_RESERVE%0d", g));
      add_spec('h060 + 4 * g, 32'h000F_FFFF, 32'h000F_FFFF, 1, $sformatf("SHARED_LIMIT%0d", g));
      add_spec('h080 + 4 * g, 32'h0000_00F1, 32'h0000_0060, 1, $sformatf("GROUP_CTRL%0d", g));
    end
    for (int g = 0; g < 4; g++) begin
      add_spec('h0A0 + 4 * g, 32'h000F_FFFF, 32'h0, 1, $sformatf("HEADROOM%0d", g));
      add_spec('h0B0 + 4 * g, 32'h000F_FFFF, 32'h0, 1, $sformatf("HYSTERESIS%0d", g));
    end
    for (int q = 0; q < 13; q++) begin
      logic [31:0] prios;
      prios = (q < 8) ? (32'h1 << q) : (q < 12) ? (32'h3 << (2 * (q - 8))) : 32'h0;
      add_spec('h0C0 + 4 * q, 32'h000F_FFFF, 32'h000F_FFFF, 1, $sformatf("QUEUE_LIMIT%0d", q));
      add_spec('h100 + 4 * q, 32'h0000_FFFF, 32'd2048, 0, $sformatf("QUANTUM%0d", q));
      add_spec('h140 + 4 * q, 32'h0000_00FF, prios, 0, $sformatf("QUEUE_PRIOS%0d", q));
      add_spec('h200 + 4 * q, 32'h000F_FFFF, 32'h0, 1, $sformatf("WRED_MIN%0d", q));
      add_spec('h240 + 4 * q, 32'h000F_FFFF, 32'h000F_FFFF, 1, $sformatf("WRED_MAX%0d", q));
      add_spec('h280 + 4 * q, 32'h001F_FFFF, 32'h0, 1, $sformatf("WRED_SLOPE%0d", q));
      add_spec('h300 + 4 * q, 32'h8000_FFFF, 32'h0, 0, $sformatf("SHAPER_RATE%0d", q));
      add_spec('h340 + 4 * q, 32'h000F_FFFF, 32'h0, 0, $sformatf("SHAPER_BURST%0d", q));
    end
    add_spec('h180, 32'h0000_1FFF, 32'h0, 0, "STRICT");
    add_spec('h190, 32'h0000_0007, 32'h3, 0, "PFC_CTRL");
    add_spec('h194, 32'h000F_FFFF, 32'd40000, 0, "QUANTA_INC");
    add_spec('h198, 32'h0000_FFFF, 32'h0000_FFFF, 0, "PAUSE_TIME");
    add_spec('h19C, 32'h0000_FFFF, 32'h0000_7FFF, 0, "REFRESH");
    add_spec('h1A4, 32'h0000_FFFF, 32'h0000_0200, 0, "STATION_HI");
    add_spec('h1C0, 32'h0000_1FFF, 32'h0, 1, "WRED_EN");
    add_spec('h380, 32'h8000_FFFF, 32'h0, 0, "PORT_SHAPER");
    add_spec('h384, 32'h000F_FFFF, 32'h0, 0, "PORT_SHAPER_BURST");
    add_spec('h390, 32'h0000_0001, 32'h0, 0, "WD_CTRL");
    add_spec('h394, 32'h00FF_FFFF, 32'h0, 0, "WD_DETECT");
    add_spec('h398, 32'h00FF_FFFF, 32'h0, 0, "WD_RESTORE");
  endfunction

  // AXI4-Lite master with random stalls
  task automatic random_wait(input int unsigned max_cycles);
    int unsigned wait_cycles;
    wait_cycles = $urandom_range(max_cycles, 0);
    repeat (wait_cycles) @(posedge clk);
  endtask

  // drive on the falling edge, so a handshake seen there completes on the next rising edge
  task automatic axi_write(input logic [CsrAddrBits-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe, output logic [1:0] resp);
    fork
      begin
        random_wait(3);
        @(negedge clk);
        awaddr  = addr;
        awvalid = 1'b1;
        while (!awready) @(negedge clk);
        @(negedge clk);
        awvalid = 1'b0;
      end
      begin
        random_wait(3);
        @(negedge clk);
        wdata  = data;
        wstrb  = strobe;
        wvalid = 1'b1;
        while (!wready) @(negedge clk);
        @(negedge clk);
        wvalid = 1'b0;
      end
    join
    while (!bvalid) @(negedge clk);
    random_wait(3);
    @(negedge clk);
    check(bvalid, "bvalid held until bready");
    resp   = bresp;
    bready = 1'b1;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic axi_read(input logic [CsrAddrBits-1:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    random_wait(3);
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    while (!rvalid) @(negedge clk);
    random_wait(3);
    @(negedge clk);
    check(rvalid, "rvalid held until rready");
    data   = rdata;
    resp   = rresp;
    rready = 1'b1;
    @(negedge clk);
    rready = 1'b0;
  endtask

  function automatic logic [CsrAddrBits-1:0] cfg_addr(int unsigned port, int unsigned offset);
    return CsrAddrBits'('h10000 + 'h1000 * port + offset);
  endfunction

  function automatic logic [CsrAddrBits-1:0] stat_addr(int unsigned port, int unsigned offset);
    return CsrAddrBits'('h20000 + 'h1000 * port + offset);
  endfunction

  // legal random value for a register
  function automatic logic [31:0] legal_value(reg_spec_t spec);
    logic [31:0] value;
    value = $urandom() & spec.mask;
    if (spec.name == "PRIO_GROUP") begin
      for (int i = 0; i < 8; i++) value[4*i+:4] = 4'($urandom_range(4, 0));
    end
    if (spec.name.substr(0, 9) == "GROUP_CTRL") begin
      value[7:4] = 4'($urandom_range(9, 0));
    end
    return value;
  endfunction

  logic [31:0] model [NumPorts][int unsigned];

  initial begin
    logic [31:0] data;
    logic [1:0]  resp;
    int unsigned first_ready_cycle;

    errors       = 0;
    cycle        = 0;
    awvalid      = 0;
    wvalid       = 0;
    bready       = 0;
    arvalid      = 0;
    rready       = 0;
    awaddr       = '0;
    araddr       = '0;
    wdata        = '0;
    wstrb        = '0;
    init_done    = 1'b0;
    paused       = '0;
    xoff         = '0;
    free_cells   = CellCountBits'(1234);
    ingress_evt  = '0;
    adm_evt      = '0;
    pfc_evt      = '0;
    egress_evt   = '0;
    queue_depth  = '0;
    shared_use   = '0;
    headroom_use = '0;
    build_specs();

    // reset, then an access in the first cycle after it
    $display("tb_csr: reset and first-cycle access");
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    check(!awready && !arready && !wready, "AXI4-Lite ready during reset");
    @(negedge clk);
    rst_n   = 1'b1;
    awaddr  = CsrAddrBits'('h10);
    awvalid = 1'b1;
    wdata   = 32'd777;
    wstrb   = 4'hF;
    wvalid  = 1'b1;
    araddr  = CsrAddrBits'('h0);
    arvalid = 1'b1;
    #1;
    check(awready && wready && arready, "AXI4-Lite ready in the first cycle after reset");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    while (!(rvalid && bvalid)) @(negedge clk);
    check(rdata == 32'h4B52_4E01 && rresp == 2'b00, "ID read in the first cycle");
    check(bresp == 2'b00, "first-cycle write response");
    rready = 1'b1;
    bready = 1'b1;
    @(negedge clk);
    rready = 1'b0;
    bready = 1'b0;
    axi_read(CsrAddrBits'('h10), data, resp);
    check(data == 32'd777, $sformatf("GLOBAL_RESERVE shadow after first-cycle write: %0d", data));

    // global registers
    $display("tb_csr: global registers");
    axi_read(CsrAddrBits'('h04), data, resp);
    check(data == {8'(DataBits / 8), 8'(NumBanks), 8'(NumPorts), 8'h0}, $sformatf("BUILD %h", data));
    axi_read(CsrAddrBits'('h08), data, resp);
    check(data == 32'h0, "STATUS before init_done");
    init_done = 1'b1;
    axi_read(CsrAddrBits'('h08), data, resp);
    check(data == 32'h1, "STATUS after init_done");
    axi_read(CsrAddrBits'('h1C), data, resp);
    check(data == 32'd1234, "FREE_CELLS");

    // reset values of every port register
    $display("tb_csr: reset values, %0d registers per port", specs.size());
    for (int port = 0; port < NumPorts; port++) begin
      axi_read(cfg_addr(port, 'h1A0), data, resp);
      check(data == 32'(port), $sformatf("STATION_LO reset port %0d: %h", port, data));
      axi_read(cfg_addr(port, 'h1B0), data, resp);
      check(data == (32'h1D87_2B41 ^ 32'(port)), $sformatf("LFSR_SEED reset port %0d", port));
      foreach (specs[i]) begin
        axi_read(cfg_addr(port, specs[i].offset), data, resp);
        check(resp == 2'b00 && data == specs[i].reset,
              $sformatf("%s reset port %0d: got %h expected %h", specs[i].name, port, data,
                        specs[i].reset));
        model[port][specs[i].offset] = specs[i].reset;
      end
    end

    // random writes and readback
    $display("tb_csr: random writes with byte strobes");
    for (int iteration = 0; iteration < 400; iteration++) begin
      int unsigned port;
      int unsigned pick;
      logic [31:0] value;
      logic [3:0]  strobe;
      logic [31:0] expected;
      port   = $urandom_range(NumPorts - 1, 0);
      pick   = $urandom_range(specs.size() - 1, 0);
      value  = legal_value(specs[pick]);
      strobe = (iteration % 4 == 0) ? 4'($urandom_range(15, 1)) : 4'hF;
      if (specs[pick].name == "PRIO_GROUP" || specs[pick].name.substr(0, 9) == "GROUP_CTRL") begin
        strobe = 4'hF;
      end
      axi_write(cfg_addr(port, specs[pick].offset), value, strobe, resp);
      check(resp == 2'b00, $sformatf("write response %s", specs[pick].name));
      for (int b = 0; b < 4; b++) begin
        if (strobe[b]) model[port][specs[pick].offset][8*b+:8] = value[8*b+:8];
      end
      model[port][specs[pick].offset] &= specs[pick].mask;
      axi_read(cfg_addr(port, specs[pick].offset), data, resp);
      expected = model[port][specs[pick].offset];
      check(data == expected, $sformatf("%s port %0d: got %h expected %h", specs[pick].name, port,
                                        data, expected));
    end

    // shadowed settings change only at commit
    $display("tb_csr: shadowed settings and commit");
    axi_write(cfg_addr(1, 'h00C), 32'h0123_4012, 4'hF, resp);
    axi_write(cfg_addr(1, 'h0C0 + 4 * 3), 32'd4321, 4'hF, resp);
    axi_write(cfg_addr(1, 'h010), 32'h5, 4'hF, resp);
    repeat (3) @(posedge clk);
    check(port_cfg[1].prio_group[1] == 3'(model[1]['h00C][7:4]),
          "prio_group in force before commit");
    check(port_cfg[1].queue_limit[3] == 20'(model[1]['h0CC]), "queue_limit in force before commit");
    axi_write(CsrAddrBits'('h0C), 32'h1, 4'hF, resp);
    repeat (2) @(posedge clk);
    check(port_cfg[1].prio_group[1] == 3'd1 && port_cfg[1].prio_group[4] == 3'd3,
          "prio_group after commit");
    check(port_cfg[1].queue_limit[3] == 20'd4321, "queue_limit after commit");
    check(port_cfg[1].lossless == 4'h5, "lossless after commit");
    check(glb_cfg.global_reserve == 20'd777, "global reserve after commit");

    // unmapped addresses
    $display("tb_csr: unmapped addresses");
    begin
      logic [31:0] addresses[9];
      addresses = '{32'h00024, 32'h00100, 32'h1001C, 32'h103FC, 32'h20180, 32'h200A8, 32'h30000,
                    32'h10000 + 32'h1000 * NumPorts, 32'h20000 + 32'h1000 * NumPorts};
      foreach (addresses[i]) begin
        axi_read(CsrAddrBits'(addresses[i]), data, resp);
        check(resp == 2'b10 && data == 0, $sformatf("read SLVERR at %h", addresses[i]));
        axi_write(CsrAddrBits'(addresses[i]), 32'hFFFF_FFFF, 4'hF, resp);
        check(resp == 2'b10, $sformatf("write SLVERR at %h", addresses[i]));
      end
    end
    axi_read(cfg_addr(0, 'h000), data, resp);
    check(data == model[0]['h000], "no effect of unmapped writes");

    // counters with several increments per cycle
    $display("tb_csr: counters");
    begin
      int unsigned expected_rx [NumPorts];
      int unsigned expected_tx [NumPorts];
      int unsigned expected_pfc [NumPorts][NumPrios];
      for (int port = 0; port < NumPorts; port++) begin
        expected_rx[port] = 0;
        expected_tx[port] = 0;
        for (int prio = 0; prio < NumPrios; prio++) expected_pfc[port][prio] = 0;
      end
      for (int step = 0; step < 500; step++) begin
        @(negedge clk);
        for (int port = 0; port < NumPorts; port++) begin
          ingress_evt[port].rx_frame = 1'($urandom_range(1, 0));
          egress_evt[port].tx_frame  = 1'($urandom_range(1, 0));
          pfc_evt[port].pfc_rx       = 8'($urandom());
          if (ingress_evt[port].rx_frame) expected_rx[port]++;
          if (egress_evt[port].tx_frame) expected_tx[port]++;
          for (int prio = 0; prio < NumPrios; prio++) begin
            if (pfc_evt[port].pfc_rx[prio]) expected_pfc[port][prio]++;
          end
        end
      end
      @(negedge clk);
      ingress_evt = '0;
      egress_evt  = '0;
      pfc_evt     = '0;
      for (int port = 0; port < NumPorts; port++) begin
        axi_read(stat_addr(port, 8 * 0), data, resp);
        check(data == expected_rx[port], $sformatf("RX_FRAMES port %0d: %0d vs %0d", port, data,
                                                   expected_rx[port]));
        axi_read(stat_addr(port, 8 * 0 + 4), data, resp);
        check(data == 0, "RX_FRAMES high word");
        axi_read(stat_addr(port, 8 * 17), data, resp);
        check(data == expected_tx[port], $sformatf("TX_FRAMES port %0d", port));
        for (int prio = 0; prio < NumPrios; prio++) begin
          axi_read(stat_addr(port, 8 * (40 + prio)), data, resp);
          check(data == expected_pfc[port][prio], $sformatf("PFC_RX port %0d prio %0d", port, prio));
        end
      end
    end

    // watermarks follow the peak and restart on a write
    $display("tb_csr: watermarks");
    for (int value = 0; value < 50; value++) begin
      @(negedge clk);
      queue_depth[2][5]  = 20'(value * 7);
      headroom_use[3][1] = 20'(value * 3);
    end
    @(negedge clk);
    queue_depth[2][5]  = 20'd10;
    headroom_use[3][1] = 20'd4;
    repeat (2) @(posedge clk);
    axi_read(stat_addr(2, 'h480 + 4 * 5), data, resp);
    check(data == 49 * 7, $sformatf("QUEUE_PEAK %0d", data));
    axi_read(stat_addr(2, 'h440 + 4 * 5), data, resp);
    check(data == 10, "QUEUE_DEPTH");
    axi_read(stat_addr(3, 'h520 + 4 * 1), data, resp);
    check(data == 49 * 3, "HEADROOM_PEAK");
    axi_write(stat_addr(2, 'h480 + 4 * 5), 32'h0, 4'hF, resp);
    axi_read(stat_addr(2, 'h480 + 4 * 5), data, resp);
    check(data == 10, $sformatf("QUEUE_PEAK after clear %0d", data));

    // a cleared watermark restarts alone
    $display("tb_csr: watermark clears per group");
    for (int value = 0; value < 20; value++) begin
      @(negedge clk);
      for (int group = 0; group < 5; group++) shared_use[1][group] = 20'(value * (group + 1));
      for (int group = 0; group < 4; group++) headroom_use[0][group] = 20'(value * (group + 2));
    end
    @(negedge clk);
    shared_use[1]   = '0;
    headroom_use[0] = '0;
    repeat (2) @(posedge clk);
    axi_write(stat_addr(1, 'h4E0 + 4 * 2), 32'h0, 4'hF, resp);
    axi_write(stat_addr(0, 'h520 + 4 * 3), 32'h0, 4'hF, resp);
    for (int group = 0; group < 5; group++) begin
      axi_read(stat_addr(1, 'h4E0 + 4 * group), data, resp);
      check(data == ((group == 2) ? 0 : 19 * (group + 1)),
            $sformatf("SHARED_PEAK[%0d] after clearing group 2: %0d", group, data));
    end
    for (int group = 0; group < 4; group++) begin
      axi_read(stat_addr(0, 'h520 + 4 * group), data, resp);
      check(data == ((group == 3) ? 0 : 19 * (group + 2)),
            $sformatf("HEADROOM_PEAK[%0d] after clearing group 3: %0d", group, data));
    end

    // interrupt
    $display("tb_csr: interrupt");
    check(!irq, "irq idle");
    axi_write(CsrAddrBits'('h18), 32'h1, 4'hF, resp);
    @(negedge clk);
    adm_evt[1].drop_pfc = 1'b1;
    @(negedge clk);
    adm_evt[1].drop_pfc = 1'b0;
    repeat (3) @(posedge clk);
    check(irq, "irq after PFC drop");
    axi_read(CsrAddrBits'('h14), data, resp);
    check(data == 32'h1, "IRQ_STATUS");
    axi_read(stat_addr(1, 8 * 13), data, resp);
    check(data == 1, "DROP_PFC counter");
    axi_write(CsrAddrBits'('h14), 32'h1, 4'hF, resp);
    repeat (3) @(posedge clk);
    check(!irq, "irq after clear");

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
