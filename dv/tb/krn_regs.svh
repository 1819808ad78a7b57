// Register map

typedef struct {
  int unsigned addr;
  logic [31:0] data;
} krn_reg_write_t;

class krn_regs;
  // global
  static int unsigned Id = 'h000;
  static int unsigned Build = 'h004;
  static int unsigned Status = 'h008;
  static int unsigned Commit = 'h00C;
  static int unsigned GlobalReserve = 'h010;
  static int unsigned IrqStatus = 'h014;
  static int unsigned IrqEnable = 'h018;
  static int unsigned FreeCells = 'h01C;
  static int unsigned Snapshot = 'h020;
  static int unsigned SharedFree = 'h024;

  // port settings
  static int unsigned Class = 'h000;
  static int unsigned PcpMap = 'h004;
  static int unsigned TcMcq = 'h008;
  static int unsigned PrioGroup = 'h00C;
  static int unsigned Lossless = 'h010;
  static int unsigned DescReserve = 'h014;
  static int unsigned DscpMap = 'h020;
  static int unsigned MinReserve = 'h040;
  static int unsigned SharedLimit = 'h060;
  static int unsigned GroupCtrl = 'h080;
  static int unsigned Headroom = 'h0A0;
  static int unsigned Hysteresis = 'h0B0;
  static int unsigned QueueLimit = 'h0C0;
  static int unsigned Quantum = 'h100;
  static int unsigned QueuePrios = 'h140;
  static int unsigned Strict = 'h180;
  static int unsigned PfcCtrl = 'h190;
  static int unsigned QuantaInc = 'h194;
  static int unsigned PauseTime = 'h198;
  static int unsigned Refresh = 'h19C;
  static int unsigned StationLo = 'h1A0;
  static int unsigned StationHi = 'h1A4;
  static int unsigned LfsrSeed = 'h1B0;
  static int unsigned WredEn = 'h1C0;
  static int unsigned WredMin = 'h200;
  static int unsigned WredMax = 'h240;
  static int unsigned WredSlope = 'h280;
  static int unsigned ShaperRate = 'h300;
  static int unsigned ShaperBurst = 'h340;
  static int unsigned PortShaper = 'h380;
  static int unsigned PortShaperBurst = 'h384;
  static int unsigned WdCtrl = 'h390;
  static int unsigned WdDetect = 'h394;
  static int unsigned WdRestore = 'h398;
  static int unsigned WdStorm = 'h39C;
  static int unsigned ReplXoff = 'h3A0;
  static int unsigned ReplFull = 'h3A4;

  // port status
  static int unsigned PfcState = 'h400;
  static int unsigned WdState = 'h404;
  static int unsigned WdEvents = 'h408;
  static int unsigned QueueDepth = 'h440;
  static int unsigned QueuePeak = 'h480;
  static int unsigned SharedUse = 'h4C0;
  static int unsigned SharedPeak = 'h4E0;
  static int unsigned HeadroomUse = 'h500;
  static int unsigned HeadroomPeak = 'h520;

  // counter numbers
  static int unsigned CntRxFrames = 0;
  static int unsigned CntDiscBad = 1;
  static int unsigned CntDiscOversize = 2;
  static int unsigned CntDiscRunt = 3;
  static int unsigned CntDiscEmpty = 4;
  static int unsigned CntDiscAlloc = 5;
  static int unsigned CntCtrlFrames = 6;
  static int unsigned CntAdmit = 7;
  static int unsigned CntDropShared = 8;
  static int unsigned CntDropQueue = 9;
  static int unsigned CntDropDesc = 10;
  static int unsigned CntDropPfc = 13;
  static int unsigned CntPauseRx = 15;
  static int unsigned CntCtrlDrop = 16;
  static int unsigned CntTxFrames = 17;
  static int unsigned CntUnderrun = 18;
  static int unsigned CntReturned = 19;
  static int unsigned CntDropWred = 11;
  static int unsigned CntDropRepl = 12;
  static int unsigned CntEcnMark = 14;
  static int unsigned CntWdDrop = 20;
  static int unsigned CntRxBytes = 21;
  static int unsigned CntPfcTx = 32;
  static int unsigned CntPfcRx = 40;
  static int unsigned CntWdFire = 48;
  static int unsigned CntWdStorm = 56;

  // per-queue counter kinds
  static int unsigned QCntEcnMark = 0;
  static int unsigned QCntWredDrop = 1;
  static int unsigned QCntPfcDrop = 2;
  static int unsigned QCntTxFrames = 3;
  static int unsigned QCntTxBytes = 4;
  static int unsigned QCntWdDrop = 5;

  static function int unsigned port_setting(int port, int unsigned offset);
    return 'h10000 + 'h1000 * port + offset;
  endfunction

  static function int unsigned port_status(int port, int unsigned offset);
    return 'h20000 + 'h1000 * port + offset;
  endfunction

  static function int unsigned counter(int port, int unsigned number);
    return port_status(port, 8 * number);
  endfunction

  static function int unsigned queue_counter(int port, int unsigned kind, int unsigned queue);
    return port_status(port, 'h800 + 'h80 * kind + 8 * queue);
  endfunction

  // Pack one nibble per entry
  static function logic [31:0] nibbles(logic [7:0][2:0] entries);
    logic [31:0] word = '0;
    for (int i = 0; i < 8; i++) word[4*i+:4] = {1'b0, entries[i]};
    return word;
  endfunction

  // Every setting of one port as register writes
  static function void port_writes(int port, krn_port_regs_t cfg, ref krn_reg_write_t writes[$]);
    logic [7:0][2:0] entries;
    logic [31:0] word;

    add(writes, port_setting(port, Class), {25'd0, cfg.live.default_prio, 3'd0, cfg.live.trust_dscp});
    add(writes, port_setting(port, PcpMap), nibbles(cfg.live.pcp_prio));
    word = '0;
    for (int i = 0; i < 8; i++) word[4*i+:4] = {2'b00, cfg.live.tc_mc_queue[i]};
    add(writes, port_setting(port, TcMcq), word);
    add(writes, port_setting(port, PrioGroup), nibbles(cfg.live.prio_group));
    add(writes, port_setting(port, Lossless), {28'd0, cfg.live.lossless});
    add(writes, port_setting(port, DescReserve), {12'd0, cfg.live.desc_reserve});
    for (int n = 0; n < 8; n++) begin
      for (int i = 0; i < 8; i++) entries[i] = cfg.live.dscp_prio[8*n+i];
      add(writes, port_setting(port, DscpMap + 4 * n), nibbles(entries));
    end
    for (int g = 0; g < krn_pkg::NumGroups; g++) begin
      add(writes, port_setting(port, MinReserve + 4 * g), {12'd0, cfg.live.min_reserve[g]});
      add(writes, port_setting(port, SharedLimit + 4 * g), {12'd0, cfg.live.shared_limit[g]});
      add(writes, port_setting(port, GroupCtrl + 4 * g), {
          24'd0, cfg.live.alpha_code[g], 3'd0, cfg.live.dynamic[g]});
    end
    for (int g = 0; g < krn_pkg::NumLossless; g++) begin
      add(writes, port_setting(port, Headroom + 4 * g), {12'd0, cfg.live.headroom[g]});
      add(writes, port_setting(port, Hysteresis + 4 * g), {12'd0, cfg.live.hysteresis[g]});
    end
    for (int q = 0; q < krn_pkg::NumQueues; q++) begin
      add(writes, port_setting(port, QueueLimit + 4 * q), {12'd0, cfg.live.queue_limit[q]});
      add(writes, port_setting(port, Quantum + 4 * q), {16'd0, cfg.live.quantum[q]});
      add(writes, port_setting(port, QueuePrios + 4 * q), {24'd0, cfg.live.queue_prios[q]});
    end
    add(writes, port_setting(port, Strict), {19'd0, cfg.live.strict});
    add(writes, port_setting(port, PfcCtrl), {29'd0, cfg.live.link_pause, cfg.live.pfc_tx_en, cfg.live.pfc_rx_en});
    add(writes, port_setting(port, QuantaInc), {12'd0, cfg.live.quanta_inc});
    add(writes, port_setting(port, PauseTime), {16'd0, cfg.live.pause_time});
    add(writes, port_setting(port, Refresh), {16'd0, cfg.live.refresh});
    add(writes, port_setting(port, StationLo), cfg.live.station[31:0]);
    add(writes, port_setting(port, StationHi), {16'd0, cfg.live.station[47:32]});
    add(writes, port_setting(port, LfsrSeed), cfg.lfsr_seed);
  endfunction

  static function void add(ref krn_reg_write_t writes[$], input int unsigned addr,
                           input logic [31:0] data);
    krn_reg_write_t write;
    write.addr = addr;
    write.data = data;
    writes.push_back(write);
  endfunction
endclass
