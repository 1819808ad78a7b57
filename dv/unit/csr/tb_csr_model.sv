// Cycle model of the register interface

module tb_csr_model
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgBuild
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic            [ CsrAddrBits-1:0]            awaddr,
    input logic                                          awvalid,
    input logic                                          awready,
    input logic            [             31:0]           wdata,
    input logic            [              3:0]           wstrb,
    input logic                                          wvalid,
    input logic                                          wready,
    input logic            [              1:0]           bresp,
    input logic                                          bvalid,
    input logic                                          bready,
    input logic            [ CsrAddrBits-1:0]            araddr,
    input logic                                          arvalid,
    input logic                                          arready,
    input logic            [             31:0]           rdata,
    input logic            [              1:0]           rresp,
    input logic                                          rvalid,
    input logic                                          rready,
    input krn_port_cfg_t   [Cfg.num_ports-1:0]           port_cfg,
    input krn_glb_cfg_t                                  glb_cfg,
    input logic            [   QueueBits-1:0]            wred_queue,
    input krn_wred_curve_t [Cfg.num_ports-1:0]           wred_curve,
    input logic                                          seed_load,
    input logic            [Cfg.num_ports-1:0][31:0]     seed
);

  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned InitCycles = 256;
  localparam int unsigned WriteDelay = 3;
  localparam int unsigned CommitDelay = 86;
  localparam int unsigned ReadDelay = 6;
  localparam int unsigned MaxErrors = 20;
  localparam logic [19:0] ReserveReset = 20'(NumPorts * 145 + 10 * Cfg.num_banks);

  int unsigned errors;

  function automatic void fail(string what);
    errors++;
    $display("FAIL (model): %s", what);
    if (errors >= MaxErrors) begin
      $fatal(1, "FAIL: too many model errors");
    end
  endfunction

  // Port setting registers
  typedef struct {
    int unsigned offset;
    logic [31:0] mask;
    logic [31:0] reset;
    bit          shadowed;
    string       name;
  } reg_spec_t;

  reg_spec_t specs[$];
  int        spec_index[int unsigned];

  function automatic void add_spec(int unsigned offset, logic [31:0] mask, logic [31:0] reset,
                                   bit shadowed, string name);
    reg_spec_t spec;
    spec.offset   = offset;
    spec.mask     = mask;
    spec.reset    = reset;
    spec.shadowed = shadowed;
    spec.name     = name;
    spec_index[offset] = specs.size();
    specs.push_back(spec);
  endfunction

  // STATION_LO and LFSR_SEED reset to per-port values and are kept out of the table.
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
    add_spec('h39C, 32'hFFFF_FFFF, 32'h0, 0, "WD_STORM");
    add_spec('h3A0, 32'h0000_FFFF, 32'(NumPorts), 1, "REPL_XOFF");
    add_spec('h3A4, 32'h0000_FFFF, 32'(2 * NumPorts), 1, "REPL_FULL");
  endfunction

  function automatic bit setting_known(int unsigned offset);
    return spec_index.exists(offset) || offset == 'h1A0 || offset == 'h1B0;
  endfunction

  function automatic logic [31:0] setting_mask(int unsigned offset);
    if (offset == 'h1A0 || offset == 'h1B0) return 32'hFFFF_FFFF;
    return specs[spec_index[offset]].mask;
  endfunction

  function automatic bit setting_shadowed(int unsigned offset);
    if (offset == 'h1A0 || offset == 'h1B0) return 0;
    return specs[spec_index[offset]].shadowed;
  endfunction

  function automatic logic [31:0] setting_reset(int unsigned port, int unsigned offset);
    if (offset == 'h1A0) return 32'(port);
    if (offset == 'h1B0) return 32'h1D87_2B41 ^ 32'(port);
    return specs[spec_index[offset]].reset;
  endfunction

  // Register values of the settings RAM (shadow copies and values of the others) and those in force
  typedef logic [31:0] image_t[int unsigned];

  image_t      shadow [NumPorts];
  image_t      live [NumPorts];
  logic [19:0] reserve_shadow;
  logic [19:0] reserve_live;
  logic [ 3:0] irq_enable;
  bit          cfg_dirty;

  // Reset value of every register of a port
  function automatic image_t reset_image(int unsigned port);
    image_t image;
    foreach (specs[i]) image[specs[i].offset] = specs[i].reset;
    image['h1A0] = setting_reset(port, 'h1A0);
    image['h1B0] = setting_reset(port, 'h1B0);
    return image;
  endfunction

  function automatic void reset_registers();
    for (int port = 0; port < NumPorts; port++) begin
      shadow[port] = reset_image(port);
      live[port]   = reset_image(port);
    end
    reserve_shadow = ReserveReset;
    reserve_live   = ReserveReset;
    irq_enable     = '0;
    cfg_dirty      = 1;
  endfunction

  // Merge the written bytes, clamp the group and alpha codes on the whole nibble, then cut
  function automatic logic [31:0] merged_value(int unsigned offset, logic [31:0] old_value,
                                               logic [31:0] data, logic [3:0] strobe);
    logic [31:0] value;
    value = old_value;
    for (int b = 0; b < 4; b++) begin
      if (strobe[b]) value[8*b+:8] = data[8*b+:8];
    end
    if (offset == 'h00C) begin
      for (int i = 0; i < 8; i++) begin
        if (value[4*i+:4] > 4) value[4*i+:4] = 4'd4;
      end
    end
    if (offset >= 'h080 && offset < 'h094 && value[7:4] > 9) value[7:4] = 4'd9;
    value &= setting_mask(offset);
    return value;
  endfunction

  // Settings in force
  function automatic krn_port_cfg_t expected_cfg(int unsigned port);
    return image_cfg(live[port]);
  endfunction

  // Settings held by a register image, field by field from the register tables
  function automatic krn_port_cfg_t image_cfg(image_t regs);
    krn_port_cfg_t cfg;
    cfg = '0;
    cfg.trust_dscp   = regs['h000][0];
    cfg.default_prio = regs['h000][6:4];
    for (int i = 0; i < 8; i++) begin
      cfg.pcp_prio[i]    = regs['h004][4*i+:3];
      cfg.tc_mc_queue[i] = regs['h008][4*i+:2];
      cfg.prio_group[i]  = regs['h00C][4*i+:3];
    end
    for (int n = 0; n < 8; n++) begin
      for (int i = 0; i < 8; i++) cfg.dscp_prio[8*n+i] = regs['h020+4*n][4*i+:3];
    end
    cfg.lossless     = regs['h010][3:0];
    cfg.desc_reserve = regs['h014][19:0];
    for (int g = 0; g < 5; g++) begin
      cfg.min_reserve[g]  = regs['h040+4*g][19:0];
      cfg.shared_limit[g] = regs['h060+4*g][19:0];
      cfg.dynamic[g]      = regs['h080+4*g][0];
      cfg.alpha_code[g]   = regs['h080+4*g][7:4];
    end
    for (int g = 0; g < 4; g++) begin
      cfg.headroom[g]   = regs['h0A0+4*g][19:0];
      cfg.hysteresis[g] = regs['h0B0+4*g][19:0];
    end
    for (int q = 0; q < 13; q++) begin
      cfg.queue_limit[q]  = regs['h0C0+4*q][19:0];
      cfg.quantum[q]      = regs['h100+4*q][15:0];
      cfg.queue_prios[q]  = regs['h140+4*q][7:0];
      cfg.shaper_en[q]    = regs['h300+4*q][31];
      cfg.shaper_rate[q]  = regs['h300+4*q][15:0];
      cfg.shaper_burst[q] = regs['h340+4*q][19:0];
    end
    cfg.wred_en           = regs['h1C0][12:0];
    cfg.strict            = regs['h180][12:0];
    cfg.port_shaper_en    = regs['h380][31];
    cfg.port_shaper_rate  = regs['h380][15:0];
    cfg.port_shaper_burst = regs['h384][19:0];
    cfg.pfc_rx_en         = regs['h190][0];
    cfg.pfc_tx_en         = regs['h190][1];
    cfg.link_pause        = regs['h190][2];
    cfg.quanta_inc        = regs['h194][19:0];
    cfg.pause_time        = regs['h198][15:0];
    cfg.refresh           = regs['h19C][15:0];
    cfg.station           = {regs['h1A4][15:0], regs['h1A0]};
    cfg.wd_en             = regs['h390][0];
    cfg.wd_detect         = regs['h394][23:0];
    cfg.wd_restore        = regs['h398][23:0];
    cfg.wd_storm_window   = regs['h39C][23:0];
    cfg.wd_storm_share    = regs['h39C][31:24];
    cfg.repl_xoff         = regs['h3A0][15:0];
    cfg.repl_full         = regs['h3A4][15:0];
    return cfg;
  endfunction

  function automatic krn_wred_curve_t expected_curve(int unsigned port, int unsigned queue_index);
    krn_wred_curve_t curve;
    curve.min      = live[port]['h200+4*queue_index][19:0];
    curve.max      = live[port]['h240+4*queue_index][19:0];
    curve.mantissa = live[port]['h280+4*queue_index][15:0];
    curve.shift    = live[port]['h280+4*queue_index][20:16];
    return curve;
  endfunction

  // Handshakes and transactions
  typedef struct {
    logic [CsrAddrBits-1:0] addr;
    int unsigned            cycle;
  } addr_beat_t;

  typedef struct {
    logic [31:0] data;
    logic [3:0]  strobe;
    int unsigned cycle;
  } data_beat_t;

  typedef struct {
    bit          valid;
    bit          taken;
    int unsigned taken_cycle;
    int unsigned response_cycle;
    logic [1:0]  resp;
    bit          commit;
    bit          setting;
    int unsigned port;
    int unsigned offset;
    logic [31:0] data;
    logic [3:0]  strobe;
    logic [CsrAddrBits-1:0] addr;
  } write_t;

  typedef struct {
    logic [CsrAddrBits-1:0] addr;
    int unsigned            ar_cycle;
    bit                     setting;
    bit                     ram_read;
    int unsigned            port;
    int unsigned            offset;
    int unsigned            response_cycle;
    bit                     data_known;
    logic [31:0]            data;
    logic [1:0]             resp;
  } read_t;

  addr_beat_t  aw_queue[$];
  data_beat_t  w_queue[$];
  write_t      current;
  int unsigned last_b_cycle;
  read_t       reads[$];
  int unsigned since_reset;

  // The last commit and the recent writes to each port, for the RAM busy rule
  bit          commit_seen;
  int unsigned commit_taken;
  int unsigned port_write_taken[NumPorts];
  bit          port_write_seen[NumPorts];

  // Counts shown at the end of the test
  int unsigned writes_checked;
  int unsigned reads_checked;
  int unsigned commits_checked;
  int unsigned cycles_checked;
  int unsigned waited_reads;

  function automatic bit port_busy(int unsigned port, int unsigned cycle);
    if (cycle <= InitCycles) return 1;
    if (commit_seen && cycle >= commit_taken + 3 && cycle <= commit_taken + 84) return 1;
    if (port_write_seen[port] && (cycle == port_write_taken[port] + 1 ||
                                  cycle == port_write_taken[port] + 2)) begin
      return 1;
    end
    return 0;
  endfunction

  // Decode a write once its address and data are known
  function automatic void decode_write(ref write_t write);
    logic [1:0]  region;
    int unsigned port;
    int unsigned offset;
    region        = write.addr[17:16];
    port          = write.addr[15:12];
    offset        = write.addr[11:0];
    write.setting = 0;
    write.commit  = 0;
    write.resp    = 2'b10;
    if (write.addr[1:0] != 0) return;
    if (region == 2'd0) begin
      if (write.addr[15:0] == 16'h000C) begin
        write.resp   = 2'b00;
        write.commit = write.strobe[0] && write.data[0];
      end else if (write.addr[15:0] == 16'h0010 || write.addr[15:0] == 16'h0014 ||
                   write.addr[15:0] == 16'h0018) begin
        write.resp = 2'b00;
      end
    end else if (region == 2'd1 && port < NumPorts && setting_known(offset)) begin
      write.resp    = 2'b00;
      write.setting = 1;
      write.port    = port;
      write.offset  = offset;
    end else if (region == 2'd2 && port < NumPorts) begin
      if ((offset >= 'h480 && offset < 'h480 + 4 * 13) || (offset >= 'h4E0 && offset < 'h4F4) ||
          (offset >= 'h520 && offset < 'h530) || offset == 'h408) begin
        write.resp = 2'b00;
      end
    end
  endfunction

  // Whether a write waits for the settings RAMs
  function automatic bit waits_for_init(write_t write);
    return (write.addr[17:16] == 2'd1) ||
        (write.addr[17:16] == 2'd0 && write.addr[15:0] == 16'h000C);
  endfunction

  // Take a write's effect in the cycle it is in force
  function automatic void apply_write(write_t write);
    if (write.setting) begin
      logic [31:0] value;
      value = merged_value(write.offset, shadow[write.port][write.offset], write.data,
                           write.strobe);
      shadow[write.port][write.offset] = value;
      if (!setting_shadowed(write.offset)) begin
        live[write.port][write.offset] = value;
        cfg_dirty = 1;
      end
    end else if (write.addr[17:16] == 2'd0 && write.addr[15:0] == 16'h0010) begin
      logic [23:0] value;
      value = 24'(reserve_shadow);
      for (int b = 0; b < 3; b++) begin
        if (write.strobe[b]) value[8*b+:8] = write.data[8*b+:8];
      end
      reserve_shadow = value[19:0];
    end else if (write.addr[17:16] == 2'd0 && write.addr[15:0] == 16'h0018) begin
      if (write.strobe[0]) irq_enable = write.data[3:0];
    end
  endfunction

  function automatic void apply_commit();
    for (int port = 0; port < NumPorts; port++) begin
      foreach (specs[i]) begin
        if (specs[i].shadowed) live[port][specs[i].offset] = shadow[port][specs[i].offset];
      end
    end
    reserve_live = reserve_shadow;
    cfg_dirty    = 1;
  endfunction

  // Start a read at its AR handshake
  function automatic void start_read(logic [CsrAddrBits-1:0] addr, int unsigned cycle);
    read_t       read;
    int unsigned port;
    int unsigned offset;
    read.addr           = addr;
    read.ar_cycle       = cycle;
    read.setting        = 0;
    read.ram_read       = 0;
    read.data_known     = 0;
    read.data           = '0;
    read.resp           = 2'b00;
    read.response_cycle = cycle + ReadDelay;
    port                = addr[15:12];
    offset              = addr[11:0];
    if (addr[17:16] == 2'd1) begin
      if (addr[1:0] == 0 && port < NumPorts && setting_known(offset)) begin
        read.setting = 1;
        read.port    = port;
        read.offset  = offset;
      end else begin
        read.resp       = 2'b10;
        read.data_known = 1;
      end
    end else if (addr[17:16] == 2'd0 && addr[15:0] == 16'h0000) begin
      read.data       = 32'h4B52_4E10;
      read.data_known = 1;
    end
    reads.push_back(read);
  endfunction

  // Follow one clock edge, with the handshakes of the cycle that ends here, then its checks
  krn_port_cfg_t cfg_cache[NumPorts];

  initial begin
    errors          = 0;
    writes_checked  = 0;
    reads_checked   = 0;
    commits_checked = 0;
    cycles_checked  = 0;
    waited_reads    = 0;
    build_specs();
    reset_registers();
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      since_reset = 0;
      aw_queue.delete();
      w_queue.delete();
      reads.delete();
      current.valid = 0;
      last_b_cycle = 0;
      commit_seen  = 0;
      foreach (port_write_seen[port]) port_write_seen[port] = 0;
      reset_registers();
    end else begin
      int unsigned cycle;
      since_reset++;
      cycle = since_reset;

      // settings in force in this cycle
      if (current.valid && current.taken) begin
        if (!current.commit && cycle == current.taken_cycle + WriteDelay) begin
          apply_write(current);
        end
        if (current.commit && cycle == current.taken_cycle + CommitDelay) begin
          apply_commit();
        end
      end
      if (cfg_dirty) begin
        for (int port = 0; port < NumPorts; port++) cfg_cache[port] = expected_cfg(port);
        cfg_dirty = 0;
      end
      for (int port = 0; port < NumPorts; port++) begin
        if (port_cfg[port] !== cfg_cache[port]) begin
          fail($sformatf("cycle %0d: settings in force of port %0d differ from the model", cycle,
                         port));
          for (int i = 0; i < $bits(krn_port_cfg_t); i++) begin
            if (port_cfg[port][i] !== cfg_cache[port][i]) begin
              $display("  first differing bit %0d: %b, model %b", i, port_cfg[port][i],
                       cfg_cache[port][i]);
              break;
            end
          end
        end
        if (wred_curve[port] !== expected_curve(port, wred_queue)) begin
          fail($sformatf("cycle %0d: curve of port %0d queue %0d is %h, model %h", cycle, port,
                         wred_queue, wred_curve[port], expected_curve(port, wred_queue)));
        end
      end
      if (glb_cfg.global_reserve !== reserve_live) begin
        fail($sformatf("cycle %0d: GLOBAL_RESERVE in force %0d, model %0d", cycle,
                       glb_cfg.global_reserve, reserve_live));
      end
      if (wred_queue !== QueueBits'((cycle - 1) % NumQueues)) begin
        fail($sformatf("cycle %0d: wred_queue %0d, expected %0d", cycle, wred_queue,
                       (cycle - 1) % NumQueues));
      end
      begin
        bit load_due;
        load_due = current.valid && current.taken && current.commit &&
            (cycle == current.taken_cycle + CommitDelay - 1);
        if (seed_load !== load_due) begin
          fail($sformatf("cycle %0d: seed_load %b, expected %b", cycle, seed_load, load_due));
        end
        if (load_due) begin
          for (int port = 0; port < NumPorts; port++) begin
            if (seed[port] !== shadow[port]['h1B0]) begin
              fail($sformatf("cycle %0d: seed of port %0d %h, LFSR_SEED %h", cycle, port,
                             seed[port], shadow[port]['h1B0]));
            end
          end
        end
      end
      cycles_checked++;

      // write response of this cycle
      begin
        bit bvalid_due;
        bvalid_due = current.valid && current.taken && cycle >= current.response_cycle;
        if (bvalid !== bvalid_due) begin
          fail($sformatf("cycle %0d: bvalid %b, expected %b (write to %h taken in %0d)", cycle,
                         bvalid, bvalid_due, current.addr, current.taken_cycle));
        end else if (bvalid && bresp !== current.resp) begin
          fail($sformatf("cycle %0d: bresp %0d for %h, expected %0d", cycle, bresp, current.addr,
                         current.resp));
        end
        if (bvalid && bready && bvalid_due) begin
          writes_checked++;
          if (current.commit) commits_checked++;
          current.valid = 0;
          last_b_cycle  = cycle;
        end
      end

      // address and data handshakes
      if (awvalid && awready) begin
        addr_beat_t beat;
        beat.addr  = awaddr;
        beat.cycle = cycle;
        aw_queue.push_back(beat);
      end
      if (wvalid && wready) begin
        data_beat_t beat;
        beat.data   = wdata;
        beat.strobe = wstrb;
        beat.cycle  = cycle;
        w_queue.push_back(beat);
      end

      // reads of a settings RAM in this cycle, before a write taken here can make a port busy
      foreach (reads[i]) begin
        if (reads[i].setting && !reads[i].ram_read && cycle >= reads[i].ar_cycle + 2 &&
            !port_busy(reads[i].port, cycle)) begin
          reads[i].ram_read       = 1;
          reads[i].data           = shadow[reads[i].port][reads[i].offset];
          reads[i].data_known     = 1;
          reads[i].response_cycle = cycle + 4;
          if (cycle > reads[i].ar_cycle + 2) waited_reads++;
        end
        if (!reads[i].setting && reads[i].addr[17:0] == 18'h00010 &&
            cycle == reads[i].ar_cycle + 2) begin
          reads[i].data       = 32'(reserve_shadow);
          reads[i].data_known = 1;
        end
        if (!reads[i].setting && reads[i].addr[17:0] == 18'h00018 &&
            cycle == reads[i].ar_cycle + 2) begin
          reads[i].data       = 32'(irq_enable);
          reads[i].data_known = 1;
        end
      end
      // take the next write
      if (!current.valid && aw_queue.size() > 0 && w_queue.size() > 0) begin
        current.valid  = 1;
        current.taken  = 0;
        current.addr   = aw_queue[0].addr;
        current.data   = w_queue[0].data;
        current.strobe = w_queue[0].strobe;
        current.taken_cycle = aw_queue[0].cycle;
        if (w_queue[0].cycle > current.taken_cycle) current.taken_cycle = w_queue[0].cycle;
        if (last_b_cycle > current.taken_cycle) current.taken_cycle = last_b_cycle;
        void'(aw_queue.pop_front());
        void'(w_queue.pop_front());
        decode_write(current);
        if (waits_for_init(current) && current.taken_cycle < InitCycles) begin
          current.taken_cycle = InitCycles;
        end
      end
      if (current.valid && !current.taken && current.taken_cycle <= cycle) begin
        current.taken = 1;
        current.response_cycle = current.taken_cycle +
            (current.commit ? CommitDelay : WriteDelay);
        if (current.commit) begin
          commit_seen  = 1;
          commit_taken = current.taken_cycle;
        end
        if (current.setting) begin
          port_write_seen[current.port]  = 1;
          port_write_taken[current.port] = current.taken_cycle;
        end
      end

      if (reads.size() > 0) begin
        bit rvalid_due;
        rvalid_due = (!reads[0].setting || reads[0].ram_read) &&
            cycle >= reads[0].response_cycle;
        if (rvalid !== rvalid_due) begin
          fail($sformatf("cycle %0d: rvalid %b, expected %b (read of %h with AR in %0d)", cycle,
                         rvalid, rvalid_due, reads[0].addr, reads[0].ar_cycle));
        end else if (rvalid && rready) begin
          if (reads[0].data_known && (rdata !== reads[0].data || rresp !== reads[0].resp)) begin
            fail($sformatf("cycle %0d: read of %h with AR in %0d gave %h/%0d, expected %h/%0d",
                           cycle, reads[0].addr, reads[0].ar_cycle, rdata, rresp,
                           reads[0].data, reads[0].resp));
          end
          reads_checked++;
          void'(reads.pop_front());
        end
      end else if (rvalid !== 1'b0) begin
        fail($sformatf("cycle %0d: rvalid with no read outstanding", cycle));
      end
      if (arvalid && arready) begin
        start_read(araddr, cycle);
      end
    end
  end

endmodule
