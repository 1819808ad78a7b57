// Top-level tests

typedef class krn_tests_more;
typedef class krn_tests_order;

class krn_tests;
  krn_env     env;
  krn_traffic traffic;
  krn_model   model;
  string      name;

  function new(krn_env env, string name);
    this.env = env;
    this.name = name;
    model = env.model;
    traffic = new(env);
  endfunction

  task run();
    case (name)
      "smoke": smoke();
      "csr_reset": csr_reset();
      "speeds": speeds();
      "sizes": sizes();
      "tx_backpressure": tx_backpressure();
      "errors": errors();
      "mid_commit": mid_commit();
      "reset_rx": reset_stream(0);
      "reset_tx": reset_stream(1);
      "pfc_midframe": pfc_midframe();
      "pfc_zero_refresh": pfc_zero_refresh();
      "pfc_speed_change": pfc_speed_change();
      "dr8_order": dr8_order();
      "return_order": return_order();
      "mc_two_prios": mc_two_prios();
      "lossless_xon": lossless_xon();
      "lossy_limits": lossy_limits();
      "pfc_refresh": pfc_refresh();
      "rx_cut": rx_cut();
      "incast", "large_incast": incast();
      "pfc_latency": pfc_latency();
      "cases": cases();
      "throughput", "large_throughput": throughput();
      default: begin
        krn_tests_more more = new(this);
        more.run();
      end
    endcase
    env.finish();
  endtask

  // Reset, wait for initialization, set every port speed and write the settings
  //
  // The pause timers run at QUANTA_INC, so the speed is written even when the
  // other settings keep their reset values. Only csr_reset leaves it alone.
  task start(real gbps, bit write_settings = 1, bit write_speed = 1);
    env.vif.rst_n = 0;
    env.wait_cycles(4);
    env.vif.rst_n = 1;
    for (int p = 0; p < NumPorts; p++) env.set_speed(p, gbps, !write_settings && write_speed);
    if (write_settings) env.configure();
    env.wait_init();
  endtask

  task finish_traffic(longint limit = 100000);
    env.drain(limit);
    env.check_counters();
    env.check_empty();
  endtask

  // PFC frame from the peer of a port to the block
  function void pfc_to_block(int port, logic [7:0] enables, int unsigned quanta);
    int unsigned times[8];
    foreach (times[r]) times[r] = enables[r] ? quanta : 0;
    env.send_control(port, krn_frame_builder::control(16'h0101, enables, times));
  endfunction

  // Priority r travels as PCP r and traffic class r with the reset maps
  function krn_frame frame_of(int ingress, int egress, int prio, int wire_len = -1);
    return traffic.make(ingress, 16'(1 << egress), wire_len, prio, prio);
  endfunction

  // Wait until a frame on one stream has had a number of its beats accepted
  task wait_for(int port, bit transmit, int unsigned beats);
    int unsigned width = DataBits / 8;
    if (transmit)
      while (!(beats == 0 ? (env.vif.tx_tvalid[port] && !env.tx[port].in_frame)
                          : (env.tx[port].in_frame && env.tx[port].bytes.size() >= beats * width)))
        env.wait_cycles(1);
    else
      while (!(env.rx[port].current != null && env.rx[port].offset >= beats * width))
        env.wait_cycles(1);
  endtask

  task smoke();
    start(25.0, 0);
    traffic.unicast(10);
    finish_traffic();
  endtask

  // Reset values of every setting, a byte write and unmapped addresses, after settings written
  // from the first cycle after reset
  task csr_reset();
    krn_reg_write_t expected[$];
    logic [31:0] value;
    logic [1:0] resp;
    int unsigned unmapped[3] = '{32'h3F000, 32'h10FFC, 32'h00028};
    int last = NumPorts - 1;
    krn_port_regs_t last_cfg;

    // priority 3 of the last port into lossless group 1 during the initialization
    env.vif.rst_n = 0;
    env.wait_cycles(4);
    env.vif.rst_n = 1;
    for (int p = 0; p < NumPorts; p++) env.set_speed(p, 25.0, 0);
    model.port_cfg[last].live.prio_group[3] = 3'd1;
    model.port_cfg[last].live.lossless[1] = 1'b1;
    env.write_reg(krn_regs::IrqEnable, 32'h1);
    env.write_reg(krn_regs::port_setting(last, krn_regs::PrioGroup), krn_regs::nibbles(
                  model.port_cfg[last].live.prio_group));
    env.write_reg(krn_regs::port_setting(last, krn_regs::Lossless), {
                  28'd0, model.port_cfg[last].live.lossless});
    env.commit();
    if (cfg_in_force[last].prio_group[3] != 3'd1 || cfg_in_force[last].lossless != 4'h2)
      env.error("settings committed during the initialization are not in force");
    if (env.vif.rx_tready != '0)
      env.error("a receive port was ready before the first commit took effect");
    env.note("lossless group of the last port in force before the receive ports are ready");
    env.read_reg(krn_regs::IrqEnable, value);
    if (value != 32'h1) env.error($sformatf("IRQ_ENABLE reads %h", value));
    env.write_reg(krn_regs::IrqEnable, 32'h0);
    env.wait_init();

    env.read_reg(krn_regs::Id, value);
    if (value != 32'h4B524E10) env.error($sformatf("ID reads %h", value));
    env.read_reg(krn_regs::GlobalReserve, value);
    if (value != model.glb_cfg.global_reserve)
      env.error($sformatf(
                "GLOBAL_RESERVE reads %0d, expected %0d", value, model.glb_cfg.global_reserve));
    last_cfg = krn_model::default_port_cfg(last);
    last_cfg.live.prio_group[3] = 3'd1;
    last_cfg.live.lossless[1] = 1'b1;
    for (int p = 0; p < NumPorts; p++)
      krn_regs::port_writes(p, (p == last) ? last_cfg : krn_model::default_port_cfg(p), expected);
    foreach (expected[i]) begin
      env.read_reg(expected[i].addr, value);
      if (value != expected[i].data)
        env.error($sformatf(
                  "register %h resets to %h, expected %h", expected[i].addr, value, expected[i].data
                  ));
    end
    env.axil.write(krn_regs::port_setting(1, krn_regs::PauseTime), 32'h0000_12AB, resp, 4'b0001);
    env.read_reg(krn_regs::port_setting(1, krn_regs::PauseTime), value);
    if (value != 32'h0000_FFAB) env.error($sformatf("byte write gives %h", value));
    foreach (unmapped[i]) begin
      int unsigned addr = unmapped[i];
      env.axil.read(addr, value, resp);
      if (resp != 2'b10) env.error($sformatf("read of unmapped %h answered %0d", addr, resp));
      env.axil.write(addr, 32'hFFFF_FFFF, resp);
      if (resp != 2'b10) env.error($sformatf("write of unmapped %h answered %0d", addr, resp));
    end
    env.note($sformatf("%0d registers read", expected.size() + 2));
  endtask

  // Every port at its own speed
  task speeds();
    real rates[5] = '{10.0, 25.0, 40.0, 50.0, 100.0};
    int unsigned choices = (NumPorts > 4) ? 5 : 2;
    start(25.0, 0);
    for (int p = 0; p < NumPorts; p++) begin
      env.set_speed(p, rates[p%choices]);
      env.note($sformatf("port %0d at %0.0fG", p, rates[p%choices]));
    end
    traffic.unicast(20);
    finish_traffic(400000);
  endtask

  // Every wire_len length from 64 to 160, then a sweep up to 9,216
  task sizes();
    int port = 0;
    int edges[4] = '{1518, 1519, 9215, 9216};
    start(25.0, 0);
    for (
        int wire_len = 64;
        wire_len <= 9216;
        wire_len += (wire_len < 160) ? 1 : ((wire_len < 1600) ? 97 : 1023)
    ) begin
      env.send(port, traffic.make(port, traffic.other_port(port), wire_len));
      port = (port + 1) % NumPorts;
    end
    foreach (edges[i]) begin
      env.send(port, traffic.make(port, traffic.other_port(port), edges[i]));
      port = (port + 1) % NumPorts;
    end
    finish_traffic(400000);
  endtask

  task tx_backpressure();
    start(25.0, 0);
    for (int p = 0; p < NumPorts; p++) begin
      env.tx[p].stall_percent = 50;
      env.rx[p].stall_percent = 20;
    end
    traffic.unicast(25);
    finish_traffic(400000);
  endtask

  // Bad, oversize, runt and empty-bitmap frames among good ones
  task errors();
    int unsigned times[8] = '{default: 0};
    krn_frame frame;
    start(25.0, 0);
    for (int p = 0; p < NumPorts; p++) begin
      env.send(p, traffic.make(p, traffic.other_port(p)));
      frame = traffic.make(p, traffic.other_port(p));
      frame.bad = 1;
      env.send(p, frame);
      env.send(p, traffic.make(p, traffic.other_port(p), 64));
      env.send(p, traffic.make(p, traffic.other_port(p), 9217 + p));
      env.send(p, traffic.make(p, traffic.other_port(p), 63 - p));
      env.send(p, traffic.make(p, 16'h0000, 100));
      env.send(p, traffic.make(p, traffic.other_port(p), 69));

      // bad control frames, then a good PFC with zero times
      frame = krn_frame_builder::control(16'h0101, 8'h01, times);
      frame.data[0] = 8'h03;
      env.send_control(p, frame);
      env.send_control(p, krn_frame_builder::control(16'h0202, 8'h01, times));
      env.send_control(p, krn_frame_builder::control(16'h0001, 8'h00, times));
      frame = krn_frame_builder::control(16'h0101, 8'h02, times);
      frame.bad = 1;
      env.send_control(p, frame);
      env.send_control(p, krn_frame_builder::control(16'h0101, 8'h04, times));
      env.send_control(p, krn_frame_builder::control(16'h0101, 8'h00, times));
      env.send_control(p, krn_frame_builder::control(16'h0101, 8'h01, times, 59));
      env.send(p, traffic.make(p, traffic.other_port(p)));
    end
    env.drain(100000);

    // a PFC frame is counted but not acted on while PFC_CTRL bit 0 is clear
    env.note("PFC received on port 3 with PFC_CTRL bit 0 clear");
    model.port_cfg[3].live.pfc_rx_en = 1'b0;
    env.write_reg(krn_regs::port_setting(3, krn_regs::PfcCtrl), 32'h2);
    times[1] = 16'hFFFF;
    env.send_control(3, krn_frame_builder::control(16'h0101, 8'h02, times));
    env.wait_cycles(300);
    repeat (5) env.send(0, frame_of(0, 3, 1, 200));
    finish_traffic(20000);
  endtask

  // Map and threshold commits in mid-traffic, priority 4 moved from group 1 to group 0
  task mid_commit();
    start(25.0, 0);
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[4] = 3'd1;
      model.port_cfg[p].live.prio_group[5] = 3'd2;
    end
    env.configure();
    pfc_to_block(1, 8'h10, 16'hFFFF);
    env.wait_cycles(200);
    repeat (20) env.send(0, frame_of(0, 1, 4));
    repeat (20) env.send(2, frame_of(2, 3, 5));
    env.wait_cycles(3000);
    env.note($sformatf("group 1 of port 0 holds %0d cells in the model", model.group_use(0, 1)));

    // commit while port 2 keeps sending
    repeat (20) env.send(2, frame_of(2, 3, 5));
    env.wait_cycles(100);
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[4]   = 3'd0;
      model.port_cfg[p].live.shared_limit[2] = 20'd5000;
      env.write_reg(krn_regs::port_setting(p, krn_regs::PrioGroup), krn_regs::nibbles(
                    model.port_cfg[p].live.prio_group));
      env.write_reg(krn_regs::port_setting(p, krn_regs::SharedLimit + 8), 32'd5000);
    end
    env.commit();
    repeat (20) env.send(0, frame_of(0, 1, 4));
    env.wait_cycles(3000);
    pfc_to_block(1, 8'h10, 0);
    finish_traffic(200000);
  endtask

  // Reset at every beat position of a frame on one stream, then traffic again
  task reset_stream(bit transmit);
    int unsigned width = DataBits / 8;
    int unsigned beats = (300 + width - 1) / width;
    logic [31:0] value;
    start(25.0, 0);
    for (int beat = 0; beat < beats; beat++) begin
      env.note($sformatf("reset at %s beat %0d of %0d", transmit ? "tx" : "rx", beat, beats));
      for (int n = 0; n < 6; n++) env.send(0, traffic.make(0, 16'h0002, 304));
      wait_for(transmit ? 1 : 0, transmit, beat);
      env.reset_block(6);

      // an access on every port in the first cycle after reset
      fork
        env.read_reg(krn_regs::Id, value);
        begin
          for (int p = 0; p < NumPorts; p++)
          env.send(p, traffic.make(p, traffic.other_port(p), 64));
        end
      join
      if (value != 32'h4B524E10) env.error($sformatf("ID read after reset gives %h", value));
      env.wait_init();
      env.drain(100000);
    end
    traffic.unicast(5);
    finish_traffic();
  endtask

  // A receive frame left open after 1 to 4 beats and ended by the next start-of-frame beat
  task rx_cut();
    int unsigned width = DataBits / 8;
    longint value;
    start(25.0, 0);
    for (int beats = 1; beats <= 4; beats++) begin
      for (int p = 0; p < NumPorts; p++) begin
        krn_frame open_frame = traffic.make(p, traffic.other_port(p), 304);
        open_frame.open_bytes = beats * width;
        env.send(p, open_frame);
        env.send(p, traffic.make(p, traffic.other_port(p), 128));
      end
      env.note($sformatf("frames left open after %0d beats on every port", beats));
    end
    traffic.unicast(5);
    finish_traffic();
    for (int p = 0; p < NumPorts; p++) begin
      longint bad;
      longint runt;
      env.read_counter(p, krn_regs::CntDiscBad, bad);
      env.read_counter(p, krn_regs::CntDiscRunt, runt);
      env.note(
          $sformatf(
          "port %0d: %0d frames cut, DISC_BAD %0d, DISC_RUNT %0d", p, model.count_cut[p], bad, runt
          ));
    end
  endtask

  // PFC arriving while the paused priority is mid-frame on transmit
  task pfc_midframe();
    start(25.0, 0);
    for (int n = 0; n < 12; n++) env.send(0, frame_of(0, 1, 3, 1500 + 700 * n));
    for (int n = 0; n < 4; n++) begin
      wait_for(1, 1, 200 / (DataBits / 8));
      pfc_to_block(1, 8'h08, 3000);
      env.wait_cycles(2000);
    end
    finish_traffic(400000);
  endtask

  // A zero pause time racing a refresh from the peer
  task pfc_zero_refresh();
    start(25.0, 0);
    repeat (40) env.send(0, frame_of(0, 1, 2, 64 + $urandom % 200));
    for (int n = 0; n < 6; n++) begin
      pfc_to_block(1, 8'h04, 16'hFFFF);
      env.wait_cycles(300 + 37 * n);
      pfc_to_block(1, 8'h04, 16'hFFFF);
      pfc_to_block(1, 8'h04, 0);
      env.wait_cycles(200);
    end
    finish_traffic(100000);
  endtask

  // Port speed lowered while a priority is paused
  task pfc_speed_change();
    longint resume;
    longint first = -1;
    krn_frame frames[$];
    start(25.0, 0);
    env.set_speed(1, 25.0);
    pfc_to_block(1, 8'h02, 2000);
    env.wait_cycles(200);
    repeat (10) frames.push_back(frame_of(0, 1, 1, 200));
    foreach (frames[i]) env.send(0, frames[i]);
    env.wait_cycles(3000);
    env.set_speed(1, 10.0);
    resume = longint'(model.pause_until[1][1]);
    env.note($sformatf("pause on port 1 ends at cycle %0d in the model", resume));
    finish_traffic(100000);

    // the first frame must start soon after the pause ends at the new speed
    foreach (frames[i])
      if (frames[i].tx_start_cycle != 0 && (first < 0 || frames[i].tx_start_cycle < first))
        first = frames[i].tx_start_cycle;
    env.note($sformatf("first start on port 1 at cycle %0d", first));
    if (first < 0 || first > resume + model.pause_margin(1, 1) + 2000)
      env.error("port 1 did not resume within 2,000 cycles of the end of the pause");
  endtask

  // Pause and zero-time pause while the window holds frames of one queue (DR-8)
  task dr8_order();
    start(25.0, 0);
    for (int round = 0; round < 6; round++) begin
      pfc_to_block(1, 8'h08, 16'hFFFF);
      repeat (30) env.send(0, frame_of(0, 1, 3, 64 + $urandom % 6));
      repeat (10) env.send(2, frame_of(2, 1, 3, 64 + $urandom % 6));
      env.wait_cycles(1500);
      pfc_to_block(1, 8'h08, 0);
      env.wait_cycles(10 + 4 * round);
      pfc_to_block(1, 8'h08, 16'hFFFF);
      pfc_to_block(1, 8'h08, 0);
      env.wait_cycles(1000);
    end
    finish_traffic(100000);
  endtask

  // Returned frames, the pause ends, a new pause before they have all left
  task return_order();
    start(25.0, 0);
    for (int round = 0; round < 8; round++) begin
      repeat (30) env.send(0, frame_of(0, 1, 5, 64 + $urandom % 100));
      env.wait_cycles(40);
      pfc_to_block(1, 8'h20, 16'hFFFF);
      env.wait_cycles(300);
      pfc_to_block(1, 8'h20, 0);
      env.wait_cycles(1 + round * 3);
      pfc_to_block(1, 8'h20, 500);
      env.wait_cycles(4000);
    end
    finish_traffic(100000);
  endtask

  // Multicast queue 8 carries priorities 0 and 1, only priority 1 is paused on port 1
  task mc_two_prios();
    start(25.0, 0);
    pfc_to_block(1, 8'h02, 16'hFFFF);
    env.wait_cycles(200);
    for (int n = 0; n < 20; n++)
      env.send(0, traffic.make(0, 16'h0006, 64 + $urandom % 400, n % 2, 0));
    env.wait_cycles(6000);
    pfc_to_block(1, 8'h02, 0);
    finish_traffic(100000);
  endtask

  // Dynamic limit with alpha 1, where XON must wait for the headroom of the group to empty
  task lossless_xon();
    int unsigned pool = 1000;
    int unsigned headroom = 600;
    start(25.0, 0);

    // leave a shared pool of 1,000 cells once every lossless headroom is set aside
    model.glb_cfg.global_reserve = 20'(Cfg.num_cells - pool - NumPorts * headroom);
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[3] = 3'd0;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.dynamic[0] = 1'b1;
      model.port_cfg[p].live.alpha_code[0] = krn_pkg::AlphaCodeOne;
      model.port_cfg[p].live.headroom[0] = 20'(headroom);
      model.port_cfg[p].live.hysteresis[0] = 20'd16;
      model.port_cfg[p].live.quanta_inc = model.quanta_inc_value(25.0);
    end
    env.configure();
    env.note($sformatf("shared pool %0d cells in the model", model.shared_pool()));

    // hold 400 lossy cells at paused port 3 and pause group A at port 1
    pfc_to_block(3, 8'h20, 16'hFFFF);
    pfc_to_block(1, 8'h08, 16'hFFFF);
    env.wait_cycles(200);
    repeat (100) env.send(2, frame_of(2, 3, 5, 256));
    env.wait_cycles(4000);
    repeat (200) env.send(0, frame_of(0, 1, 3, 128 + $urandom % 200));
    env.wait_cycles(8000);
    env.note($sformatf(
             "group A: shared %0d headroom %0d xoff %0d, free shared pool %0d",
             model.shared_use[0][0],
             model.head_use[0][0],
             model.xoff[0][0],
             model.free_shared_pool()
             ));
    if (!model.xoff[0][0] || model.head_use[0][0] == 0)
      env.error("the model never put group A into headroom, the test does not exercise XON");

    // free pool rises while the headroom of group A is still in use
    pfc_to_block(3, 8'h20, 0);
    env.wait_cycles(4000);
    env.note($sformatf(
             "group A after the lossy release: shared %0d headroom %0d limit %0d",
             model.shared_use[0][0],
             model.head_use[0][0],
             model.shared_limit(
                 0, 0
             )
             ));
    if (model.shared_use[0][0] + model.head_use[0][0] + 16 >= model.shared_limit(0, 0))
      env.error("the free pool did not rise far enough to tempt an early XON");
    pfc_to_block(1, 8'h08, 0);
    finish_traffic(200000);
    env.note($sformatf("model peak headroom of group A %0d cells", model.head_peak[0][0]));
  endtask

  // Watermark register against the model's peak, allowing the uncertainty band
  task expect_peak(int port, int unsigned offset, string name, int model_peak, int above);
    logic [31:0] value;
    env.read_reg(krn_regs::port_status(port, offset), value);
    env.note($sformatf("port %0d %s %0d cells, model %0d", port, name, value, model_peak));
    if (int'(value) < model_peak - 4 || int'(value) > model_peak + above)
      env.error(
          $sformatf(
          "port %0d %s is %0d, model %0d (%0d above allowed)", port, name, value, model_peak, above
          ));
  endtask

  // Lossy drops at a queue limit and a static shared limit, then both at once
  task lossy_limits();
    int unsigned queue_limit = 40;
    int unsigned shared_limit = 60;
    int unsigned cells = 4;
    int unsigned overshoot;
    start(25.0, 0);
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.queue_limit[2] = 20'(queue_limit);
      model.port_cfg[p].live.shared_limit[krn_pkg::LossyGroup] = 20'(shared_limit);
      model.port_cfg[p].live.quanta_inc = model.quanta_inc_value(25.0);
    end
    env.configure();

    // frames of 256 B pile up behind paused priorities 2 on port 1 and 5 on port 3
    pfc_to_block(1, 8'h04, 16'hFFFF);
    pfc_to_block(3, 8'h20, 16'hFFFF);
    env.wait_cycles(200);
    env.note("queue limit of 40 cells on queue 2 of port 1");
    repeat (20) env.send(0, frame_of(0, 1, 2, 256));
    env.note("static shared limit of 60 cells on the lossy group of port 2");
    repeat (25) env.send(2, frame_of(2, 3, 5, 256));
    env.wait_cycles(2000);

    // frame being received, receive FIFO (8 cells small, 32 large) and 16 frames in the replicator
    overshoot = cells + ((NumPorts > 4) ? 32 : 8) + 16 * cells;
    expect_peak(1, krn_regs::QueuePeak + 4 * 2, "QUEUE_PEAK[2]", model.queue_peak[1][2], overshoot);
    expect_peak(2, krn_regs::SharedPeak + 4 * krn_pkg::LossyGroup, "SHARED_PEAK[4]",
                model.shared_peak[2][krn_pkg::LossyGroup], cells);

    // pass both limits, the shared limit is checked first
    env.note("queue limit of 20 cells on queue 5 while the shared limit is reached");
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.queue_limit[5] = 20'd20;
      env.write_reg(krn_regs::port_setting(p, krn_regs::QueueLimit + 4 * 5), 32'd20);
    end
    env.commit();
    env.wait_cycles(20);
    repeat (10) env.send(2, frame_of(2, 3, 5, 256));
    env.wait_cycles(1000);
    env.note($sformatf(
             "model drops: %0d at the queue limit on port 0, %0d at the shared limit on port 2",
             model.count_drop[0][DropQueue],
             model.count_drop[2][DropShared]
             ));
    if (model.count_drop[0][DropQueue] == 0 || model.count_drop[2][DropShared] < 10)
      env.error("the model dropped too few frames, the limits were not reached");
    pfc_to_block(1, 8'h04, 0);
    pfc_to_block(3, 8'h20, 0);
    finish_traffic(100000);
  endtask

  // Refresh held back by jumbo frames with REFRESH close to PAUSE_TIME
  task pfc_refresh();
    start(25.0, 0);
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[3] = 3'd0;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.shared_limit[0] = 20'd40;
      model.port_cfg[p].live.headroom[0] = 20'd1000;
      model.port_cfg[p].live.hysteresis[0] = 20'd8;
      model.port_cfg[p].live.pause_time = 16'd600;
      model.port_cfg[p].live.refresh = 16'd590;
      model.port_cfg[p].live.quanta_inc = model.quanta_inc_value(25.0);
    end
    env.configure();
    env.note($sformatf(
             "refresh every %0.0f cycles, pause of 600 quanta lasts %0.0f cycles",
             model.refresh_cycles(
                 0
             ),
             model.cycles_for(
                 0, 600
             )
             ));

    // group 0 of port 0 goes XOFF behind paused port 1 while jumbo frames leave on port 0
    pfc_to_block(1, 8'h08, 16'hFFFF);
    env.wait_cycles(200);
    repeat (24) env.send(2, frame_of(2, 0, 0, 9216));
    repeat (60) env.send(0, frame_of(0, 1, 3, 256));
    for (int n = 0; n < 6; n++) begin
      env.wait_cycles(4000);
      env.note($sformatf(
               "group 0 of port 0 XOFF %0d, %0d refreshes checked",
               model.xoff[0][0],
               env.scoreboard.refresh_samples
               ));
    end
    if (env.scoreboard.refresh_samples < 4) env.error("fewer than four refreshes were checked");
    pfc_to_block(1, 8'h08, 0);
    finish_traffic(200000);
    $display(
        "measure: top-%s PFC frame interval while XOFF is held worst %0d cycles over %0d frames, refresh due every %0.0f",
        name, env.scoreboard.refresh_worst, env.scoreboard.refresh_samples, model.refresh_cycles(0
        ));
  endtask

  // Headroom from the budget rule at a port speed
  function int unsigned budget_headroom(real gbps);
    real seconds = 4.0e-6 + 9236.0 * 8.0 / (gbps * 1.0e9) + 12 * 3.125e-9;
    int unsigned cells = int'($ceil(seconds * gbps * 1.0e9 / 8.0 / 89.0));
    return cells * 2 + 144;
  endfunction

  // Incast from every other port into port 0 on two lossless groups
  task incast();
    real gbps = (NumPorts > 4) ? 100.0 : 25.0;
    int unsigned headroom = budget_headroom(gbps);
    logic [31:0] value;
    longint drops = 0;
    int unsigned peak = 0;
    start(gbps, 0);
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[3] = 3'd0;
      model.port_cfg[p].live.prio_group[4] = 3'd1;
      model.port_cfg[p].live.lossless[1:0] = 2'b11;
      for (int g = 0; g < 2; g++) begin
        model.port_cfg[p].live.shared_limit[g] = 20'd200;
        model.port_cfg[p].live.headroom[g] = 20'(headroom);
        model.port_cfg[p].live.hysteresis[g] = 20'd32;
      end
      model.port_cfg[p].live.quanta_inc = model.quanta_inc_value(gbps);
      model.port_cfg[p].live.refresh = 16'h1000;
    end
    env.configure();
    env.note($sformatf(
             "incast %0d-to-1 at %0.0fG, headroom %0d cells per lossless group",
             NumPorts - 1,
             gbps,
             headroom
             ));
    traffic.max_wire = 9216;
    traffic.small_percent = 40;
    for (int n = 0; n < 40; n++)
      for (int p = 1; p < NumPorts; p++)
        env.send(p, traffic.make(p, 16'h0001, -1, 3 + (n + p) % 2, 3 + (n + p) % 2));
    finish_traffic(2000000);
    for (int p = 1; p < NumPorts; p++) begin
      longint value64;
      env.read_counter(p, krn_regs::CntDropPfc, value64);
      drops += value64;
      for (int g = 0; g < 2; g++) begin
        env.read_reg(krn_regs::port_status(p, krn_regs::HeadroomPeak + 4 * g), value);
        env.note($sformatf(
                 "port %0d group %0d peak headroom %0d cells (model %0d, limit %0d)",
                 p,
                 g,
                 value,
                 model.head_peak[p][g],
                 headroom
                 ));
        if (value > peak) peak = value;
        if (value > headroom) env.error("peak headroom above the configured headroom");
        if (value + 16 + model.head_peak[p][g] / 10 < model.head_peak[p][g] ||
            value > model.head_peak[p][g] + 16 + model.head_peak[p][g] / 10)
          env.error("peak headroom differs from the model by more than 16 cells and 10%");
      end
    end
    if (drops != 0) env.error($sformatf("%0d lossless frames dropped", drops));
    $display("target: top-%s PFC drops %0d (goal 0)", name, drops);
    $display("target: top-%s peak headroom %0d cells of %0d configured per lossless group", name,
             peak, headroom);
    $display(
        "measure: top-%s PFC frame interval while XOFF is held worst %0d cycles over %0d frames",
        name, env.scoreboard.refresh_worst, env.scoreboard.refresh_samples);
  endtask

  // XOFF to PFC frame, and received PFC to the last start of its priority
  task pfc_latency();
    start(25.0, 0);
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[2] = 3'd0;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.shared_limit[0] = 20'd40;
      model.port_cfg[p].live.headroom[0] = 20'd600;
      model.port_cfg[p].live.hysteresis[0] = 20'd8;
      model.port_cfg[p].live.quanta_inc = model.quanta_inc_value(25.0);
    end
    env.configure();
    for (int round = 0; round < 4; round++) begin
      pfc_to_block(1, 8'h04, 16'hFFFF);
      env.wait_cycles(100);
      repeat (20) env.send(0, frame_of(0, 1, 2, 64 + $urandom % 300));
      env.wait_cycles(3000);
      pfc_to_block(1, 8'h04, 0);
      env.wait_cycles(3000);
    end
    for (int round = 0; round < 10; round++) begin
      repeat (20) env.send(2, frame_of(2, 3, 5, 64));
      env.wait_cycles(60 + round);
      pfc_to_block(3, 8'h20, 400);
      env.wait_cycles(3000);
    end
    finish_traffic(100000);
    $display(
        "target: top-%s later cell on rx to PFC frame on tx worst %0d cycles over %0d XOFF decisions (bound %0d there, %0d from the XOFF check)",
        name, env.scoreboard.xoff_latency_worst, env.scoreboard.xoff_latency_samples,
        env.scoreboard.xoff_latency_bound, model.xoff_send_after);
    $display(
        "target: top-%s first cell on rx to PFC frame on tx worst %0d cycles over %0d XOFF decisions (bound %0d there, %0d from the XOFF check)",
        name, env.scoreboard.first_latency_worst, env.scoreboard.first_latency_samples,
        env.scoreboard.first_latency_bound, model.xoff_send_after);
    $display(
        "target: top-%s received PFC to last start of its priority worst %0d cycles over %0d starts (goal 12)",
        name, env.scoreboard.stop_latency_worst, env.scoreboard.stop_latency_samples);
    if (env.scoreboard.xoff_latency_samples + env.scoreboard.first_latency_samples == 0)
      env.error("no XOFF latency was measured");
    if (env.scoreboard.xoff_latency_late != 0)
      env.error($sformatf("%0d XOFF decisions reached tx after the bound of their cell's charge",
                          env.scoreboard.xoff_latency_late));
    if (env.scoreboard.xoff_latency_unbounded != 0)
      env.error($sformatf("%0d XOFF rises came from no charge, so no bound applies",
                          env.scoreboard.xoff_latency_unbounded));
    if (env.scoreboard.stop_latency_worst > 12) env.error("start more than 12 cycles after a PFC");
  endtask

  // Frames built by scapy, one hex line per frame
  task cases();
    string path = "dv/tests/cases/frames.hex";
    string root;
    int fd;
    int count = 0;
    if ($value$plusargs("CASES=%s", root)) path = root;
    start(25.0, 0);
    for (int p = 0; p < NumPorts; p++) model.port_cfg[p].live.quanta_inc = model.quanta_inc_value(25.0);
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      string line;
      int kind;
      int tc;
      int dest;
      krn_frame frame;
      if ($fgets(line, fd) == 0) break;
      if (line.len() < 4 || line[0] == "#") continue;
      frame = new();
      if ($sscanf(line, "%d %d %h", kind, tc, dest) != 3) $fatal(1, "unparsed line in %s", path);
      for (int i = 0, field = 0; i < line.len(); i++) begin
        if (line[i] == " ") field++;
        else if (field == 3 && i + 1 < line.len() && line[i+1] != " " && line[i+1] != "\n") begin
          frame.data.push_back(byte'(line.substr(i, i + 1).atohex()));
          i++;
        end
      end
      frame.tc   = 3'(tc);
      frame.dest = 16'(dest) & ((16'd1 << NumPorts) - 1);
      if (kind == 1) env.send_control(count % NumPorts, frame);
      else begin
        if (frame.dest == 0) frame.dest = 16'(1 << ((count + 1) % NumPorts));
        if (frame.dest == 16'(1 << (count % NumPorts)))
          frame.dest = 16'(1 << ((count + 1) % NumPorts));
        env.send(count % NumPorts, frame);
      end
      count++;
    end
    $fclose(fd);
    env.note($sformatf("%0d frames read from %s", count, path));
    if (count == 0) env.error("no frame in the case file");
    finish_traffic(400000);
  endtask

  // Line rate on every port with a fixed permutation of unicast traffic
  task throughput();
    real gbps = (NumPorts > 4) ? 100.0 : 25.0;
    longint warmup = 5000;
    longint window = 100000;
    longint start_bytes[NumPorts];
    longint start_cycle;
    real worst = 2.0;
    if ($value$plusargs("WINDOW=%d", window));
    start(gbps, 0);
    traffic.max_wire = 9216;
    traffic.small_percent = 30;
    env.max_cycles = warmup + window + 400000;
    fork
      begin
        // keep every peer supplied
        while (env.cycle < warmup + window + 20000) begin
          for (int p = 0; p < NumPorts; p++)
          while (env.rx[p].backlog() < 8)
          env.send(p, traffic.make(p, 16'(1 << ((p + 1) % NumPorts))));
          env.wait_cycles(50);
        end
      end
      begin
        env.wait_cycles(int'(warmup));
        start_cycle = env.cycle;
        for (int p = 0; p < NumPorts; p++) start_bytes[p] = env.tx[p].wire_bytes;
        for (longint done = 0; done < window; done += 10000) begin
          env.wait_cycles(int'((window - done < 10000) ? window - done : 10000));
          env.note($sformatf(
                   "measured %0d of %0d cycles, port 0 at %0.2f%%",
                   env.cycle - start_cycle,
                   window,
                   100.0 * (env.tx[0].wire_bytes - start_bytes[0]) /
                             ((env.cycle - start_cycle) * gbps * 3.125 / 8.0)
                   ));
        end
        for (int p = 0; p < NumPorts; p++) begin
          real rate = (env.tx[p].wire_bytes - start_bytes[p]) / ((env.cycle - start_cycle) * gbps * 3.125 / 8.0);
          env.note($sformatf("port %0d egress %0.2f%% of line rate", p, rate * 100.0));
          if (rate < worst) worst = rate;
        end
      end
    join
    $display(
        "target: top-%s worst egress rate %0.2f%% of line rate over %0d cycles at %0.0fG (goal 99%%)",
        name, worst * 100.0, window, gbps);
    if (worst < 0.99) env.error("egress rate below 99% of line rate");
    finish_traffic(400000);
  endtask
endclass

`include "krn_tests_more.svh"
