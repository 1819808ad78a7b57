// Top-level environment

class krn_env;
  krn_vif_t       vif;
  krn_model       model;
  krn_scoreboard  scoreboard;
  krn_axil_master axil;
  krn_mac_rx      rx         [NumPorts];
  krn_mac_tx      tx         [NumPorts];
  krn_pcap        tx_pcap    [NumPorts];
  string          out_dir;
  string          test_name;

  longint         cycle;
  longint         max_cycles;
  longint         link_delay;
  int unsigned    errors;
  int unsigned    max_errors;
  bit             in_reset;

  // per-queue and byte counts, and data frames seen leaving when a test keeps them
  krn_counter_model counters;
  bit               keep_tx_log;
  krn_frame         tx_log     [NumPorts][$];

  // largest UNDERRUN a test allows, zero unless it congests the release path
  longint           underrun_most [NumPorts];

  function new(krn_vif_t vif, string test_name, string out_dir);
    this.vif = vif;
    this.test_name = test_name;
    this.out_dir = out_dir;
    model = new(NumPorts, Cfg.num_cells, Cfg.num_banks);
    scoreboard = new(model, this, NumPorts);
    counters = new(NumPorts);
    axil = new(vif);
    for (int p = 0; p < NumPorts; p++) begin
      rx[p] = new(p, vif, this);
      tx[p] = new(p, vif, this);
      tx_pcap[p] = new($sformatf("%s/tx%0d.pcap", out_dir, p));
    end
    scoreboard.open_pfc_file($sformatf("%s/pfc_expect.txt", out_dir));
    max_cycles = 200000;
    link_delay = 1280;
    max_errors = 20;
  endfunction

  function void error(string message);
    errors++;
    $display("ERROR [%0d] %s", cycle, message);
    if (errors >= max_errors) $fatal(1, "stopping after %0d errors", errors);
  endfunction

  function void note(string message);
    $display("[%0d] %s: %s", cycle, test_name, message);
  endfunction

  // Drive after the falling edge and sample once the inputs settle
  task run();
    axil.idle();
    for (int p = 0; p < NumPorts; p++) begin
      vif.rx_tvalid[p] = 0;
      vif.tx_tready[p] = 0;
    end
    forever begin
      @(negedge vif.clk);
      cycle++;
      model.now = cycle;
      model.tick();
      for (int p = 0; p < NumPorts; p++) begin
        rx[p].drive(cycle);
        tx[p].drive(cycle);
      end
      #1;
      if (vif.rst_n) begin
        for (int p = 0; p < NumPorts; p++) begin
          rx[p].sample(cycle);
          tx[p].sample(cycle);
          if (cycle % 16 == 0) scoreboard.check_refresh_due(p, cycle);
        end
        scoreboard.follow_xoff(cycle);
      end
      if (cycle >= max_cycles) $fatal(1, "watchdog: %0d cycles without finishing", cycle);
    end
  endtask

  task wait_cycles(int count);
    repeat (count) @(negedge vif.clk);
  endtask

  // Assert reset asynchronously at a point inside the cycle, hold it, release it
  task reset_block(int hold = 8, int unsigned offset_ps = 700);
    #(offset_ps);
    vif.rst_n = 0;
    in_reset  = 1;
    for (int p = 0; p < NumPorts; p++) begin
      rx[p].block_reset();
      tx[p].block_reset();
      scoreboard.pfc_start[p] = -1;
      foreach (scoreboard.pfc_xoff_prio[p][r]) scoreboard.pfc_xoff_prio[p][r] = 0;
    end
    model.reset();
    model.clear_counts();
    counters.clear();
    wait_cycles(hold);
    vif.rst_n = 1;
    in_reset  = 0;
  endtask

  // Receive side
  function void rx_first_beat(krn_mac_rx mac, krn_frame frame, longint now);
    bit maybe;
    krn_drop_e reason;
    model.now = now;
    frame.rx_start_cycle = now;
    reason = model.frame_start(frame, maybe);
    counters.frame_start(frame, reason, maybe);
    frame.admitted = (reason == DropNone) && frame.kind == FrameGood;
    frame.may_drop = maybe;
  endfunction

  function void rx_cell(krn_frame frame, longint now, bit first_cell);
    model.now = now;
    frame.rx_cell_cycles.push_back(now);
    model.charging_first_cell = first_cell;
    if (frame.kind == FrameGood && frame.admitted) model.charge_cell(frame);
    else model.count_uncharged_cell(frame);
    model.charging_first_cell = 0;
  endfunction

  // Beat that completes the cells of a frame's latest decision
  function void rx_decision_beat(krn_frame frame, longint now);
    string problem;
    model.now = now;
    problem = model.decision_beat(frame);
    if (problem != "") error(problem);
  endfunction

  function void rx_last_beat(krn_mac_rx mac, krn_frame frame, longint now);
    model.now = now;
    frame.rx_end_cycle = now;
    counters.rx_end(mac.port, frame.length());
    if (frame.kind == FrameControl) model.control_received(frame, now);
    else model.frame_end(frame);
  endfunction

  // Transmit side
  function krn_frame tx_first_beat(krn_mac_tx mac, byte unsigned beat[$], longint now);
    krn_frame frame;
    model.now = now;
    frame = scoreboard.first_beat(mac.port, beat, now);
    if (frame != null) model.started_for[mac.port]++;
    return frame;
  endfunction

  function void tx_cell_done(krn_mac_tx mac, krn_frame frame, int cell_index);
    scoreboard.cell_done(mac.port, frame, cell_index);
  endfunction

  function void tx_frame_end(krn_mac_tx mac, krn_frame frame, byte unsigned data[$], longint start,
                             longint now);
    tx_pcap[mac.port].write(data, now);
    counters.tx_end(mac.port, frame, data);
    if (keep_tx_log && frame != null) tx_log[mac.port].push_back(frame);
    scoreboard.frame_end(mac.port, frame, data, start, now);
  endfunction

  function void peer_pfc(int port, logic [7:0] enables, int unsigned times[8], longint now);
    rx[port].peer_pfc(enables, times, now + link_delay);
  endfunction

  // Hand a frame to a peer
  function void send(int port, krn_frame frame);
    frame.ingress = port;
    if (frame.kind != FrameControl) begin
      frame.stamp_tag();
      model.classify(frame);
    end
    void'(rx[port].frames.try_put(frame));
  endfunction

  function void send_control(int port, krn_frame frame);
    frame.ingress = port;
    frame.kind = FrameControl;
    void'(rx[port].frames.try_put(frame));
  endfunction

  // Registers
  task write_reg(int unsigned addr, logic [31:0] data);
    logic [1:0] resp;
    axil.write(addr, data, resp);
    if (resp != 2'b00) error($sformatf("write of %h to %h answered %0d", data, addr, resp));
  endtask

  task read_reg(int unsigned addr, output logic [31:0] data);
    logic [1:0] resp;
    axil.read(addr, data, resp);
    if (resp != 2'b00) error($sformatf("read of %h answered %0d", addr, resp));
  endtask

  task read_counter(int port, int unsigned number, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    read_reg(krn_regs::counter(port, number), low);
    read_reg(krn_regs::counter(port, number) + 4, high);
    value = {high[7:0], low};
  endtask

  // Write the model's settings of every port and commit them
  task configure();
    krn_reg_write_t writes[$];
    note("configuring");
    write_reg(krn_regs::GlobalReserve, {12'd0, model.glb_cfg.global_reserve});
    for (int p = 0; p < NumPorts; p++) krn_regs::port_writes(p, model.port_cfg[p], writes);
    foreach (writes[i]) write_reg(writes[i].addr, writes[i].data);
    commit();
  endtask

  task commit();
    write_reg(krn_regs::Commit, 32'h1);
    scoreboard.commit_cycle = cycle;
  endtask

  // Port speed of both MACs, the peer and the pause timer of the block
  task set_speed(int port, real gbps, bit write_register = 1);
    rx[port].gbps = gbps;
    tx[port].gbps = gbps;
    model.port_cfg[port].live.quanta_inc = model.quanta_inc_value(gbps);
    if (write_register)
      write_reg(krn_regs::port_setting(port, krn_regs::QuantaInc), {
                12'd0, model.quanta_inc_value(gbps)});
    model.set_speed(port, gbps, cycle);
  endtask

  task wait_init();
    logic [31:0] status = 0;
    int tries = 0;
    while (!status[0]) begin
      read_reg(krn_regs::Status, status);
      tries++;
      if (tries > 2000) begin
        error("STATUS.INIT_DONE never rose");
        return;
      end
    end
    note("initialization done");
  endtask

  function bit senders_idle();
    for (int p = 0; p < NumPorts; p++) if (!rx[p].idle()) return 0;
    return 1;
  endfunction

  function bit tx_busy();
    for (int p = 0; p < NumPorts; p++) if (tx[p].in_frame) return 1;
    return 0;
  endfunction

  function int outstanding(bit with_uncertain = 0);
    int count = 0;
    foreach (model.expect_q[e, i, q])
    foreach (model.expect_q[e][i][q][k])
    if (with_uncertain || !model.expect_q[e][i][q][k].copy_uncertain(e)) count++;
    return count;
  endfunction

  // Wait until every peer is idle and every expected frame has left
  //
  // A frame that the model left uncertain may never come, so it gets 3,000
  // cycles after the others and is then taken as dropped.
  task drain(longint limit = 50000);
    longint start = cycle;
    longint settle;
    while (!senders_idle() || outstanding() != 0) begin
      wait_cycles(100);
      if (cycle - start > limit) begin
        error($sformatf("drain: %0d frames still expected after %0d cycles", outstanding(), limit));
        return;
      end
    end
    settle = cycle;
    while (outstanding(1) != 0 && cycle - settle < 3000) wait_cycles(100);
    foreach (model.expect_q[e, i, q])
      while (model.expect_q[e][i][q].size() != 0) begin
        krn_frame frame = model.expect_q[e][i][q].pop_front();
        scoreboard.dropped_maybe++;
        model.forget_copy(frame, e);
      end

    // let every started frame end, so the counters are read on quiet ports
    while (tx_busy() && cycle - start <= limit) wait_cycles(10);
    wait_cycles(200);
    note($sformatf("drained after %0d cycles", cycle - start));
  endtask

  // Counters against the model
  task expect_counter(int port, int unsigned number, string name, longint low, longint high = -1);
    longint value;
    if (high < 0) high = low;
    read_counter(port, number, value);
    if (value < low || value > high)
      error($sformatf("port %0d %s is %0d, model %0d..%0d", port, name, value, low, high));
  endtask

  // Eight per-priority counters of a port, reported in one error
  task expect_prio_counters(int port, int unsigned first, string name, int unsigned expected[8]);
    string text = "";
    for (int r = 0; r < 8; r++) begin
      longint value;
      read_counter(port, first + r, value);
      if (value != expected[r])
        text = {text, $sformatf(" %s[%0d] is %0d, model %0d;", name, r, value, expected[r])};
    end
    if (text != "") error($sformatf("port %0d%s", port, text));
  endtask

  task check_counters();
    note("checking counters");
    for (int p = 0; p < NumPorts; p++) begin
      expect_counter(p, krn_regs::CntRxFrames, "RX_FRAMES", model.count_rx[p]);
      expect_counter(p, krn_regs::CntDiscBad, "DISC_BAD", model.count_bad[p],
                     model.count_bad[p] + model.count_cut[p]);
      expect_counter(p, krn_regs::CntDiscOversize, "DISC_OVERSIZE", model.count_oversize[p]);
      expect_counter(p, krn_regs::CntDiscRunt, "DISC_RUNT", model.count_runt[p],
                     model.count_runt[p] + model.count_cut[p]);
      expect_counter(p, krn_regs::CntDiscEmpty, "DISC_EMPTY", model.count_empty[p]);
      expect_counter(p, krn_regs::CntCtrlFrames, "CTRL_FRAMES", model.count_ctrl[p]);
      expect_counter(p, krn_regs::CntCtrlDrop, "CTRL_DROP", model.count_ctrl_drop[p]);
      expect_counter(p, krn_regs::CntPauseRx, "PAUSE_RX", model.count_pause_rx[p]);
      expect_counter(p, krn_regs::CntAdmit, "ADMIT", model.count_admit[p],
                     model.count_admit[p] + model.count_admit_maybe[p]);
      expect_counter(p, krn_regs::CntDropShared, "DROP_SHARED", model.count_drop[p][DropShared],
                     model.count_drop[p][DropShared] + model.count_drop_maybe[p][DropShared]);
      expect_counter(p, krn_regs::CntDropQueue, "DROP_QUEUE", model.count_drop[p][DropQueue],
                     model.count_drop[p][DropQueue] + model.count_drop_maybe[p][DropQueue]);
      expect_counter(p, krn_regs::CntDropPfc, "DROP_PFC", model.count_drop[p][DropPfc],
                     model.count_drop[p][DropPfc] + model.count_drop_maybe[p][DropPfc]);
      expect_counter(p, krn_regs::CntDropDesc, "DROP_DESC", model.count_drop[p][DropDesc],
                     model.count_drop[p][DropDesc] + model.count_drop_maybe[p][DropDesc]);
      expect_counter(p, krn_regs::CntTxFrames, "TX_FRAMES", model.count_tx[p]);
      expect_counter(p, krn_regs::CntUnderrun, "UNDERRUN", 0, underrun_most[p]);
      expect_prio_counters(p, krn_regs::CntPfcRx, "PFC_RX", model.count_pfc_rx[p]);
      expect_prio_counters(p, krn_regs::CntPfcTx, "PFC_TX", scoreboard.pfc_xoff_prio[p]);
    end
  endtask

  // After a drain every use counter is back to zero and every cell is free
  task check_empty();
    logic [31:0] value;
    note("checking that the buffer is empty");
    read_reg(krn_regs::FreeCells, value);
    if (value != Cfg.num_cells)
      error($sformatf("FREE_CELLS is %0d after drain, expected %0d", value, Cfg.num_cells));
    for (int p = 0; p < NumPorts; p++) begin
      for (int g = 0; g < krn_pkg::NumGroups; g++) begin
        read_reg(krn_regs::port_status(p, krn_regs::SharedUse + 4 * g), value);
        if (value != 0)
          error($sformatf("port %0d SHARED_USE[%0d] is %0d after drain", p, g, value));
        if (g < krn_pkg::NumLossless) begin
          read_reg(krn_regs::port_status(p, krn_regs::HeadroomUse + 4 * g), value);
          if (value != 0)
            error($sformatf("port %0d HEADROOM_USE[%0d] is %0d after drain", p, g, value));
        end
      end
      for (int q = 0; q < krn_pkg::NumQueues; q++) begin
        read_reg(krn_regs::port_status(p, krn_regs::QueueDepth + 4 * q), value);
        if (value != 0)
          error($sformatf("port %0d QUEUE_DEPTH[%0d] is %0d after drain", p, q, value));
      end
    end
  endtask

  // Close the files and give the verdict
  function void finish();
    scoreboard.final_check();
    for (int p = 0; p < NumPorts; p++) tx_pcap[p].close();
    note($sformatf(
         "%0d frames matched, %0d uncertain frames dropped, %0d errors",
         scoreboard.matched,
         scoreboard.dropped_maybe,
         errors
         ));
    if (errors != 0) $fatal(1, "%s failed with %0d errors", test_name, errors);
    $display("sim: every check in simulation passed");
    $finish;
  endfunction
endclass
