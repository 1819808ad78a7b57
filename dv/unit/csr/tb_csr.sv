// CSR block testbench

module tb_csr
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgBuild
);

  `include "krn_params.svh"
  `include "krn_types.svh"

  localparam int unsigned WatchdogCycles = 3000000;
  localparam int unsigned NumSlots = krn_csr_pkg::NumCountSlots;

  // The directed cases name ports 1 to 3. A build with fewer ports takes each modulo its port
  // count, so that no case drives or reads a port that does not exist.
  localparam int unsigned CasePort1 = 1 % NumPorts;
  localparam int unsigned CasePort2 = 2 % NumPorts;
  localparam int unsigned CasePort3 = 3 % NumPorts;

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
  logic [QueueBits-1:0]         wred_queue;
  krn_wred_curve_t [NumPorts-1:0] wred_curve;
  logic                         seed_load;
  logic [NumPorts-1:0][31:0]    seed;
  logic                         init_done;
  logic [NumPorts-1:0][NumPrios-1:0]    paused;
  logic [NumPorts-1:0][NumLossless-1:0] xoff;
  logic [CellCountBits-1:0]             free_cells;
  logic [ThreshBits-1:0]                shared_free;
  krn_ingress_evt_t [NumPorts-1:0]      ingress_evt;
  krn_adm_evt_t [NumPorts-1:0]          adm_evt;
  krn_pfc_evt_t [NumPorts-1:0]          pfc_evt;
  krn_egress_evt_t [NumPorts-1:0]       egress_evt;
  adm_qevt_t [NumPorts-1:0]             adm_qevt;
  krn_wd_evt_t [NumPorts-1:0]           wd_evt;
  krn_wd_state_t [NumPorts-1:0]         wd_state;
  logic [NumPorts-1:0][NumQueues-1:0][ThreshBits-1:0]   queue_depth;
  logic [NumPorts-1:0][NumGroups-1:0][ThreshBits-1:0]   shared_use;
  logic [NumPorts-1:0][NumLossless-1:0][ThreshBits-1:0] headroom_use;
  logic                                 irq;

  krn_csr #(
    .Cfg       (Cfg),
    .adm_qevt_t(adm_qevt_t)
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
    .wred_queue    (wred_queue),
    .wred_curve    (wred_curve),
    .seed_load     (seed_load),
    .seed          (seed),
    .init_done     (init_done),
    .paused        (paused),
    .xoff          (xoff),
    .free_cells    (free_cells),
    .ingress_evt   (ingress_evt),
    .adm_evt       (adm_evt),
    .pfc_evt       (pfc_evt),
    .egress_evt    (egress_evt),
    .adm_qevt      (adm_qevt),
    .wd_evt        (wd_evt),
    .wd_state      (wd_state),
    .queue_depth   (queue_depth),
    .shared_use    (shared_use),
    .headroom_use  (headroom_use),
    .shared_free   (shared_free),
    .irq           (irq)
  );

  // independent model of the register interface
  tb_csr_model #(
    .Cfg(Cfg)
  ) u_model (
    .clk       (clk),
    .rst_n     (rst_n),
    .awaddr    (awaddr),
    .awvalid   (awvalid),
    .awready   (awready),
    .wdata     (wdata),
    .wstrb     (wstrb),
    .wvalid    (wvalid),
    .wready    (wready),
    .bresp     (bresp),
    .bvalid    (bvalid),
    .bready    (bready),
    .araddr    (araddr),
    .arvalid   (arvalid),
    .arready   (arready),
    .rdata     (rdata),
    .rresp     (rresp),
    .rvalid    (rvalid),
    .rready    (rready),
    .port_cfg  (port_cfg),
    .glb_cfg   (glb_cfg),
    .wred_queue(wred_queue),
    .wred_curve(wred_curve),
    .seed_load (seed_load),
    .seed      (seed)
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

  `include "dv/unit/csr/tb_csr_cases.svh"

  // counter model
  localparam int unsigned CountCycles = 20000;
  localparam int unsigned HighCycles = 270000;

  longint unsigned expected [NumPorts][NumSlots];
  logic [39:0]     last_read [NumPorts][NumSlots];
  bit              events_done;
  int unsigned     live_reads;
  int unsigned     hot_port;
  int unsigned     hot_queue;

  // Counters of the port status map: per-port n up to 21 and from 32 to 63, then six kinds of
  // per-queue counters in strides of 16 slots
  function automatic bit slot_used(int unsigned slot);
    if (slot < 64) return slot <= 21 || slot >= 32;
    return slot < 64 + 16 * 6 && (slot - 64) % 16 < NumQueues;
  endfunction

  // Most a counter adds in one cycle: 16,383 bytes, one event from every ingress port, or one
  function automatic int unsigned slot_max_step(int unsigned slot);
    if (slot == 21 || (slot >= 64 + 16 * 4 && slot < 64 + 16 * 5)) return 16383;
    if (slot >= 64 && slot < 64 + 16 * 3) return NumPorts;
    return 1;
  endfunction

  function automatic int unsigned slot_offset(int unsigned slot);
    int unsigned kind;
    int unsigned queue_index;
    if (slot < krn_csr_pkg::QueueSlotBase) begin
      return 8 * slot;
    end
    kind        = (slot - krn_csr_pkg::QueueSlotBase) / 16;
    queue_index = (slot - krn_csr_pkg::QueueSlotBase) % 16;
    return 'h800 + 'h80 * kind + 8 * queue_index;
  endfunction

  function automatic void clear_expected();
    live_reads = 0;
    for (int port = 0; port < NumPorts; port++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        last_read[port][slot] = '0;
      end
    end
  endfunction

  function automatic void idle_events();
    ingress_evt = '0;
    adm_evt     = '0;
    pfc_evt     = '0;
    egress_evt  = '0;
    adm_qevt    = '0;
    wd_evt      = '0;
  endfunction

  // One cycle of random events, counted into the model. Every fourth cycle in a burst phase,
  // every source sends its outcomes to one (port, queue), so one counter takes NumPorts events.
  function automatic void drive_events(int step);
    bit burst;
    burst = ((step / 64) % 2 == 1) && (step % 4 != 0);
    if (step % 64 == 0) begin
      hot_port  = $urandom_range(NumPorts - 1, 0);
      hot_queue = $urandom_range(NumQueues - 1, 0);
    end
    for (int port = 0; port < NumPorts; port++) begin
      int unsigned pick;
      ingress_evt[port] = krn_ingress_evt_t'({$urandom(), $urandom()});
      adm_evt[port]     = krn_adm_evt_t'($urandom());
      pfc_evt[port]     = krn_pfc_evt_t'($urandom());
      wd_evt[port]      = krn_wd_evt_t'({$urandom(), $urandom()} & {$urandom(), $urandom()});
      pick              = $urandom_range(2, 0);
      egress_evt[port]          = krn_egress_evt_t'($urandom());
      egress_evt[port].tx_frame = (pick == 1);
      egress_evt[port].wd_drop  = (pick == 2);
      egress_evt[port].queue_id = 4'($urandom_range(NumQueues - 1, 0));
      adm_qevt[port]            = adm_qevt_t'({$urandom(), $urandom()});
      adm_qevt[port].queue_id   = 4'($urandom_range(NumQueues - 1, 0));
      if (burst) begin
        adm_qevt[port].queue_id            = 4'(hot_queue);
        adm_qevt[port].mark[hot_port]      = 1'b1;
        adm_qevt[port].wred_drop[hot_port] = 1'b1;
        adm_qevt[port].pfc_drop[hot_port]  = 1'b1;
      end
    end
    for (int port = 0; port < NumPorts; port++) begin
      expected[port][0]  += 64'(ingress_evt[port].rx_frame);
      expected[port][1]  += 64'(ingress_evt[port].disc_bad);
      expected[port][2]  += 64'(ingress_evt[port].disc_oversize);
      expected[port][3]  += 64'(ingress_evt[port].disc_runt);
      expected[port][4]  += 64'(ingress_evt[port].disc_empty);
      expected[port][5]  += 64'(ingress_evt[port].disc_alloc);
      expected[port][6]  += 64'(ingress_evt[port].ctrl_frame);
      expected[port][7]  += 64'(adm_evt[port].admit);
      expected[port][8]  += 64'(adm_evt[port].drop_shared);
      expected[port][9]  += 64'(adm_evt[port].drop_queue);
      expected[port][10] += 64'(adm_evt[port].drop_desc);
      expected[port][11] += 64'(adm_evt[port].drop_wred);
      expected[port][12] += 64'(adm_evt[port].drop_repl);
      expected[port][13] += 64'(adm_evt[port].drop_pfc);
      expected[port][14] += 64'(adm_evt[port].ecn_mark);
      expected[port][15] += 64'(pfc_evt[port].pause_rx);
      expected[port][16] += 64'(pfc_evt[port].ctrl_drop);
      expected[port][17] += 64'(egress_evt[port].tx_frame);
      expected[port][18] += 64'(egress_evt[port].underrun);
      expected[port][19] += 64'(egress_evt[port].returned);
      expected[port][20] += 64'(egress_evt[port].wd_drop);
      if (ingress_evt[port].rx_end) begin
        expected[port][krn_csr_pkg::SlotRxBytes] += 64'(ingress_evt[port].rx_bytes);
      end
      for (int prio = 0; prio < NumPrios; prio++) begin
        expected[port][krn_csr_pkg::SlotPfcTx+prio]   += 64'(pfc_evt[port].pfc_tx[prio]);
        expected[port][krn_csr_pkg::SlotPfcRx+prio]   += 64'(pfc_evt[port].pfc_rx[prio]);
        expected[port][krn_csr_pkg::SlotWdFire+prio]  += 64'(wd_evt[port].fire[prio]);
        expected[port][krn_csr_pkg::SlotWdStorm+prio] += 64'(wd_evt[port].storm[prio]);
      end
      begin
        int unsigned queue_index;
        queue_index = egress_evt[port].queue_id;
        expected[port][krn_csr_pkg::queue_slot(krn_csr_pkg::KindTxFrames, queue_index)] +=
            64'(egress_evt[port].tx_frame);
        if (egress_evt[port].tx_frame) begin
          expected[port][krn_csr_pkg::queue_slot(krn_csr_pkg::KindTxBytes, queue_index)] +=
              64'(egress_evt[port].len);
        end
        expected[port][krn_csr_pkg::queue_slot(krn_csr_pkg::KindWdDrop, queue_index)] +=
            64'(egress_evt[port].wd_drop);
      end
      for (int source = 0; source < NumPorts; source++) begin
        int unsigned queue_index;
        queue_index = adm_qevt[source].queue_id;
        expected[port][krn_csr_pkg::queue_slot(krn_csr_pkg::KindEcnMark, queue_index)] +=
            64'(adm_qevt[source].mark[port]);
        expected[port][krn_csr_pkg::queue_slot(krn_csr_pkg::KindWredDrop, queue_index)] +=
            64'(adm_qevt[source].wred_drop[port]);
        expected[port][krn_csr_pkg::queue_slot(krn_csr_pkg::KindPfcDrop, queue_index)] +=
            64'(adm_qevt[source].pfc_drop[port]);
      end
    end
  endfunction

  // Read a 40-bit counter, low word first
  task automatic read_counter(input int unsigned port, input int unsigned slot,
                              output logic [39:0] value);
    logic [31:0] low_word;
    logic [31:0] high_word;
    logic [1:0]  resp;
    axi_read(stat_addr(port, slot_offset(slot)), low_word, resp);
    check(resp == 2'b00, $sformatf("counter read response port %0d slot %0d", port, slot));
    axi_read(stat_addr(port, slot_offset(slot) + 4), high_word, resp);
    check(resp == 2'b00 && high_word[31:8] == '0, "counter high word");
    value = {high_word[7:0], low_word};
  endtask

  // A counter read while events flow never goes back and never passes the final count.
  task automatic read_during_events();
    int unsigned port;
    int unsigned slot;
    logic [39:0] value;
    port = $urandom_range(NumPorts - 1, 0);
    slot = $urandom_range(NumSlots - 1, 0);
    if ((live_reads % 3) == 0) begin
      port = hot_port;
      slot = krn_csr_pkg::queue_slot($urandom_range(2, 0), hot_queue);
    end
    if (!slot_used(slot)) begin
      return;
    end
    read_counter(port, slot, value);
    check(value >= last_read[port][slot],
          $sformatf("counter port %0d slot %0d went back from %0d to %0d", port, slot,
                    last_read[port][slot], value));
    check(value <= 40'(expected[port][slot]),
          $sformatf("counter port %0d slot %0d read %0d ahead of the %0d events driven", port, slot,
                    value, expected[port][slot]));
    last_read[port][slot] = value;
    live_reads++;
  endtask

  // Read with no added waits, returning the cycle in which rvalid is first seen
  task automatic exact_read(input logic [CsrAddrBits-1:0] addr, output logic [31:0] data,
                            output int unsigned rvalid_cycle);
    @(negedge clk);
    check(arready, "arready before an exact read");
    araddr  = addr;
    arvalid = 1'b1;
    @(negedge clk);
    arvalid = 1'b0;
    while (!rvalid) @(negedge clk);
    rvalid_cycle = cycle;
    data         = rdata;
    rready       = 1'b1;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic check_all_counters();
    logic [39:0] value;
    int unsigned checked;
    checked = 0;
    for (int port = 0; port < NumPorts; port++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (slot_used(slot)) begin
          read_counter(port, slot, value);
          check(value == 40'(expected[port][slot]),
                $sformatf("counter port %0d slot %0d (offset %h): got %0d expected %0d", port, slot,
                          slot_offset(slot), value, 40'(expected[port][slot])));
          checked++;
        end
      end
    end
    $display("tb_csr: %0d counters checked against the model", checked);
  endtask

  initial begin
    logic [31:0] data;
    logic [1:0]  resp;
    int unsigned first_ready_cycle;
    int unsigned free_count;
    int unsigned pool_count;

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
    free_count   = $urandom_range(Cfg.num_cells, 0);
    free_cells   = CellCountBits'(free_count);
    pool_count   = $urandom_range((1 << ThreshBits) - 1, 1);
    shared_free  = ThreshBits'(pool_count);
    ingress_evt  = '0;
    adm_evt      = '0;
    pfc_evt      = '0;
    egress_evt   = '0;
    adm_qevt     = '0;
    wd_evt       = '0;
    wd_state     = '0;
    queue_depth  = '0;
    shared_use   = '0;
    headroom_use = '0;
    for (int port = 0; port < NumPorts; port++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        expected[port][slot] = 0;
      end
    end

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
    check(rdata == 32'h4B52_4E10 && rresp == 2'b00, "ID read in the first cycle");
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
    check(data == free_count, $sformatf("FREE_CELLS %0d, driven %0d", data, free_count));
    axi_read(CsrAddrBits'('h24), data, resp);
    check(data == pool_count && resp == 2'b00,
          $sformatf("SHARED_FREE %0d, driven %0d", data, pool_count));
    axi_write(CsrAddrBits'('h24), 32'h0, 4'hF, resp);
    check(resp == 2'b10, "write SLVERR at the read-only SHARED_FREE");
    shared_free = '0;
    axi_read(CsrAddrBits'('h24), data, resp);
    check(data == 0, $sformatf("SHARED_FREE %0d, driven 0", data));

    // reset values of every port register
    $display("tb_csr: reset values, %0d registers per port", u_model.specs.size());
    for (int port = 0; port < NumPorts; port++) begin
      axi_read(cfg_addr(port, 'h1A0), data, resp);
      check(data == 32'(port), $sformatf("STATION_LO reset port %0d: %h", port, data));
      axi_read(cfg_addr(port, 'h1B0), data, resp);
      check(data == (32'h1D87_2B41 ^ 32'(port)), $sformatf("LFSR_SEED reset port %0d", port));
      foreach (u_model.specs[i]) begin
        axi_read(cfg_addr(port, u_model.specs[i].offset), data, resp);
        check(resp == 2'b00 && data == u_model.specs[i].reset,
              $sformatf("%s reset port %0d: got %h expected %h", u_model.specs[i].name, port, data,
                        u_model.specs[i].reset));
      end
    end

    // settings functions and counter widths of the package
    settings_functions();
    for (int slot = 0; slot < NumSlots; slot++) begin
      int unsigned bits;
      bits = krn_csr_pkg::slot_inc_bits(slot, NumPorts);
      check(slot_used(slot) ? (64'(1) << bits) - 1 >= 64'(slot_max_step(slot)) : bits == 0,
            $sformatf("slot %0d takes %0d bits a cycle", slot, bits));
    end

    // random writes and readback, any strobes, clamps from the model, STATION_LO and LFSR_SEED too
    $display("tb_csr: random writes with byte strobes");
    for (int iteration = 0; iteration < 400; iteration++) begin
      int unsigned port;
      int unsigned pick;
      int unsigned offset;
      string       name;
      logic [31:0] value;
      logic [3:0]  strobe;
      port   = $urandom_range(NumPorts - 1, 0);
      pick   = $urandom_range(u_model.specs.size() + 1, 0);
      if (pick < u_model.specs.size()) begin
        offset = u_model.specs[pick].offset;
        name   = u_model.specs[pick].name;
      end else begin
        offset = (pick == u_model.specs.size()) ? 'h1A0 : 'h1B0;
        name   = (pick == u_model.specs.size()) ? "STATION_LO" : "LFSR_SEED";
      end
      value  = $urandom();
      strobe = (iteration % 4 == 0) ? 4'($urandom_range(15, 0)) : 4'hF;
      axi_write(cfg_addr(port, offset), value, strobe, resp);
      check(resp == 2'b00, $sformatf("write response %s", name));
      axi_read(cfg_addr(port, offset), data, resp);
      check(data == u_model.shadow[port][offset],
            $sformatf("%s port %0d: got %h expected %h", name, port, data,
                      u_model.shadow[port][offset]));
    end

    // shadowed settings change only at commit
    $display("tb_csr: shadowed settings and commit");
    axi_write(cfg_addr(CasePort1, 'h00C), 32'h0123_4012, 4'hF, resp);
    axi_write(cfg_addr(CasePort1, 'h0C0 + 4 * 3), 32'd4321, 4'hF, resp);
    axi_write(cfg_addr(CasePort1, 'h010), 32'h5, 4'hF, resp);
    axi_write(cfg_addr(CasePort1, 'h3A0), 32'd99, 4'hF, resp);
    axi_write(cfg_addr(CasePort1, 'h3A4), 32'd123, 4'hF, resp);
    repeat (3) @(posedge clk);
    check(port_cfg[CasePort1].repl_xoff == 16'(NumPorts), "repl_xoff in force before commit");
    // nothing was committed yet, so the reset values are in force
    check(port_cfg[CasePort1].prio_group[1] == 3'(LossyGroup),
          "prio_group in force before commit");
    check(port_cfg[CasePort1].queue_limit[3] == 20'hFFFFF, "queue_limit in force before commit");
    axi_write(CsrAddrBits'('h0C), 32'h1, 4'hF, resp);
    repeat (2) @(posedge clk);
    check(port_cfg[CasePort1].prio_group[1] == 3'd1 && port_cfg[CasePort1].prio_group[4] == 3'd3,
          "prio_group after commit");
    check(port_cfg[CasePort1].queue_limit[3] == 20'd4321, "queue_limit after commit");
    check(port_cfg[CasePort1].lossless == 4'h5, "lossless after commit");
    check(port_cfg[CasePort1].repl_xoff == 16'd99 && port_cfg[CasePort1].repl_full == 16'd123,
          "replication thresholds after commit");
    check(glb_cfg.global_reserve == 20'd777, "global reserve after commit");

    // directed cases of the settings RAMs and the commit engine
    strobes_and_clamps();
    group_and_alpha_codes();
    commit_beside_write();
    writes_held_by_commit();
    back_to_back_commits();
    read_during_commit();
    read_beside_write();

    // unmapped addresses
    $display("tb_csr: unmapped addresses");
    begin
      logic [31:0] addresses[14];
      addresses = '{32'h00028, 32'h00100, 32'h1001C, 32'h103FC, 32'h20200, 32'h200B0, 32'h30000,
                    32'h20868, 32'h20B00, 32'h2040C, 32'h10002, 32'h103A8,
                    (NumPorts < 16) ? 32'h10000 + 32'h1000 * NumPorts : 32'h3F000,
                    (NumPorts < 16) ? 32'h20000 + 32'h1000 * NumPorts : 32'h3FFFC};
      foreach (addresses[i]) begin
        axi_read(CsrAddrBits'(addresses[i]), data, resp);
        check(resp == 2'b10 && data == 0, $sformatf("read SLVERR at %h", addresses[i]));
        axi_write(CsrAddrBits'(addresses[i]), 32'hFFFF_FFFF, 4'hF, resp);
        check(resp == 2'b10, $sformatf("write SLVERR at %h", addresses[i]));
      end
    end
    axi_read(cfg_addr(0, 'h000), data, resp);
    check(data == u_model.shadow[0]['h000], "no effect of unmapped writes");

    // counters under random events, with reads while they flow
    $display("tb_csr: counters, %0d cycles of random events on every counter", CountCycles);
    clear_expected();
    fork
      begin
        for (int step = 0; step < CountCycles; step++) begin
          @(negedge clk);
          drive_events(step);
        end
        @(negedge clk);
        idle_events();
        events_done = 1'b1;
      end
      begin
        events_done = 1'b0;
        while (!events_done) begin
          read_during_events();
        end
      end
    join
    repeat (4) @(posedge clk);
    $display("tb_csr: counters, %0d reads during events, checking every counter", live_reads);
    check_all_counters();

    // a read counts exactly the events up to six cycles before rvalid
    $display("tb_csr: counter read boundary");
    begin
      logic [39:0] start_count;
      int unsigned event_cycles[$];
      int unsigned rvalid_cycle;
      logic [31:0] value;
      longint unsigned counted;
      read_counter(0, 3, start_count);
      fork
        begin
          for (int step = 0; step < 300; step++) begin
            @(negedge clk);
            ingress_evt[0].disc_runt = 1'b1;
            event_cycles.push_back(cycle);
          end
          @(negedge clk);
          ingress_evt[0].disc_runt = 1'b0;
        end
        begin
          repeat (20) @(negedge clk);
          for (int read_index = 0; read_index < 12; read_index++) begin
            exact_read(stat_addr(0, 8 * 3), value, rvalid_cycle);
            counted = 0;
            foreach (event_cycles[i]) begin
              if (event_cycles[i] + 6 <= rvalid_cycle) counted++;
            end
            check(value == 32'(64'(start_count) + counted),
                  $sformatf("DISC_RUNT read with rvalid in cycle %0d: got %0d expected %0d",
                            rvalid_cycle, value, 64'(start_count) + counted));
            repeat (read_index % 4) @(negedge clk);
          end
        end
      join
      expected[0][3] += 300;
    end

    // a queue byte count read also counts exactly the events up to six cycles before rvalid
    $display("tb_csr: queue counter read boundary");
    begin
      int unsigned boundary_slot;
      logic [39:0] start_count;
      int unsigned event_cycles[$];
      int unsigned event_bytes[$];
      int unsigned rvalid_cycle;
      logic [31:0] value;
      longint unsigned counted;
      longint unsigned other_bytes;
      boundary_slot = krn_csr_pkg::queue_slot(krn_csr_pkg::KindTxBytes, 7);
      read_counter(CasePort1, boundary_slot, start_count);
      other_bytes = 0;
      fork
        begin
          for (int step = 0; step < 300; step++) begin
            @(negedge clk);
            egress_evt[CasePort1].tx_frame = 1'b1;
            egress_evt[CasePort1].queue_id = (step % 7 < 4) ? 4'd7 : 4'd2;
            egress_evt[CasePort1].len      = 14'(64 + step);
            if (egress_evt[CasePort1].queue_id == 4'd7) begin
              event_cycles.push_back(cycle);
              event_bytes.push_back(64 + step);
            end else begin
              other_bytes += 64'(64 + step);
            end
          end
          @(negedge clk);
          idle_events();
        end
        begin
          repeat (20) @(negedge clk);
          for (int read_index = 0; read_index < 12; read_index++) begin
            exact_read(stat_addr(CasePort1, slot_offset(boundary_slot)), value, rvalid_cycle);
            counted = 0;
            foreach (event_cycles[i]) begin
              if (event_cycles[i] + 6 <= rvalid_cycle) counted += 64'(event_bytes[i]);
            end
            check(value == 32'(64'(start_count) + counted),
                  $sformatf("TX_BYTES read with rvalid in cycle %0d: got %0d expected %0d",
                            rvalid_cycle, value, 64'(start_count) + counted));
            repeat (read_index % 4) @(negedge clk);
          end
        end
      join
      foreach (event_bytes[i]) begin
        expected[CasePort1][boundary_slot] += 64'(event_bytes[i]);
      end
      expected[CasePort1][17] += 300;
      expected[CasePort1][krn_csr_pkg::queue_slot(krn_csr_pkg::KindTxFrames, 7)] +=
          64'(event_cycles.size());
      expected[CasePort1][krn_csr_pkg::queue_slot(krn_csr_pkg::KindTxFrames, 2)] +=
          64'(300 - event_cycles.size());
      expected[CasePort1][krn_csr_pkg::queue_slot(krn_csr_pkg::KindTxBytes, 2)] += other_bytes;
    end

    // carry into the high word
    $display("tb_csr: counters, %0d cycles of full byte counts into the high word", HighCycles);
    @(negedge clk);
    ingress_evt[0].rx_end   = 1'b1;
    ingress_evt[0].rx_bytes = '1;
    egress_evt[0].tx_frame  = 1'b1;
    egress_evt[0].queue_id  = 4'd5;
    egress_evt[0].len       = '1;
    repeat (HighCycles) @(negedge clk);
    idle_events();
    expected[0][krn_csr_pkg::SlotRxBytes] += 64'(HighCycles) * 16383;
    expected[0][17] += 64'(HighCycles);
    expected[0][krn_csr_pkg::queue_slot(krn_csr_pkg::KindTxFrames, 5)] += 64'(HighCycles);
    expected[0][krn_csr_pkg::queue_slot(krn_csr_pkg::KindTxBytes, 5)] += 64'(HighCycles) * 16383;
    repeat (4) @(posedge clk);
    check(expected[0][krn_csr_pkg::SlotRxBytes] >= 64'h1_0000_0000, "high word reached");
    check_all_counters();

    // watermarks follow the peak and restart on a write
    $display("tb_csr: watermarks");
    for (int value = 0; value < 50; value++) begin
      @(negedge clk);
      queue_depth[CasePort2][5]  = 20'(value * 7);
      headroom_use[CasePort3][1] = 20'(value * 3);
    end
    @(negedge clk);
    queue_depth[CasePort2][5]  = 20'd10;
    headroom_use[CasePort3][1] = 20'd4;
    repeat (2) @(posedge clk);
    axi_read(stat_addr(CasePort2, 'h480 + 4 * 5), data, resp);
    check(data == 49 * 7, $sformatf("QUEUE_PEAK %0d", data));
    axi_read(stat_addr(CasePort2, 'h440 + 4 * 5), data, resp);
    check(data == 10, "QUEUE_DEPTH");
    axi_read(stat_addr(CasePort3, 'h520 + 4 * 1), data, resp);
    check(data == 49 * 3, "HEADROOM_PEAK");
    axi_write(stat_addr(CasePort2, 'h480 + 4 * 5), 32'h0, 4'hF, resp);
    axi_read(stat_addr(CasePort2, 'h480 + 4 * 5), data, resp);
    check(data == 10, $sformatf("QUEUE_PEAK after clear %0d", data));

    // Restart HEADROOM_PEAK at zero use, because a one-port build runs the next case on this port.
    headroom_use[CasePort3][1] = '0;
    repeat (2) @(posedge clk);
    axi_write(stat_addr(CasePort3, 'h520 + 4 * 1), 32'h0, 4'hF, resp);
    axi_read(stat_addr(CasePort3, 'h520 + 4 * 1), data, resp);
    check(data == 0, $sformatf("HEADROOM_PEAK after clear at zero use %0d", data));

    // a cleared watermark restarts alone
    $display("tb_csr: watermark clears per group");
    for (int value = 0; value < 20; value++) begin
      @(negedge clk);
      for (int group = 0; group < 5; group++) begin
        shared_use[CasePort1][group] = 20'(value * (group + 1));
      end
      for (int group = 0; group < 4; group++) headroom_use[0][group] = 20'(value * (group + 2));
    end
    @(negedge clk);
    shared_use[CasePort1] = '0;
    headroom_use[0]       = '0;
    repeat (2) @(posedge clk);
    axi_write(stat_addr(CasePort1, 'h4E0 + 4 * 2), 32'h0, 4'hF, resp);
    axi_write(stat_addr(0, 'h520 + 4 * 3), 32'h0, 4'hF, resp);
    for (int group = 0; group < 5; group++) begin
      axi_read(stat_addr(CasePort1, 'h4E0 + 4 * group), data, resp);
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
    axi_read(CsrAddrBits'('h14), data, resp);
    check(data == 32'hF, $sformatf("IRQ_STATUS after the random events %h", data));
    axi_write(CsrAddrBits'('h14), 32'hF, 4'hF, resp);
    axi_read(CsrAddrBits'('h14), data, resp);
    check(data == 32'h0, $sformatf("IRQ_STATUS after clearing every cause %h", data));
    axi_write(CsrAddrBits'('h18), 32'h1, 4'hF, resp);
    @(negedge clk);
    adm_evt[CasePort1].drop_pfc = 1'b1;
    @(negedge clk);
    adm_evt[CasePort1].drop_pfc = 1'b0;
    repeat (3) @(posedge clk);
    check(irq, "irq after PFC drop");
    axi_read(CsrAddrBits'('h14), data, resp);
    check(data == 32'h1, "IRQ_STATUS");
    expected[CasePort1][13] += 1;
    axi_read(stat_addr(CasePort1, 8 * 13), data, resp);
    check(data == 32'(expected[CasePort1][13]), "DROP_PFC counter");
    axi_write(CsrAddrBits'('h14), 32'h1, 4'hF, resp);
    repeat (3) @(posedge clk);
    check(!irq, "irq after clear");

    // watchdog state, events and interrupts
    $display("tb_csr: watchdog status and events");
    axi_write(CsrAddrBits'('h14), 32'hF, 4'hF, resp);
    axi_write(CsrAddrBits'('h18), 32'hC, 4'hF, resp);
    wd_state[CasePort2].draining = 8'h21;
    wd_state[CasePort2].storm    = 8'h84;
    axi_read(stat_addr(CasePort2, 'h404), data, resp);
    check(resp == 2'b00 && data == 32'h0000_8421, $sformatf("WD_STATE %h", data));
    axi_read(stat_addr(CasePort2, 'h408), data, resp);
    check(data == 32'hFFFF, $sformatf("WD_EVENTS after the random events %h", data));
    axi_write(stat_addr(CasePort2, 'h408), 32'hFFFF, 4'h3, resp);
    axi_read(stat_addr(CasePort2, 'h408), data, resp);
    check(data == 32'h0, $sformatf("WD_EVENTS after clearing %h", data));
    check(!irq, "irq before watchdog events");
    @(negedge clk);
    wd_evt[CasePort2].fire = 8'h10;
    @(negedge clk);
    wd_evt[CasePort2].fire  = 8'h00;
    wd_evt[CasePort2].storm = 8'h02;
    @(negedge clk);
    wd_evt[CasePort2].storm = 8'h00;
    repeat (3) @(posedge clk);
    check(irq, "irq after watchdog events");
    axi_read(CsrAddrBits'('h14), data, resp);
    check(data == 32'hC, $sformatf("IRQ_STATUS after watchdog events %h", data));
    axi_read(stat_addr(CasePort2, 'h408), data, resp);
    check(data == 32'h0000_0210, $sformatf("WD_EVENTS %h", data));
    axi_write(stat_addr(CasePort2, 'h408), 32'h0000_0010, 4'h1, resp);
    check(resp == 2'b00, "WD_EVENTS write response");
    axi_read(stat_addr(CasePort2, 'h408), data, resp);
    check(data == 32'h0000_0200, $sformatf("WD_EVENTS after clearing the fire %h", data));
    axi_write(stat_addr(CasePort2, 'h408), 32'h0000_0200, 4'h1, resp);
    axi_read(stat_addr(CasePort2, 'h408), data, resp);
    check(data == 32'h0000_0200, "WD_EVENTS kept under a strobe of the other byte");
    axi_write(stat_addr(CasePort2, 'h408), 32'h0000_0200, 4'h2, resp);
    axi_read(stat_addr(CasePort2, 'h408), data, resp);
    check(data == 32'h0, "WD_EVENTS after clearing the storm");
    expected[CasePort2][krn_csr_pkg::SlotWdFire+4]  += 1;
    expected[CasePort2][krn_csr_pkg::SlotWdStorm+1] += 1;
    axi_write(CsrAddrBits'('h14), 32'hC, 4'hF, resp);
    repeat (3) @(posedge clk);
    check(!irq, "irq after clearing the watchdog causes");
    wd_state = '0;
    check_all_counters();

    // cases that reset the block
    reset_in_commit();
    first_cycle_after_reset();
    commit_in_first_cycle();
    reads_beside_first_write();
    reset_in_write();
    plain_bytes_after_reset();

    $display("tb_csr: the model checked %0d writes (%0d commits), %0d reads (%0d waited for a settings RAM) and the settings in force in %0d cycles",
             u_model.writes_checked, u_model.commits_checked, u_model.reads_checked,
             u_model.waited_reads, u_model.cycles_checked);
    errors += u_model.errors;
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
