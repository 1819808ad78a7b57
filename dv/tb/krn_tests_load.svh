// Top-level tests of traffic patterns and multicast load

typedef class krn_tests_ecn;

// Line-rate traffic patterns
typedef enum int {
  LoadUniform,
  LoadMesh,
  LoadMesh69
} krn_load_e;

class krn_tests_load;
  krn_tests   tests;
  krn_env     env;
  krn_model   model;
  krn_traffic traffic;
  string      name;

  // frames handled at their first beat
  krn_frame   drop_q     [$];
  krn_frame   uncertain_q[$];
  bit         watching;

  function new(krn_tests tests);
    this.tests = tests;
    env = tests.env;
    model = tests.model;
    traffic = tests.traffic;
    name = tests.name;
  endfunction

  task run();
    case (name)
      "uniform", "large_uniform": line_rate(LoadUniform);
      "mesh", "large_mesh": line_rate(LoadMesh);
      "mesh69", "large_mesh69": line_rate(LoadMesh69);
      "large_mc_fanout": mc_fanout();
      "mc_queue_limit": mc_queue_limit();
      "mc_xoff": mc_xoff();
      "desc_drop": desc_drop();
      "mc_repl_fill": mc_repl_fill();
      "pool_xoff": pool_xoff();
      "desc_xoff": desc_xoff();
      "repl_xoff": repl_xoff();
      "xon_pool_edge": xon_pool_edge();
      "commit_reserve_swap": commit_reserve_swap();
      default: begin
        krn_tests_ecn ecn = new(tests);
        ecn.run();
      end
    endcase
  endtask

  function logic [15:0] all_ports();
    return 16'((1 << NumPorts) - 1);
  endfunction

  // Make priorities lossless on every port with the budget headroom
  function void lossless_setup(real gbps, logic [3:0] groups, int unsigned shared_limit);
    int unsigned headroom = tests.budget_headroom(gbps);
    for (int p = 0; p < NumPorts; p++) begin
      for (int g = 0; g < krn_pkg::NumLossless; g++)
      if (groups[g]) begin
        model.port_cfg[p].live.prio_group[3+g] = 3'(g);
        model.port_cfg[p].live.lossless[g] = 1'b1;
        model.port_cfg[p].live.shared_limit[g] = 20'(shared_limit);
        model.port_cfg[p].live.headroom[g] = 20'(headroom);
        model.port_cfg[p].live.hysteresis[g] = 20'd32;
      end
      model.port_cfg[p].live.quanta_inc = model.quanta_inc_value(gbps);
      model.port_cfg[p].live.refresh = 16'h1000;
    end
  endfunction

  // Sum a counter over every port
  task counter_sum(int unsigned number, output longint total);
    total = 0;
    for (int p = 0; p < NumPorts; p++) begin
      longint value;
      env.read_counter(p, number, value);
      total += value;
    end
  endtask

  // Largest HEADROOM_PEAK of the lossless groups, each checked against the headroom
  task check_headroom_peak(logic [3:0] groups, int unsigned headroom, output int unsigned peak);
    peak = 0;
    for (int p = 0; p < NumPorts; p++)
      for (int g = 0; g < krn_pkg::NumLossless; g++)
        if (groups[g]) begin
          logic [31:0] value;
          env.read_reg(krn_regs::port_status(p, krn_regs::HeadroomPeak + 4 * g), value);
          if (value > peak) peak = value;
          if (value > headroom)
            env.error($sformatf(
                      "port %0d group %0d HEADROOM_PEAK %0d above the headroom of %0d",
                      p,
                      g,
                      value,
                      headroom
                      ));
        end
  endtask

  // Check at a frame's first beat that the model drops it
  task expect_drop(krn_frame frame);
    while (frame.rx_start_cycle == 0) env.wait_cycles(1);
    if (frame.admitted || frame.may_drop)
      env.error($sformatf("the model did not predict the drop of %s", frame.describe()));
  endtask

  // Let a frame be delivered or dropped, for a drop the model cannot predict
  task mark_uncertain(krn_frame frame);
    while (frame.rx_start_cycle == 0) env.wait_cycles(1);
    if (frame.admitted && !frame.may_drop) begin
      model.count_admit[frame.ingress]--;
      model.count_admit_maybe[frame.ingress]++;
    end
    frame.may_drop = 1;
  endtask

  // Handle queued frames at their first beat, in the order the peer sends them
  task watch_starts();
    watching = 1;
    while (watching || drop_q.size() != 0 || uncertain_q.size() != 0) begin
      while (drop_q.size() != 0 && drop_q[0].rx_start_cycle != 0)
      expect_drop(drop_q.pop_front());
      while (uncertain_q.size() != 0 && uncertain_q[0].rx_start_cycle != 0)
      mark_uncertain(uncertain_q.pop_front());
      env.wait_cycles(1);
    end
  endtask

  // Copies of a frame whose first beat has been sent
  function int copies_sent(krn_frame frame);
    return $countones(frame.sent_ports & frame.dest);
  endfunction

  // Depth range of a held queue from the model's copies, uncertain copies
  // counted in the upper bound only
  function void held_depth(krn_frame frames[$], int egress, output int low, output int high);
    low  = 0;
    high = 0;
    foreach (frames[i]) begin
      if (!frames[i].expect_ports[egress]) continue;
      high += frames[i].cells();
      if (frames[i].admitted && !frames[i].copy_uncertain(egress)) low += frames[i].cells();
    end
  endfunction

  // Causes of an idle egress cycle, furthest along first
  localparam int IdleCauses = 7;
  localparam string IdleName[IdleCauses] = '{
      "held at egress",
      "read engine",
      "popped not sent",
      "pop in queue manager",
      "queued not popped",
      "whole not enqueued",
      "no whole frame"
  };

  function int idle_cause(int p);
    krn_idle_probe_t probe = idle_probe[p];
    if (probe.beat_waiting) return 0;
    if (probe.read_waiting) return 1;
    if (probe.landed > model.started_for[p]) return 2;
    if (probe.pops > probe.landed) return 3;
    if (probe.queued) return 4;
    if (model.ended_for[p] > model.started_for[p]) return 5;
    return 6;
  endfunction

  // Every port has held a lossless group at its limit in the model and sent XOFF
  function bit every_port_xoff();
    for (int p = 0; p < NumPorts; p++)
    if (model.xoff_log[p][0].size() + model.xoff_log[p][1].size() == 0 ||
        env.scoreboard.pfc_xoff_prio[p][3] + env.scoreboard.pfc_xoff_prio[p][4] == 0)
      return 0;
    return 1;
  endfunction

  // Idle cycles by cause, and those in which the MAC would have taken a beat
  function void print_idle(longint idle[NumPorts][IdleCauses], longint ready[NumPorts]);
    string line = "";
    foreach (IdleName[c]) line = {line, $sformatf(" | %s", IdleName[c])};
    $display("measure: top-%s idle cycles by cause%s", name, line);
    for (int p = 0; p < NumPorts; p++) begin
      longint total = 0;
      line = "";
      foreach (IdleName[c]) begin
        line = {line, $sformatf(" | %0d", idle[p][c])};
        total += idle[p][c];
      end
      $display("measure: top-%s idle port %0d, %0d cycles, %0d with the MAC ready%s", name, p,
               total, ready[p], line);
    end
  endfunction

  // frames sent in a line-rate test, and the mesh's bytes per (ingress, egress)
  int unsigned load_sent;
  bit          steer;
  longint      mesh_bytes[NumPorts][NumPorts];
  int          mesh_last [NumPorts];

  // Pick the egress port to which an ingress port has sent the fewest bytes,
  // ties in rotation. While steer is set, the frames that the peer holds
  // back for a paused priority do not count as sent.
  function int mesh_destination(int port);
    int best = -1;
    longint best_bytes = 0;
    for (int step = 1; step <= NumPorts; step++) begin
      int egress = (mesh_last[port] + step) % NumPorts;
      longint bytes = mesh_bytes[port][egress];
      if (egress == port) continue;
      if (steer) bytes -= env.rx[port].paused_bytes(egress, env.cycle);
      if (best < 0 || bytes < best_bytes) begin
        best = egress;
        best_bytes = bytes;
      end
    end
    mesh_last[port] = best;
    return best;
  endfunction

  // Draw the next frame of a port on priority 3 or 4, one in 16 of 69 B.
  // While steer is set, a priority that the peer pauses gives way to the
  // other one, so that a sender paused on one group keeps the line busy.
  function krn_frame load_frame(krn_load_e pattern, int port);
    int prio = 3 + $urandom % 2;
    int wire_len = (pattern == LoadMesh69 || load_sent % 16 == 5) ? 69 : -1;
    int egress;
    krn_frame frame;
    if (steer && env.rx[port].peer_paused(prio, env.cycle) &&
        !env.rx[port].peer_paused(7 - prio, env.cycle))
      prio = 7 - prio;
    if (pattern == LoadUniform)
      return traffic.make(port, traffic.other_port(port), wire_len, prio, prio);
    egress = mesh_destination(port);
    frame = traffic.make(port, 16'(1 << egress), wire_len, prio, prio);
    mesh_bytes[port][egress] += frame.length() + 24;
    return frame;
  endfunction

  // Fill the buffer with the data pauses held at every port, then release
  // them and let the ports settle. Random destinations at full load grow the
  // queues too slowly to reach the dynamic limits alone.
  //
  // The cells held grow after the release only while an egress port idles,
  // and the queues that the fill leaves keep the egress ports busy, so no
  // group need meet its dynamic limit again within the run. A port whose
  // groups both return to XON before its next PFC frame then sends no XOFF
  // after the release. The warm-up therefore waits until every port has
  // lifted the pauses of the fill with a PFC frame that gives priorities 3
  // and 4 a time of zero.
  task warm_up_filled(krn_ideal_switch ideal, longint least, longint most);
    int unsigned pfc_at_release[NumPorts];
    bit released[NumPorts];
    longint settled_after;
    bit steady = 0;
    env.wait_cycles(200);
    for (int p = 0; p < NumPorts; p++) tests.pfc_to_block(p, 8'h18, 16'hFFFF);
    ideal.egress_hold = 1;
    while (!every_port_xoff() && env.cycle < most) env.wait_cycles(1000);
    env.note($sformatf("buffer filled after %0d cycles, %0d frames sent", env.cycle, load_sent));
    for (int p = 0; p < NumPorts; p++) tests.pfc_to_block(p, 8'h18, 16'h0000);
    ideal.egress_hold = 0;

    // settle until every port has sent XON for both priorities
    settled_after = env.cycle + least;
    foreach (released[p]) begin
      pfc_at_release[p] = env.scoreboard.pfc_seen[p];
      released[p] = 0;
    end
    while (!steady && env.cycle < most) begin
      env.wait_cycles(1000);
      steady = env.cycle >= settled_after;
      for (int p = 0; p < NumPorts; p++) begin
        if (!released[p] && env.scoreboard.pfc_seen[p] != pfc_at_release[p] &&
            !env.scoreboard.pfc_carried_xoff[p]) begin
          released[p] = 1;
          env.note($sformatf("port %0d sent XON for priorities 3 and 4", p));
        end
        if (!released[p]) steady = 0;
      end
    end
    if (!steady)
      env.error($sformatf(
                "not every port sent XON after the pauses of the fill within %0d cycles", most));
  endtask

  // A mesh offers every egress port its line rate, so its queues stop growing
  // once they cover the spread of the arrivals, well below the dynamic limits.
  // The warm-up ends with the first block of 10,000 cycles in which the cells
  // held in the model set no new peak.
  task warm_up_mesh(longint least, longint most);
    int peak = 0;
    bit steady = 0;
    while (!steady && env.cycle < most) begin
      int block_peak = 0;
      for (int n = 0; n < 1000; n++) begin
        env.wait_cycles(10);
        if (model.used_cells > block_peak) block_peak = model.used_cells;
      end
      steady = env.cycle >= least && block_peak <= peak;
      env.note($sformatf("buffer peak %0d cells in the last 10,000 cycles, %0d before",
                         block_peak, peak));
      if (block_peak > peak) peak = block_peak;
    end
    if (!steady)
      env.error($sformatf("the buffer still reached new peaks after %0d cycles", most));
  endtask

  // Commit a shared limit for group 0 of every port, in the block and then in
  // the model. The block takes the new limit in the cycle in which BVALID of
  // the commit rises, a cycle or two before the model, so either XOFF state
  // is accepted for 64 cycles.
  task commit_group0(bit dynamic, int unsigned limit, int alpha_code);
    for (int p = 0; p < NumPorts; p++) begin
      env.write_reg(krn_regs::port_setting(p, krn_regs::SharedLimit), limit);
      env.write_reg(krn_regs::port_setting(p, krn_regs::GroupCtrl), {
                    24'd0, 4'(alpha_code), 3'd0, dynamic});
    end
    env.commit();
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.dynamic[0] = dynamic;
      model.port_cfg[p].live.shared_limit[0] = 20'(limit);
      model.open_xoff(p, 0, env.cycle + 64);
    end
    for (int p = 0; p < NumPorts; p++) model.update_xoff(p);
  endtask

  // Group 0 of every port holds no cell but the held one
  function bit only_held_cells();
    for (int p = 0; p < NumPorts; p++) if (model.group_use(p, 0) != 1) return 0;
    return 1;
  endfunction

  // Every port has started a data frame with group 0 settled in a state since a cycle
  function bit every_port_shown(bit xoff, longint since);
    for (int p = 0; p < NumPorts; p++) if (env.scoreboard.settled_at[p][0][xoff] < since) return 0;
    return 1;
  endfunction

  // Lossless round inside the measurement window
  //
  // Each port first sends one 64 B frame of priority 2, which is lossless in
  // group 0 and paused at its egress port, so group 0 of every port keeps a
  // cell. A static shared limit of one cell then puts group 0 of every port
  // into XOFF, and the group cannot leave it while the traffic goes on at
  // line rate. Once every port has started a data frame with the XOFF
  // settled in the model, and the peers have paused priority 3 long enough
  // for group 0 to hold only its held cell, the dynamic limit is committed
  // again. The group then returns to XON while no cell of it is charged or
  // freed, so the model's band does not cover the XON. From the round to the
  // end of the window the senders move to priority 4 while their peer pauses
  // priority 3, which lasts a link delay past the XON, to keep the line busy.
  task pfc_round(longint begin_at, longint deadline, int alpha_code);
    longint lowered = -1;
    longint restored = -1;
    longint xoff_shown = -1;
    longint xon_shown = -1;
    int unsigned xoff_before[NumPorts];
    int unsigned frames_before[NumPorts];
    krn_frame held[NumPorts];
    bit ready = 0;
    if (begin_at > env.cycle) env.wait_cycles(int'(begin_at - env.cycle));
    steer = 1;
    for (int p = 0; p < NumPorts; p++) begin
      xoff_before[p] = env.scoreboard.pfc_xoff_prio[p][3];
      frames_before[p] = env.scoreboard.pfc_seen[p];
    end

    // hold one cell of group 0 per port behind a pause of priority 2
    env.note("PFC round: one frame of priority 2 from every port held at its paused egress port");
    for (int p = 0; p < NumPorts; p++) tests.pfc_to_block(p, 8'h04, 16'hFFFF);
    while (!ready && env.cycle < deadline) begin
      env.wait_cycles(10);
      ready = 1;
      for (int p = 0; p < NumPorts; p++) if (!model.paused_at(p, 2, env.cycle)) ready = 0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      held[p] = tests.frame_of(p, (p + 1) % NumPorts, 2, 64);
      env.send(p, held[p]);
      load_sent++;
    end
    ready = 0;
    while (!ready && env.cycle < deadline) begin
      env.wait_cycles(10);
      ready = 1;
      for (int p = 0; p < NumPorts; p++) if (held[p].rx_end_cycle == 0) ready = 0;
    end

    // lower the limit until every port shows XOFF and group 0 holds only the held cell
    if (env.cycle < deadline) begin
      env.note("PFC round: group 0 of every port to a static shared limit of 1 cell");
      commit_group0(1'b0, 1, alpha_code);
      lowered = env.cycle;
      while (!(every_port_shown(1, lowered) && only_held_cells()) && env.cycle < deadline)
        env.wait_cycles(10);
      xoff_shown = env.cycle;
    end

    // restore the dynamic limit until every port shows XON
    if (env.cycle < deadline) begin
      commit_group0(1'b1, 20'hFFFFF, alpha_code);
      restored = env.cycle;
      while (!every_port_shown(0, restored) && env.cycle < deadline) env.wait_cycles(10);
      xon_shown = env.cycle;
    end
    for (int p = 0; p < NumPorts; p++) tests.pfc_to_block(p, 8'h04, 16'h0000);

    // report
    for (int p = 0; p < NumPorts; p++) begin
      $display(
          "measure: top-%s PFC round port %0d: %0d PFC frames, %0d with priority 3 in XOFF, XOFF shown at cycle %0d, XON at cycle %0d",
          name, p, env.scoreboard.pfc_seen[p] - frames_before[p],
          env.scoreboard.pfc_xoff_prio[p][3] - xoff_before[p],
          env.scoreboard.settled_at[p][0][1], env.scoreboard.settled_at[p][0][0]);
      if (lowered < 0 || env.scoreboard.settled_at[p][0][1] < lowered)
        env.error($sformatf(
                  "PFC round: port %0d started no data frame with group 0 settled in XOFF in the model",
                  p));
      else if (restored < 0 || env.scoreboard.settled_at[p][0][0] < restored)
        env.error($sformatf(
                  "PFC round: port %0d started no data frame with group 0 settled in XON again in the model",
                  p));
      if (env.scoreboard.pfc_xoff_prio[p][3] == xoff_before[p])
        env.error($sformatf("PFC round: port %0d sent no PFC frame with priority 3 in XOFF", p));
    end
    $display(
        "target: top-%s PFC round: limit lowered at cycle %0d, XOFF shown on every port and group 0 down to its held cell by cycle %0d, limit restored at cycle %0d, XON shown on every port by cycle %0d",
        name, lowered, xoff_shown, restored, xon_shown);
    if (env.cycle >= deadline) env.error("PFC round: not over by the end of the window");
  endtask

  // Every port at line rate on two lossless groups, beside an ideal switch
  //
  // The uniform pattern sends to random other ports, which oversubscribes an
  // egress port now and then, so PFC absorbs the excess and the measurement
  // starts once every port has reached the shared limit of a group in the
  // model and sent an XOFF. The mesh patterns send each frame to the port
  // to which its ingress has sent the fewest bytes, so every egress port is
  // offered its line rate within a few frames. An ideal output-queued switch
  // runs on the same frames beside the block.
  task line_rate(krn_load_e pattern);
    real gbps = (NumPorts > 4) ? 100.0 : 25.0;
    int unsigned headroom = tests.budget_headroom(gbps);
    int alpha_code = krn_pkg::AlphaCodeOne + 3;
    longint warmup_least = 20000;
    longint warmup_most = 400000;
    longint window = 100000;
    longint round_at = -1;
    longint start_bytes[NumPorts];
    longint ideal_start[NumPorts];
    longint start_in[NumPorts];
    longint start_out[NumPorts];
    longint ready_idle[NumPorts];
    longint idle[NumPorts][IdleCauses];
    longint start_pfc[NumPorts];
    longint start_cycle;
    longint warmup;
    longint drops;
    longint refused;
    longint lossy_drops;
    longint underruns;
    int unsigned sent_69 = 0;
    int unsigned peak;
    int unsigned xoff_frames = 0;
    bit feeding;
    bit measuring;
    real worst = 2.0;
    real mean = 0.0;
    real ideal_worst = 2.0;
    real ideal_mean = 0.0;
    real frames_worst = 2.0;
    real frames_in = 0.0;
    real frames_out = 0.0;
    // a 69 B frame takes 8 B of preamble and 12 B of gap on the line
    real frames_allowed = gbps * 3.125 / 8.0 / (69.0 + 20.0);
    krn_ideal_switch ideal;
    void'($value$plusargs("WINDOW=%d", window));
    void'($value$plusargs("WARMUP_LEAST=%d", warmup_least));
    void'($value$plusargs("WARMUP_MOST=%d", warmup_most));
    void'($value$plusargs("ALPHA_CODE=%d", alpha_code));
    void'($value$plusargs("PFC_ROUND_AT=%d", round_at));
    if (round_at < 0) round_at = window / 10;
    tests.start(gbps, 0);
    env.scoreboard.pfc_exact = 1;
    env.max_cycles = warmup_most + window + 800000;
    load_sent = 0;
    steer = 0;
    foreach (mesh_bytes[p, e]) mesh_bytes[p][e] = 0;
    foreach (mesh_last[p]) mesh_last[p] = p;

    // Set the groups as a deployment would. The dynamic limit with alpha 8
    // lets the 2 x NumPorts groups together take all but 1/(2 x NumPorts x 8 + 1)
    // of the shared pool, the headroom covers the 4 us link budget, and a
    // hysteresis of zero is the smallest the specification allows.
    lossless_setup(gbps, 4'b0011, 20'hFFFFF);
    // priority 2 joins group 0 for the held frames of the PFC round
    for (int p = 0; p < NumPorts; p++) model.port_cfg[p].live.prio_group[2] = 3'd0;
    for (int p = 0; p < NumPorts; p++)
    for (int g = 0; g < 2; g++) begin
      model.port_cfg[p].live.dynamic[g] = 1'b1;
      model.port_cfg[p].live.alpha_code[g] = 4'(alpha_code);
      model.port_cfg[p].live.hysteresis[g] = '0;
    end
    env.configure();
    ideal = new(model, NumPorts, DataBits / 8, gbps, env.link_delay);
    ideal.configure();
    env.note($sformatf(
             "%0d ports at %0.0fG, dynamic limit with alpha code %0d, headroom %0d cells, shared pool %0d cells",
             NumPorts,
             gbps,
             alpha_code,
             headroom,
             model.shared_pool()
             ));

    traffic.max_wire = 9216;
    traffic.small_percent = 30;
    feeding = 1;
    measuring = 0;
    foreach (idle[p, c]) idle[p][c] = 0;
    fork
      begin
        // keep every peer of the block and of the ideal switch supplied
        while (feeding) begin
          for (int p = 0; p < NumPorts; p++)
          while (env.rx[p].backlog() < 8 || ideal.backlog(p) < 8 ||
                 (steer && env.rx[p].ready_backlog(env.cycle) < 4 &&
                  env.rx[p].backlog() < 64)) begin
            krn_frame frame = load_frame(pattern, p);
            env.send(p, frame);
            ideal.push(p, frame, frame.prio);
            if (frame.wire_bytes() == 69) sent_69++;
            load_sent++;
          end
          env.wait_cycles(10);
        end
      end
      begin
        // step the ideal switch and sort the idle cycles of the block
        while (feeding) begin
          env.wait_cycles(1);
          ideal.step(env.cycle);
          if (measuring)
            for (int p = 0; p < NumPorts; p++)
            if (!env.vif.tx_tvalid[p]) idle[p][idle_cause(p)]++;
        end
      end
      begin
        if (pattern == LoadUniform) warm_up_filled(ideal, warmup_least, warmup_most);
        else warm_up_mesh(warmup_least, warmup_most);
        warmup = env.cycle;
        env.note($sformatf("warm-up over after %0d cycles, %0d frames sent", warmup, load_sent));

        // measure
        start_cycle = env.cycle;
        for (int p = 0; p < NumPorts; p++) begin
          start_bytes[p] = env.tx[p].wire_bytes;
          ideal_start[p] = ideal.tx_wire[p];
          start_pfc[p]   = env.scoreboard.pfc_seen[p];
          start_in[p]    = env.rx[p].frames_sent;
          start_out[p]   = env.tx[p].frames - env.scoreboard.pfc_seen[p];
          ready_idle[p]  = env.tx[p].ready_idle;
        end
        measuring = 1;
        fork
          for (longint done = 0; done < window; done += 10000) begin
            env.wait_cycles(int'((window - done < 10000) ? window - done : 10000));
            env.note($sformatf(
                     "measured %0d of %0d cycles, %0d frames sent, %0d matched",
                     env.cycle - start_cycle,
                     window,
                     load_sent,
                     env.scoreboard.matched
                     ));
          end
          pfc_round(start_cycle + round_at, start_cycle + window, alpha_code);
        join
        steer = 0;
        measuring = 0;
        for (int p = 0; p < NumPorts; p++) begin
          real cycles = env.cycle - start_cycle;
          real line = cycles * gbps * 3.125 / 8.0;
          real rate = (env.tx[p].wire_bytes - start_bytes[p]) / line;
          real ideal_rate = (ideal.tx_wire[p] - ideal_start[p]) / line;
          real taken = (env.rx[p].frames_sent - start_in[p]) / cycles;
          real left = (env.tx[p].frames - env.scoreboard.pfc_seen[p] - start_out[p]) / cycles;
          $display(
              "measure: top-%s egress port %0d at %0.2f%% of line rate, ideal switch %0.2f%%, %0d PFC frames sent",
              name, p, rate * 100.0, ideal_rate * 100.0, env.scoreboard.pfc_seen[p] - start_pfc[p]);
          if (pattern == LoadMesh69)
            $display(
                "measure: top-%s port %0d took in %0.4f and sent %0.4f frames per cycle, %0.2f%% of the %0.4f that 69 B frames allow",
                name, p, taken, left, left / frames_allowed * 100.0, frames_allowed);
          mean += rate / NumPorts;
          ideal_mean += ideal_rate / NumPorts;
          frames_in += taken;
          frames_out += left;
          if (rate < worst) worst = rate;
          if (ideal_rate < ideal_worst) ideal_worst = ideal_rate;
          if (left / frames_allowed < frames_worst) frames_worst = left / frames_allowed;
          ready_idle[p] = env.tx[p].ready_idle - ready_idle[p];
        end
        print_idle(idle, ready_idle);
        feeding = 0;
      end
    join

    // drain and count the losses
    tests.finish_traffic(800000);
    counter_sum(krn_regs::CntDropPfc, drops);
    counter_sum(krn_regs::CntDiscAlloc, refused);
    counter_sum(krn_regs::CntUnderrun, underruns);
    lossy_drops = 0;
    for (int number = krn_regs::CntDropShared; number <= 12; number++) begin
      longint value;
      counter_sum(number, value);
      lossy_drops += value;
    end
    check_headroom_peak(4'b0011, headroom, peak);
    for (int p = 0; p < NumPorts; p++)
      xoff_frames += env.scoreboard.pfc_xoff_prio[p][3] + env.scoreboard.pfc_xoff_prio[p][4];
    $display(
        "target: top-%s egress rate worst %0d.%02d%%, mean %0.2f%% of line rate over %0d cycles at %0.0fG after %0d cycles of warm-up (goal 99%%)",
        name, int'($floor(worst * 100.0)), int'($floor(worst * 10000.0)) % 100, mean * 100.0,
        window, gbps, warmup);
    if (pattern == LoadMesh69)
      $display(
          "target: top-%s frames sent worst port %0.2f%% of the rate that 69 B frames allow, %0.4f frames per cycle taken in and %0.4f sent in total (goal 99%%)",
          name, frames_worst * 100.0, frames_in, frames_out);
    $display(
        "measure: top-%s ideal output-queued switch on the same frames worst %0.2f%%, mean %0.2f%%, %0d drops",
        name, ideal_worst * 100.0, ideal_mean * 100.0, ideal.drops);
    $display("measure: top-%s %0d PFC frames sent with priority 3 or 4 in XOFF", name,
             xoff_frames);
    $display(
        "target: top-%s PFC drops %0d, DISC_ALLOC %0d, other drops %0d, UNDERRUN %0d (goal 0)",
        name, drops, refused, lossy_drops, underruns);
    $display("target: top-%s peak headroom %0d cells of %0d configured per lossless group", name,
             peak, headroom);

    // The uniform pattern is held to the rate on the large build only,
    // because random destinations leave the 4 small ports short of load.
    if (pattern == LoadMesh69) begin
      if (frames_worst < 0.99)
        env.error($sformatf("frames sent %0.2f%% of the rate of 69 B frames on the worst port",
                            frames_worst * 100.0));
    end else if ((pattern != LoadUniform || NumPorts > 4) && worst < 0.99)
      env.error($sformatf("egress rate %0.2f%% of line rate on the worst port", worst * 100.0));
    if (drops + refused + lossy_drops != 0)
      env.error($sformatf("%0d frames lost", drops + refused + lossy_drops));
    if (env.scoreboard.matched != load_sent || env.scoreboard.dropped_maybe != 0)
      env.error($sformatf(
                "%0d frames sent, %0d matched, %0d uncertain frames dropped",
                load_sent,
                env.scoreboard.matched,
                env.scoreboard.dropped_maybe
                ));
    if (sent_69 == 0) env.error("no frame of 69 B was sent");
  endtask

  // An empty free shared pool puts every lossless group into XOFF
  //
  // Port 0 fills a shared pool of 1,000 cells towards paused port 3 under a
  // static limit it never reaches. Ports 1 and 2 hold no cell, yet their
  // group must go XOFF with the pool and come back to XON when it refills.
  task pool_xoff();
    int unsigned pool = 1000;
    int unsigned headroom = tests.budget_headroom(25.0);
    longint waited = 0;
    int unsigned xoff_before[NumPorts];
    tests.start(25.0, 0);
    model.glb_cfg.global_reserve = 20'(Cfg.num_cells - pool - NumPorts * headroom);
    lossless_setup(25.0, 4'b0001, 20'hFFFFF);
    env.configure();
    env.note($sformatf(
             "shared pool %0d cells, static shared limit %0d, headroom %0d",
             model.shared_pool(),
             model.port_cfg[0].live.shared_limit[0],
             headroom
             ));

    // fill the pool from port 0 towards paused port 3
    tests.pfc_to_block(3, 8'h08, 16'hFFFF);
    env.wait_cycles(200);
    repeat (90) env.send(0, tests.frame_of(0, 3, 3, 1024));
    while (model.free_shared_pool() != 0 && waited < 100000) begin
      env.wait_cycles(100);
      waited += 100;
    end
    if (model.free_shared_pool() != 0)
      env.error($sformatf("the free shared pool still holds %0d cells", model.free_shared_pool()));
    env.wait_cycles(2000);

    // every other port's group follows the pool
    for (int p = 1; p < 3; p++) begin
      env.note($sformatf(
               "port %0d: model XOFF %0d, shared use %0d, %0d PFC frames with priority 3 in XOFF",
               p,
               model.xoff[p][0],
               model.shared_use[p][0],
               env.scoreboard.pfc_xoff_prio[p][3]
               ));
      if (!model.xoff[p][0])
        env.error($sformatf("the model holds port %0d group 0 in XON with the pool empty", p));
      if (env.scoreboard.pfc_xoff_prio[p][3] == 0)
        env.error($sformatf("port %0d sent no XOFF for priority 3 with the pool empty", p));
    end

    // release port 3, and the pool and every group recover
    tests.pfc_to_block(3, 8'h08, 0);
    tests.finish_traffic(200000);
    for (int p = 0; p < 3; p++)
      if (model.xoff[p][0]) env.error($sformatf("port %0d group 0 still XOFF after the drain", p));
  endtask

  // Set REPL_XOFF of one port in the block and the model
  task set_repl_xoff(int port, int unsigned copies);
    model.port_cfg[port].live.repl_xoff = 16'(copies);
    env.write_reg(krn_regs::port_setting(port, krn_regs::ReplXoff), copies);
  endtask

  // Wait for the model to put group 0 of port 0 into XOFF
  task wait_model_xoff(string phase, output longint cycle);
    longint waited = 0;
    while (!model.xoff[0][0] && waited < 200000) begin
      env.wait_cycles(1);
      waited++;
    end
    cycle = env.cycle;
    if (!model.xoff[0][0]) env.error($sformatf("%s: the model never put group 0 of port 0 into XOFF", phase));
  endtask

  // Check port 0 while its descriptors hold group 0 in XOFF
  task check_desc_hold(string phase, int unsigned xoff_before);
    logic [31:0] value;
    env.note($sformatf(
             "%s: %0d copies hold descriptors in the model, shared use %0d, headroom use %0d, free shared pool %0d, %0d frames wait at the peer",
             phase,
             model.desc_used[0],
             model.shared_use[0][0],
             model.head_use[0][0],
             model.free_shared_pool(),
             env.rx[0].backlog()
             ));
    if (!model.port_cause[0] || model.shared_use[0][0] >= model.shared_limit(0, 0) ||
        model.free_shared_pool() == 0)
      env.error($sformatf("%s: group 0 is not held by descriptors alone in the model", phase));
    if (env.scoreboard.pfc_xoff_prio[0][3] == xoff_before)
      env.error($sformatf("%s: port 0 sent no PFC frame with priority 3 in XOFF", phase));
    if (env.rx[0].backlog() == 0)
      env.error($sformatf("%s: the peer of port 0 holds no frame, so its pause is not seen", phase));

    // compare the live state, and expect no cell in headroom while the shared limit is far
    if (!model.port_cause_open[0]) begin
      env.read_reg(krn_regs::port_status(0, krn_regs::PfcState), value);
      if (value[8] != model.xoff[0][0])
        env.error($sformatf("%s: PFC_STATE of port 0 shows group 0 %s, the model %s", phase,
                            krn_scoreboard::state_name(value[8]),
                            krn_scoreboard::state_name(model.xoff[0][0])));
    end
    env.read_reg(krn_regs::port_status(0, krn_regs::HeadroomUse), value);
    if (value != model.head_use[0][0])
      env.error($sformatf("%s: HEADROOM_USE[0] of port 0 is %0d, the model %0d", phase, value,
                          model.head_use[0][0]));
    env.read_reg(krn_regs::port_status(0, krn_regs::SharedUse), value);
    if (value != model.shared_use[0][0])
      env.error($sformatf("%s: SHARED_USE[0] of port 0 is %0d, the model %0d", phase, value,
                          model.shared_use[0][0]));
  endtask

  // Descriptors of port 0 held at paused ports until they no longer cover the lossless headroom
  //
  // The static shared limit is never reached and the free shared pool never
  // empties, so only the descriptor count can put group 0 into XOFF. Unicast
  // frames hold one descriptor each and multicast frames to three ports hold
  // three. REPL_XOFF is set out of reach.
  task desc_xoff();
    int unsigned headroom = tests.budget_headroom(25.0);
    int unsigned descs = Cfg.descs_per_port;
    int unsigned most = descs - headroom;
    int unsigned unicast_count = most + 300;
    int unsigned multicast_count = most / 3 + 200;
    int unsigned xoff_before;
    int held_at_xoff;
    longint xoff_cycle;
    tests.start(25.0, 0);
    env.max_cycles = 500000;
    env.scoreboard.pfc_exact = 1;
    lossless_setup(25.0, 4'b0001, 20'hFFFFF);
    env.configure();
    set_repl_xoff(0, 16'hFFFF);
    env.commit();
    if (unicast_count >= descs) unicast_count = descs - 1;
    if (3 * multicast_count >= descs) multicast_count = (descs - 1) / 3;
    env.note($sformatf(
             "%0d descriptors and a lossless headroom of %0d cells on port 0, XOFF once more than %0d copies hold descriptors",
             descs,
             headroom,
             most
             ));

    // send unicast frames to paused port 1
    env.note($sformatf("%0d unicast frames of 64 B to port 1, priority 3 paused there", unicast_count));
    tests.pfc_to_block(1, 8'h08, 16'hFFFF);
    env.wait_cycles(300);
    xoff_before = env.scoreboard.pfc_xoff_prio[0][3];
    for (int n = 0; n < unicast_count; n++) env.send(0, tests.frame_of(0, 1, 3, 64));
    wait_model_xoff("unicast", xoff_cycle);
    held_at_xoff = model.desc_used[0];
    env.note($sformatf("unicast: the model puts group 0 into XOFF at cycle %0d with %0d copies held",
                       xoff_cycle, held_at_xoff));
    if (held_at_xoff != int'(most) + 1)
      env.error($sformatf("unicast: model XOFF with %0d copies held, expected %0d", held_at_xoff,
                          most + 1));
    env.wait_cycles(3000);
    check_desc_hold("unicast", xoff_before);
    tests.pfc_to_block(1, 8'h08, 0);
    tests.finish_traffic(200000);
    if (model.xoff[0][0]) env.error("unicast: group 0 of port 0 still XOFF after the drain");

    // send multicast frames to paused ports 1 to 3
    env.note($sformatf("%0d multicast frames of 64 B to ports 1 to 3, priority 3 paused at all three",
                       multicast_count));
    for (int p = 1; p < NumPorts; p++) tests.pfc_to_block(p, 8'h08, 16'hFFFF);
    env.wait_cycles(300);
    xoff_before = env.scoreboard.pfc_xoff_prio[0][3];
    for (int n = 0; n < multicast_count; n++)
      env.send(0, traffic.make(0, all_ports() & ~16'h0001, 64, 3, 3));
    wait_model_xoff("multicast", xoff_cycle);
    held_at_xoff = model.desc_used[0];
    env.note($sformatf("multicast: the model puts group 0 into XOFF at cycle %0d with %0d copies held",
                       xoff_cycle, held_at_xoff));
    if (held_at_xoff <= int'(most) || held_at_xoff > int'(most) + NumPorts - 1)
      env.error($sformatf("multicast: model XOFF with %0d copies held, expected %0d to %0d",
                          held_at_xoff, most + 1, most + NumPorts - 1));
    env.wait_cycles(3000);
    check_desc_hold("multicast", xoff_before);
    for (int p = 1; p < NumPorts; p++) tests.pfc_to_block(p, 8'h08, 0);
    tests.finish_traffic(200000);
    if (model.xoff[0][0]) env.error("multicast: group 0 of port 0 still XOFF after the drain");

    $display("target: top-%s %0d PFC frames of port 0 with priority 3 in XOFF, %0d PFC frames explained, %0d settled states matched by the last PFC frame",
             name, env.scoreboard.pfc_xoff_prio[0][3], env.scoreboard.pfc_explained,
             env.scoreboard.settled_checks);
    if (env.scoreboard.settled_checks == 0) env.error("no settled XOFF state was checked");
  endtask

  // Copies of port 0 waiting for replication above REPL_XOFF
  //
  // Each multicast frame of port 0 leaves three copies, which the replication
  // queue enqueues one per cycle. At a REPL_XOFF of 3 no XOFF may follow, at
  // 2 and 0 the copies of a frame pass it for a few cycles, and at 0 a burst
  // at stream rate keeps copies waiting for most of its length. The shared
  // limit, the free shared pool and the descriptors stay far away.
  task repl_xoff();
    logic [15:0] fan_out = all_ports() & ~16'h0001;
    int unsigned limits[3] = '{3, 2, 0};
    int unsigned isolated = 30;
    int unsigned burst = 300;
    int unsigned xoff_frames[4];
    int unsigned xoff_start;
    tests.start(25.0, 0);
    env.max_cycles = 400000;
    env.scoreboard.pfc_exact = 1;
    lossless_setup(25.0, 4'b0001, 20'hFFFFF);
    env.configure();

    // send single frames at each limit
    foreach (limits[i]) begin
      set_repl_xoff(0, limits[i]);
      env.commit();
      env.wait_cycles(300);
      xoff_start = env.scoreboard.pfc_xoff_prio[0][3];
      env.note($sformatf("REPL_XOFF %0d on port 0, %0d multicast frames of 64 B to ports 1 to 3, 600 cycles apart",
                         limits[i], isolated));
      repeat (isolated) begin
        env.send(0, traffic.make(0, fan_out, 64, 3, 3));
        env.wait_cycles(600);
      end
      while (!env.rx[0].idle()) env.wait_cycles(100);
      env.wait_cycles(2000);
      xoff_frames[i] = env.scoreboard.pfc_xoff_prio[0][3] - xoff_start;
      env.note($sformatf("REPL_XOFF %0d: port 0 sent %0d PFC frames with priority 3 in XOFF",
                         limits[i], xoff_frames[i]));
    end

    // send a burst at stream rate with REPL_XOFF still at 0
    xoff_start = env.scoreboard.pfc_xoff_prio[0][3];
    env.note($sformatf("REPL_XOFF 0 on port 0, a burst of %0d multicast frames of 64 B at stream rate",
                       burst));
    env.rx[0].gbps = 60.0;
    repeat (burst) env.send(0, traffic.make(0, fan_out, 64, 3, 3));
    while (!env.rx[0].idle()) env.wait_cycles(100);
    env.rx[0].gbps = 25.0;
    env.wait_cycles(3000);
    xoff_frames[3] = env.scoreboard.pfc_xoff_prio[0][3] - xoff_start;
    env.note($sformatf("burst: port 0 sent %0d PFC frames with priority 3 in XOFF", xoff_frames[3]));
    tests.finish_traffic(200000);

    $display("target: top-%s PFC frames of port 0 with priority 3 in XOFF: %0d at REPL_XOFF 3, %0d at 2, %0d at 0, %0d in the burst, %0d PFC frames explained, %0d settled states matched by the last PFC frame",
             name, xoff_frames[0], xoff_frames[1], xoff_frames[2], xoff_frames[3],
             env.scoreboard.pfc_explained, env.scoreboard.settled_checks);
    if (xoff_frames[2] + xoff_frames[3] == 0)
      env.error("port 0 sent no XOFF for waiting copies, the cause was not reached");
    if (env.scoreboard.settled_checks == 0) env.error("no settled XOFF state was checked");
  endtask

  // XOFF state of a lossless group by the XOFF and XON rules alone, alpha 8
  function bit spec_xoff(int shared, int head, int free_pool, bit was_xoff);
    int limit = free_pool * 8;
    if (shared >= limit || free_pool == 0) return 1;
    if (shared + head < limit && head == 0) return 0;
    return was_xoff;
  endfunction

  // Admission's XOFF bits of every port against the expected states
  task expect_xoff_bits(string step, logic [NumPorts-1:0][1:0] expected);
    for (int p = 0; p < NumPorts; p++) begin
      logic [31:0] state;
      env.read_reg(krn_regs::port_status(p, krn_regs::PfcState), state);
      if (state[9:8] != expected[p])
        env.error($sformatf("%s: port %0d XOFF bits %b, expected %b", step, p, state[9:8],
                            expected[p]));
      for (int g = 0; g < 2; g++)
        if (model.xoff[p][g] != expected[p][g])
          env.error($sformatf("%s: the model holds port %0d group %0d in %s", step, p, g,
                              model.xoff[p][g] ? "XOFF" : "XON"));
    end
  endtask

  // Send one frame and wait until the block is quiet again
  task send_alone(int ingress, krn_frame frame);
    env.send(ingress, frame);
    while (frame.rx_end_cycle == 0) env.wait_cycles(1);
    env.wait_cycles(300);
  endtask

  // Group counters of every port against the model, with the split in doubt.
  // On a quiet block the XOFF bits also follow from the block's own counts.
  task check_split(string step, int unsigned pool, ref int unsigned checks, ref int worst);
    logic [31:0] shared[NumPorts][krn_pkg::NumGroups];
    logic [31:0] head[NumPorts][2];
    logic [31:0] state[NumPorts];
    logic [31:0] free_cells;
    int free_pool = int'(pool);
    env.read_reg(krn_regs::FreeCells, free_cells);
    for (int p = 0; p < NumPorts; p++) begin
      env.read_reg(krn_regs::port_status(p, krn_regs::PfcState), state[p]);
      for (int g = 0; g < krn_pkg::NumGroups; g++) begin
        env.read_reg(krn_regs::port_status(p, krn_regs::SharedUse + 4 * g), shared[p][g]);
        free_pool -= int'(shared[p][g]);
        if (g < 2) env.read_reg(krn_regs::port_status(p, krn_regs::HeadroomUse + 4 * g), head[p][g]);
      end
    end
    if (int'(free_cells) - int'(model.glb_cfg.global_reserve) < free_pool)
      free_pool = int'(free_cells) - int'(model.glb_cfg.global_reserve);
    if (free_pool < 0) free_pool = 0;

    for (int p = 0; p < NumPorts; p++)
      for (int g = 0; g < 2; g++) begin
        int apart = int'(head[p][g]) - model.head_use[p][g];
        bit own = int'(shared[p][g]) >= 8 * free_pool || free_pool == 0 || head[p][g] != 0;
        checks++;
        if (apart < 0) apart = -apart;
        if (apart > worst) worst = apart;
        if (int'(shared[p][g] + head[p][g]) != model.shared_use[p][g] + model.head_use[p][g] ||
            int'(head[p][g]) < model.head_least(p, g) || int'(head[p][g]) > model.head_most(p, g))
          env.error($sformatf(
                    "%s: port %0d group %0d SHARED_USE %0d HEADROOM_USE %0d, model %0d in all with headroom %0d to %0d",
                    step, p, g, shared[p][g], head[p][g],
                    model.shared_use[p][g] + model.head_use[p][g], model.head_least(p, g),
                    model.head_most(p, g)));
        model.settle_lags();
        if (model.shared_use[p][g] < model.shared_least[p][g] ||
            model.shared_use[p][g] > model.shared_most[p][g])
          env.error($sformatf("%s: port %0d group %0d shared use %0d in the model outside its range %0d to %0d",
                              step, p, g, model.shared_use[p][g], model.shared_least[p][g],
                              model.shared_most[p][g]));
        if (state[p][8+g] != own)
          env.error($sformatf("%s: port %0d group %0d %s with shared use %0d, headroom %0d and %0d cells free",
                              step, p, g, state[p][8+g] ? "XOFF" : "XON", shared[p][g], head[p][g],
                              free_pool));
        if (!model.xoff_seen(p, g, state[p][8+g], 1))
          env.error($sformatf("%s: port %0d group %0d %s, the model has %s", step, p, g,
                              state[p][8+g] ? "XOFF" : "XON", model.xoff[p][g] ? "XOFF" : "XON"));
      end
  endtask

  // XOFF and XON at the end of the free shared pool and at a dynamic limit
  //
  // Priorities 3 and 4 are lossless on every port in groups 0 and 1, on
  // dynamic limits with alpha 8 and a hysteresis of zero, in a shared pool of
  // 400 cells. The first part moves one cell at a time, so the block's counts
  // settle between steps and each state follows from the rules alone. The
  // second part fills the pool from every port at once and drains it again.
  task xon_pool_edge();
    int unsigned pool = 400;
    int unsigned headroom = tests.budget_headroom(25.0);
    int rounds = 6;
    int shared = 0;
    int free_pool;
    int unsigned checks = 0;
    int worst = 0;
    int doubt = 0;
    logic [NumPorts-1:0][1:0] expected = '0;
    int unsigned pfc_before;
    int single_prios[3] = '{1, 2, 5};
    void'($value$plusargs("ROUNDS=%d", rounds));
    tests.start(25.0, 0);
    env.max_cycles = 2000000;
    model.glb_cfg.global_reserve = 20'(Cfg.num_cells - pool - 2 * NumPorts * headroom);
    lossless_setup(25.0, 4'b0011, 20'hFFFFF);
    for (int p = 0; p < NumPorts; p++)
    for (int g = 0; g < 2; g++) begin
      model.port_cfg[p].live.dynamic[g] = 1'b1;
      model.port_cfg[p].live.alpha_code[g] = 4'(krn_pkg::AlphaCodeOne + 3);
      model.port_cfg[p].live.hysteresis[g] = '0;
    end
    env.configure();
    env.note($sformatf("shared pool %0d cells, alpha 8, hysteresis 0, headroom %0d",
                       model.shared_pool(), headroom));

    // hold lossy cells at port 3 and group 0 of port 0 at port 1
    tests.pfc_to_block(3, 8'h27, 16'hFFFF);
    tests.pfc_to_block(1, 8'h08, 16'hFFFF);
    env.wait_cycles(300);
    repeat (22) env.send(2, tests.frame_of(2, 3, 0, 1028));
    foreach (single_prios[i]) env.send(2, tests.frame_of(2, 3, single_prios[i], 64));
    while (!env.rx[2].idle()) env.wait_cycles(100);
    env.wait_cycles(500);
    free_pool = int'(pool) - 22 * 16 - 3;
    if (model.free_shared_pool() != free_pool)
      env.error($sformatf("free shared pool %0d in the model, %0d expected", model.free_shared_pool(),
                          free_pool));
    expect_xoff_bits("lossy cells held", expected);

    // single cells of group 0 up to its dynamic limit
    env.note($sformatf("group 0 of port 0 climbs to 8 x %0d", free_pool));
    while (!expected[0][0]) begin
      pfc_before = env.scoreboard.pfc_xoff_prio[0][3];
      send_alone(0, tests.frame_of(0, 1, 3, 64));
      shared++;
      free_pool--;
      expected[0][0] = spec_xoff(shared, 0, free_pool, 0);
      expect_xoff_bits($sformatf("cell %0d of group 0", shared), expected);
      if ((env.scoreboard.pfc_xoff_prio[0][3] != pfc_before) != expected[0][0])
        env.error($sformatf("cell %0d of group 0: %0d PFC frames with priority 3 in XOFF",
                            shared, env.scoreboard.pfc_xoff_prio[0][3] - pfc_before));
    end
    env.note($sformatf("XOFF at shared use %0d with %0d cells free", shared, free_pool));

    // one freed lossy cell raises the limit by 8 and brings XON
    pfc_before = env.scoreboard.pfc_seen[0];
    tests.pfc_to_block(3, 8'h02, 0);
    env.wait_cycles(600);
    free_pool++;
    expected[0][0] = spec_xoff(shared, 0, free_pool, 1);
    expect_xoff_bits("one lossy cell freed", expected);
    if (expected[0][0] || env.scoreboard.pfc_seen[0] == pfc_before)
      env.error("no XON at the dynamic limit");

    // one more cell of group 0 meets the lower limit
    send_alone(0, tests.frame_of(0, 1, 3, 64));
    shared++;
    free_pool--;
    expected[0][0] = spec_xoff(shared, 0, free_pool, 0);
    expect_xoff_bits("group 0 past the limit again", expected);

    // lossy cells empty the pool, and every group goes XOFF with the last
    while (free_pool > 0) begin
      send_alone(2, tests.frame_of(2, 3, 0, 64));
      free_pool--;
      for (int p = 0; p < NumPorts; p++)
        for (int g = 0; g < 2; g++)
          expected[p][g] = spec_xoff((p == 0 && g == 0) ? shared : 0, 0, free_pool, expected[p][g]);
      expect_xoff_bits($sformatf("lossy cell with %0d cells free", free_pool), expected);
    end
    begin
      krn_frame refused = tests.frame_of(2, 3, 0, 64);
      fork expect_drop(refused); join_none
      send_alone(2, refused);
    end

    // one freed cell lets every empty group go XON and keeps group 0 of port 0 in XOFF
    for (int i = 1; i < 3; i++) begin
      tests.pfc_to_block(3, 8'(1 << single_prios[i]), 0);
      env.wait_cycles(600);
      free_pool++;
      for (int p = 0; p < NumPorts; p++)
        for (int g = 0; g < 2; g++)
          expected[p][g] = spec_xoff((p == 0 && g == 0) ? shared : 0, 0, free_pool, expected[p][g]);
      expect_xoff_bits($sformatf("lossy cell freed, %0d cells free", free_pool), expected);
    end
    check_split("single cells", pool, checks, worst);
    tests.pfc_to_block(3, 8'h27, 0);
    tests.pfc_to_block(1, 8'h08, 0);
    tests.finish_traffic(200000);
    expect_xoff_bits("after the drain", '0);

    // every port fills the pool at once behind paused priorities, then drains
    for (int r = 0; r < rounds; r++) begin
      for (int p = 0; p < NumPorts; p++) tests.pfc_to_block(p, 8'h18, 16'hFFFF);
      env.wait_cycles(200);
      for (int n = 0; n < 30; n++)
        for (int p = 0; p < NumPorts; p++) begin
          int prio = 3 + $urandom % 2;
          env.send(p, traffic.make(p, traffic.other_port(p), 64 + $urandom % 1200, prio, prio));
        end
      env.wait_cycles(6000);
      for (int p = 0; p < NumPorts; p++)
        for (int g = 0; g < 2; g++)
          if (model.head_most(p, g) - model.head_least(p, g) > doubt)
            doubt = model.head_most(p, g) - model.head_least(p, g);
      env.note($sformatf("round %0d: free shared pool %0d in the model", r,
                         model.free_shared_pool()));
      check_split($sformatf("round %0d", r), pool, checks, worst);
      for (int p = 0; p < NumPorts; p++) tests.pfc_to_block(p, 8'h18, 16'h0000);
      env.wait_cycles(3000 + $urandom % 3000);
    end
    tests.finish_traffic(400000);
    $display(
        "measure: top-%s %0d group checks, headroom use at most %0d cells from the model, doubt at most %0d cells",
        name, checks, worst, doubt);
  endtask

  // Reserves moved between ports in one commit while frames flow
  //
  // Port 0 takes the lossy minimum reserve of port 3, and GLOBAL_RESERVE takes over the one of
  // port 2. Both sets give the same shared pool, and any mix of the two in force empties it,
  // which puts every lossless group into XOFF. A mix that lasts a cycle or two may never reach
  // a PFC frame, which carries the state at its start, so the XOFF state itself is counted.
  task commit_reserve_swap();
    int unsigned moved = 4000;
    int unsigned taken_over = 6000;
    int unsigned changes_before;
    int pool_before;
    tests.start(25.0, 0);
    lossless_setup(25.0, 4'b0001, 20'hFFFFF);
    model.port_cfg[3].live.min_reserve[4] = 20'(moved);
    model.port_cfg[2].live.min_reserve[4] = 20'(taken_over);
    env.configure();
    pool_before = model.shared_pool();
    env.note($sformatf("shared pool %0d cells before and after the commit", pool_before));

    // lossless frames on every port and lossy frames of port 1 across the commit
    for (int n = 0; n < 40; n++) begin
      for (int p = 0; p < NumPorts; p++) begin
        env.send(p, tests.frame_of(p, (p + 1) % NumPorts, 3, 64 + $urandom % 1400));
        if (p == 1) env.send(p, tests.frame_of(p, (p + 2) % NumPorts, 0, 64 + $urandom % 1400));
      end
    end
    env.wait_cycles(500);
    changes_before = xoff_changes;
    env.write_reg(krn_regs::port_setting(0, krn_regs::MinReserve + 16), 32'(moved));
    env.write_reg(krn_regs::port_setting(3, krn_regs::MinReserve + 16), 32'h0);
    env.write_reg(krn_regs::port_setting(2, krn_regs::MinReserve + 16), 32'h0);
    env.write_reg(krn_regs::GlobalReserve, 32'(model.glb_cfg.global_reserve) + taken_over);
    env.commit();
    env.note("reserves moved");
    model.port_cfg[0].live.min_reserve[4] = 20'(moved);
    model.port_cfg[3].live.min_reserve[4] = 20'h0;
    model.port_cfg[2].live.min_reserve[4] = 20'h0;
    model.glb_cfg.global_reserve += 20'(taken_over);
    if (model.shared_pool() != pool_before)
      env.error($sformatf("the new set gives a pool of %0d cells", model.shared_pool()));

    // lossy frames of every port with the new reserves
    for (int n = 0; n < 20; n++)
      for (int p = 0; p < NumPorts; p++)
        env.send(p, tests.frame_of(p, (p + 1) % NumPorts, 0, 64 + $urandom % 1400));
    tests.finish_traffic(200000);
    if (xoff_changes != changes_before)
      env.error($sformatf("%0d XOFF changes of lossless groups during and after the commit",
                          xoff_changes - changes_before));
    for (int p = 0; p < NumPorts; p++)
      if (env.scoreboard.pfc_xoff_prio[p][3] != 0)
        env.error($sformatf("port %0d sent %0d PFC frames with priority 3 in XOFF", p,
                            env.scoreboard.pfc_xoff_prio[p][3]));
  endtask

  // Lossless multicast from every port to all others, one egress port paused
  task mc_xoff();
    int unsigned headroom = tests.budget_headroom(25.0);
    int unsigned count = 150;
    int held = NumPorts - 1;
    int unsigned copies = 0;
    int unsigned peak;
    longint waited = 0;
    longint drops;
    longint refused;
    longint repl;
    bit all_xoff = 0;
    tests.start(25.0, 0);
    env.max_cycles = 800000;
    lossless_setup(25.0, 4'b0001, 200);
    env.configure();

    // pause priority 3 at the last port, which blocks multicast queue 9 there
    tests.pfc_to_block(held, 8'h08, 16'hFFFF);
    env.wait_cycles(300);
    env.note($sformatf(
             "%0d multicast frames from every port to all others, port %0d paused, headroom %0d",
             count,
             held,
             headroom
             ));
    traffic.max_wire = 1518;
    for (int n = 0; n < count; n++)
      for (int p = 0; p < NumPorts; p++) begin
        env.send(p, traffic.make(p, all_ports() & ~16'(1 << p), -1, 3, 3));
        copies += NumPorts - 1;
      end

    // wait for an XOFF from the block to the peer of every port whose copies are held
    while (!all_xoff && waited < 100000) begin
      env.wait_cycles(1000);
      waited += 1000;
      all_xoff = 1;
      for (int p = 0; p < NumPorts; p++)
      if (p != held && env.scoreboard.pfc_xoff_prio[p][3] == 0) all_xoff = 0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      env.note($sformatf(
               "port %0d sent %0d PFC frames with priority 3 in XOFF, model headroom peak %0d",
               p,
               env.scoreboard.pfc_xoff_prio[p][3],
               model.head_peak[p][0]
               ));
      if (p != held && env.scoreboard.pfc_xoff_prio[p][3] == 0)
        env.error($sformatf("port %0d never sent XOFF while its copies were held", p));
    end

    // hold the pause a little longer, then release and drain
    env.wait_cycles(5000);
    tests.pfc_to_block(held, 8'h08, 0);
    tests.finish_traffic(600000);
    counter_sum(krn_regs::CntDropPfc, drops);
    counter_sum(krn_regs::CntDiscAlloc, refused);
    counter_sum(12, repl);
    check_headroom_peak(4'b0001, headroom, peak);
    $display("target: top-%s PFC drops %0d, DROP_REPL %0d, DISC_ALLOC %0d (goal 0)", name, drops,
             repl, refused);
    $display("target: top-%s peak headroom %0d cells of %0d configured", name, peak, headroom);
    if (drops + repl + refused != 0) env.error("lossless multicast frames were lost");
    if (env.scoreboard.matched != copies || env.scoreboard.dropped_maybe != 0)
      env.error($sformatf(
                "%0d copies expected, %0d matched, %0d uncertain frames dropped",
                copies,
                env.scoreboard.matched,
                env.scoreboard.dropped_maybe
                ));
  endtask

  // Lossy frames of one port held at a paused queue until DESC_RESERVE is reached
  task desc_drop();
    int unsigned descs = Cfg.descs_per_port;
    int unsigned reserve = 2500 + $urandom % 1000;
    int unsigned last_admit = descs - reserve;
    int unsigned bulk = last_admit - 40;
    int unsigned late_count = 200;
    int unsigned admitted = 0;
    int unsigned dropped = 0;
    int unsigned sent = 0;
    krn_frame held[$];
    tests.start(25.0, 0);
    env.max_cycles = 400000;
    model.port_cfg[0].live.desc_reserve = 20'(reserve);
    env.configure();
    env.note($sformatf(
             "DESC_RESERVE %0d of %0d descriptors on port 0, frame %0d is the last one admitted",
             reserve,
             descs,
             last_admit
             ));

    // fill queue 0 of port 1 short of the reserve at line rate
    tests.pfc_to_block(1, 8'h01, 16'hFFFF);
    env.wait_cycles(300);
    for (int n = 0; n < bulk; n++) begin
      krn_frame frame = tests.frame_of(0, 1, 0, 64);
      held.push_back(frame);
      env.send(0, frame);
    end
    sent = bulk;
    admitted = bulk;
    while (!env.rx[0].idle()) env.wait_cycles(100);
    env.wait_cycles(500);
    env.expect_counter(0, krn_regs::CntAdmit, "ADMIT", admitted);
    env.expect_counter(0, krn_regs::CntDropDesc, "DROP_DESC", 0);

    // then one frame at a time across the reserve
    for (int n = 0; n < 80; n++) begin
      krn_frame frame = tests.frame_of(0, 1, 0, 64 + $urandom % 64);
      bit admit = descs - admitted - 1 >= reserve;
      env.send(0, frame);
      sent++;
      if (admit) admitted++;
      else begin
        dropped++;
        expect_drop(frame);
      end
      while (!env.rx[0].idle()) env.wait_cycles(10);
      env.wait_cycles(300);
      if (n % 10 == 9) env.note($sformatf("%0d frames admitted, %0d dropped", admitted, dropped));
      env.expect_counter(0, krn_regs::CntAdmit, "ADMIT", admitted);
      env.expect_counter(0, krn_regs::CntDropDesc, "DROP_DESC", dropped);
    end

    // a burst to the paused and to a free port, all of it dropped
    fork
      watch_starts();
    join_none
    for (int n = 0; n < late_count; n++) begin
      krn_frame frame = tests.frame_of(0, 1 + n % 2, n % 2 ? 2 : 0, 64 + $urandom % 1454);
      env.send(0, frame);
      drop_q.push_back(frame);
    end
    sent += late_count;
    dropped += late_count;
    while (!env.rx[0].idle()) env.wait_cycles(100);
    watching = 0;
    env.wait_cycles(1000);
    if (drop_q.size() != 0)
      env.error($sformatf("%0d frames of the burst never started", drop_q.size()));
    env.note($sformatf("burst of %0d frames sent, %0d dropped in all", late_count, dropped));
    env.expect_counter(0, krn_regs::CntDropDesc, "DROP_DESC", dropped);
    env.expect_counter(0, krn_regs::CntDiscAlloc, "DISC_ALLOC", 0);
    env.expect_counter(0, krn_regs::CntAdmit, "ADMIT", admitted);

    // release and drain
    tests.pfc_to_block(1, 8'h01, 0);
    tests.finish_traffic(200000);
    env.expect_counter(0, krn_regs::CntDropDesc, "DROP_DESC", dropped);
    env.expect_counter(0, krn_regs::CntDiscAlloc, "DISC_ALLOC", 0);
    env.expect_counter(0, krn_regs::CntRxFrames, "RX_FRAMES", sent);
    if (env.scoreboard.matched != admitted)
      env.error($sformatf("%0d frames matched, %0d admitted", env.scoreboard.matched, admitted));
  endtask

  // Multicast from port 0 to every other port, lossless then lossy
  task mc_fanout();
    real gbps = (NumPorts > 4) ? 100.0 : 25.0;
    int unsigned headroom = tests.budget_headroom(gbps);
    logic [15:0] others = all_ports() & ~16'h0001;
    int held = NumPorts - 1;
    int unsigned queue_limit = 120;
    int unsigned lossless_count = 60;
    int unsigned limit_count = 40;
    int unsigned flood_count = 600;
    int unsigned expected = 0;
    int unsigned delivered = 0;
    int unsigned lost = 0;
    int unsigned partial = 0;
    int unsigned fifo_cells = (NumPorts > 4) ? 32 : 8;
    int unsigned predicted_partial = 0;
    int unsigned seen_partial = 0;
    int unsigned seen_whole = 0;
    int unsigned seen_admitted = 0;
    int depth_low;
    int depth_high;
    logic [31:0] depth;
    logic [31:0] peak_depth;
    int unsigned largest = 0;
    int unsigned peak_bound;
    longint admit_before;
    longint queue_before;
    longint admit_after;
    longint repl;
    longint queue;
    longint other_drops;
    longint span;
    real most;
    real fewest;
    krn_frame flood[$];
    krn_frame limited[$];
    tests.start(gbps, 0);
    env.max_cycles = 600000;
    lossless_setup(gbps, 4'b0001, 400);
    env.configure();

    // lossless multicast long enough to replicate at line rate, lossy unicast background
    env.note($sformatf(
             "%0d lossless multicast frames of 1,000 to 9,216 B from port 0 to %0d ports",
             lossless_count,
             NumPorts - 1
             ));
    for (int n = 0; n < lossless_count; n++) begin
      env.send(0, traffic.make(0, others, 1000 + $urandom % 8217, 3, 3));
      expected += NumPorts - 1;
      for (int p = 1; p < NumPorts; p++) begin
        env.send(p, traffic.make(p, traffic.other_port(p), -1, 1, 1));
        expected++;
      end
    end
    tests.finish_traffic(300000);
    env.expect_counter(0, krn_regs::CntDropPfc, "DROP_PFC", 0);
    env.expect_counter(0, 12, "DROP_REPL", 0);
    env.note($sformatf(
             "lossless phase: %0d PFC frames with XOFF from port 0, %0d of %0d frames matched",
             env.scoreboard.pfc_xoff_prio[0][3],
             env.scoreboard.matched,
             expected
             ));
    if (env.scoreboard.matched != expected)
      env.error($sformatf("%0d copies matched, expected %0d", env.scoreboard.matched, expected));

    // make port 0 lossy, so a replication backlog raises no XOFF
    model.port_cfg[0].live.lossless = '0;
    env.write_reg(krn_regs::port_setting(0, krn_regs::Lossless), 32'd0);
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.queue_limit[8] = 20'(queue_limit);
      env.write_reg(krn_regs::port_setting(p, krn_regs::QueueLimit + 4 * 8), queue_limit);
    end
    env.commit();
    env.wait_cycles(200);

    // lossy multicast into queue 8, held at the last port until its limit
    env.note($sformatf(
             "%0d lossy multicast frames with priority 1 paused at port %0d, QUEUE_LIMIT[8] %0d",
             limit_count,
             held,
             queue_limit
             ));
    env.read_counter(0, krn_regs::CntAdmit, admit_before);
    env.read_counter(0, krn_regs::CntDropQueue, queue_before);
    model.queue_charge.enabled = 1;
    tests.pfc_to_block(held, 8'h02, 16'hFFFF);
    env.wait_cycles(300);
    for (int n = 0; n < limit_count; n++) begin
      krn_frame frame = traffic.make(0, others, 600 + $urandom % 900, 1, 1);
      limited.push_back(frame);
      env.send(0, frame);
      for (int p = 1; p < NumPorts; p++)
      if (n % 4 == 0) env.send(p, traffic.make(p, traffic.other_port(p), -1, 5, 5));
    end
    while (!env.senders_idle()) env.wait_cycles(100);
    env.wait_cycles(2000);

    // the held queue holds the copies the model let in
    foreach (limited[i])
      if (limited[i].admitted && !limited[i].may_drop && !limited[i].expect_ports[held])
        predicted_partial++;
    held_depth(limited, held, depth_low, depth_high);
    env.read_reg(krn_regs::port_status(held, krn_regs::QueueDepth + 4 * 8), depth);
    env.note($sformatf(
             "model: %0d frames at the queue limit, %0d uncertain, %0d admitted without the copy to port %0d",
             model.count_drop[0][DropQueue],
             model.count_drop_maybe[0][DropQueue],
             predicted_partial,
             held
             ));
    env.note($sformatf(
             "port %0d QUEUE_DEPTH[8] is %0d, model %0d..%0d", held, depth, depth_low, depth_high));
    if (model.count_drop[0][DropQueue] == 0)
      env.error("the model dropped no frame at the queue limit, the limit was not reached");
    if (predicted_partial == 0)
      env.error("the model kept no frame without its held copy, no partial drop was tried");
    if (int'(depth) < depth_low || int'(depth) > depth_high)
      env.error($sformatf(
                "port %0d QUEUE_DEPTH[8] is %0d while paused, model %0d..%0d",
                held,
                depth,
                depth_low,
                depth_high
                ));

    // A check passes at a depth of the limit less one. The cells of the one
    // sending port admitted and not yet counted come on top: the rest of the
    // frame deciding and 7 cells in the count pipeline (4 with 4 beats a cell).
    foreach (limited[i]) if (limited[i].cells() > largest) largest = limited[i].cells();
    peak_bound = queue_limit - 1 + largest + ((NumPorts > 4) ? 7 : 4);
    env.read_reg(krn_regs::port_status(held, krn_regs::QueuePeak + 4 * 8), peak_depth);
    $display("target: top-%s port %0d QUEUE_PEAK[8] %0d with QUEUE_LIMIT %0d, bound %0d (frames of up to %0d cells)",
             name, held, peak_depth, queue_limit, peak_bound, largest);
    if (peak_depth > peak_bound)
      env.error($sformatf(
                "port %0d QUEUE_PEAK[8] %0d past the bound of %0d", held, peak_depth, peak_bound));
    tests.pfc_to_block(held, 8'h02, 0);
    tests.finish_traffic(300000);
    env.read_counter(0, krn_regs::CntDropQueue, queue);
    env.read_counter(0, krn_regs::CntAdmit, admit_after);
    env.expect_counter(0, 12, "DROP_REPL", 0);
    env.expect_counter(0, krn_regs::CntDropShared, "DROP_SHARED", 0);
    env.expect_counter(0, krn_regs::CntDropDesc, "DROP_DESC", 0);

    // copies as the model decided them, and each short frame counted once
    foreach (limited[i]) begin
      int sent_copies = copies_sent(limited[i]);
      if (sent_copies == 0) seen_whole++;
      else begin
        seen_admitted++;
        if (sent_copies < limited[i].copies) seen_partial++;
      end
      for (int e = 0; e < NumPorts; e++) begin
        if (!limited[i].dest[e]) continue;
        if (limited[i].sent_ports[e] && !limited[i].expect_ports[e])
          env.error($sformatf(
                    "%s: copy to port %0d left although its queue was past the limit",
                    limited[i].describe(),
                    e
                    ));
        if (!limited[i].sent_ports[e] && limited[i].expect_ports[e] && !limited[i].copy_uncertain(
                e
            ))
          env.error($sformatf("%s: copy to port %0d never left", limited[i].describe(), e));
      end
    end
    $display(
        "measure: top-%s %0d of %0d frames lost some copies at the queue limit, %0d lost every copy",
        name, seen_partial, limit_count, seen_whole);
    $display("target: top-%s DROP_QUEUE %0d for %0d short frames, ADMIT %0d for %0d kept frames",
             name, queue - queue_before, seen_partial + seen_whole, admit_after - admit_before,
             seen_admitted);
    if (queue - queue_before != seen_partial + seen_whole)
      env.error($sformatf(
                "DROP_QUEUE rose by %0d, %0d frames lost copies at the queue limit",
                queue - queue_before,
                seen_partial + seen_whole
                ));
    if (admit_after - admit_before != seen_admitted)
      env.error($sformatf(
                "ADMIT rose by %0d, %0d frames left with at least one copy",
                admit_after - admit_before,
                seen_admitted
                ));
    if (seen_partial == 0) env.error("no frame lost only some of its copies at the queue limit");

    model.queue_charge.enabled = 0;

    // short lossy multicast at line rate with no queue limit, more copies than one per cycle
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.queue_limit[8] = 20'hFFFFF;
      env.write_reg(krn_regs::port_setting(p, krn_regs::QueueLimit + 4 * 8), 32'hFFFFF);
    end
    env.commit();
    env.wait_cycles(200);
    fork
      watch_starts();
    join_none
    env.note($sformatf("%0d lossy multicast frames of 64 to 69 B from port 0", flood_count));
    for (int n = 0; n < flood_count; n++) begin
      krn_frame frame = traffic.make(0, others, 64 + $urandom % 6, 1, 1);
      flood.push_back(frame);
      env.send(0, frame);
      uncertain_q.push_back(frame);
      if (n % 8 == 0)
        for (int p = 1; p < NumPorts; p++)
        env.send(p, traffic.make(p, traffic.other_port(p), -1, 5, 5));
    end
    while (!env.rx[0].idle()) env.wait_cycles(10);
    watching = 0;
    tests.finish_traffic(300000);

    // every copy or none of each frame
    foreach (flood[i]) begin
      int sent_copies = copies_sent(flood[i]);
      if (sent_copies == flood[i].copies) delivered++;
      else if (sent_copies == 0) lost++;
      else begin
        partial++;
        if (partial <= 5)
          env.error($sformatf(
                    "%s left on %0d of %0d ports", flood[i].describe(), sent_copies, flood[i].copies
                    ));
      end
    end
    span = flood[flood.size()-1].rx_end_cycle - flood[0].rx_start_cycle;
    env.read_counter(0, 12, repl);
    env.expect_counter(0, krn_regs::CntDropQueue, "DROP_QUEUE", queue);
    counter_sum(krn_regs::CntDropDesc, other_drops);

    // one copy per cycle, a replication queue of two copies per port, and the
    // frames admitted but not yet replicated
    most   = (span + 2.0 * NumPorts) / (NumPorts - 1) + 1 + fifo_cells + 16;
    fewest = 0.9 * span / (NumPorts - 1) - 3;
    if (fewest > flood_count) fewest = flood_count;
    $display(
        "measure: top-%s %0d of %0d short multicast frames replicated over %0d cycles, %0d lost, %0d partial",
        name, delivered, flood_count, span, lost, partial);
    $display("target: top-%s DROP_REPL %0d for %0d lost frames, %0d to %0.0f frames replicated",
             name, repl, lost, int'(fewest), most);
    if (repl != lost)
      env.error($sformatf("DROP_REPL is %0d, %0d lossy multicast frames were lost", repl, lost));
    if (other_drops != 0) env.error($sformatf("DROP_DESC is %0d", other_drops));
    if (delivered > most || delivered < fewest)
      env.error($sformatf(
                "%0d frames replicated over %0d cycles, expected %0d to %0.0f",
                delivered,
                span,
                int'(fewest),
                most
                ));
  endtask

  // Multicast into queue 8 at its limit on a paused port and on a port that unicast oversubscribes
  task mc_queue_limit();
    int unsigned queue_limit = 120;
    int unsigned frame_count = 150;
    int busy = 2;
    int held = NumPorts - 1;
    logic [15:0] others = all_ports() & ~16'h0001;
    int unsigned cut_sure[NumPorts];
    int unsigned cut_maybe[NumPorts];
    int unsigned cut_seen[NumPorts];
    int unsigned seen_partial = 0;
    int unsigned seen_whole = 0;
    int unsigned seen_admitted = 0;
    int unsigned largest = 0;
    int unsigned peak_bound;
    logic [31:0] peak_depth;
    longint admit_before;
    longint queue_before;
    longint admit_after;
    longint queue_after;
    krn_frame limited[$];
    tests.start(25.0, 0);
    env.max_cycles = 400000;
    for (int p = 0; p < NumPorts; p++) model.port_cfg[p].live.queue_limit[8] = 20'(queue_limit);
    env.configure();
    env.read_counter(0, krn_regs::CntAdmit, admit_before);
    env.read_counter(0, krn_regs::CntDropQueue, queue_before);
    model.queue_charge.enabled = 1;

    // hold queue 8 of the last port, oversubscribe port 2 with unicast on priority 5
    tests.pfc_to_block(held, 8'h02, 16'hFFFF);
    env.wait_cycles(300);
    env.note($sformatf(
             "%0d lossy multicast frames from port 0, QUEUE_LIMIT[8] %0d, port %0d paused, port %0d oversubscribed",
             frame_count,
             queue_limit,
             held,
             busy
             ));
    for (int n = 0; n < frame_count; n++) begin
      krn_frame frame = traffic.make(0, others, 600 + $urandom % 900, 1, 1);
      limited.push_back(frame);
      env.send(0, frame);
      for (int p = 1; p < NumPorts; p++)
      if (p != busy) env.send(p, traffic.make(p, 16'(1 << busy), 1000 + $urandom % 500, 5, 5));
    end
    while (!env.senders_idle()) env.wait_cycles(100);
    env.wait_cycles(2000);

    // count the model's cuts per port and check the peak of the oversubscribed port
    foreach (cut_sure[e]) begin
      cut_sure[e]  = 0;
      cut_maybe[e] = 0;
      cut_seen[e]  = 0;
    end
    foreach (limited[i]) begin
      if (limited[i].cells() > largest) largest = limited[i].cells();
      for (int e = 1; e < NumPorts; e++)
      if (!limited[i].expect_ports[e]) cut_sure[e]++;
      else if (limited[i].copy_uncertain(e)) cut_maybe[e]++;
    end
    for (int e = 1; e < NumPorts; e++)
      env.note($sformatf(
               "model: port %0d copies surely cut %0d, uncertain %0d", e, cut_sure[e], cut_maybe[e]));
    if (cut_sure[busy] + cut_maybe[busy] == 0)
      env.error($sformatf("the model found the queue of port %0d below its limit for every copy", busy));
    if (cut_sure[held] == 0)
      env.error($sformatf("the model cut no copy to port %0d, its queue never reached the limit", held));
    peak_bound = queue_limit - 1 + largest + ((NumPorts > 4) ? 7 : 4);
    env.read_reg(krn_regs::port_status(busy, krn_regs::QueuePeak + 4 * 8), peak_depth);
    $display("target: top-%s port %0d QUEUE_PEAK[8] %0d with QUEUE_LIMIT %0d, bound %0d", name,
             busy, peak_depth, queue_limit, peak_bound);
    if (peak_depth > peak_bound)
      env.error($sformatf(
                "port %0d QUEUE_PEAK[8] %0d past the bound of %0d", busy, peak_depth, peak_bound));
    tests.pfc_to_block(held, 8'h02, 0);
    tests.finish_traffic(300000);
    env.read_counter(0, krn_regs::CntDropQueue, queue_after);
    env.read_counter(0, krn_regs::CntAdmit, admit_after);

    // check the copies against the model, and count each short frame once
    foreach (limited[i]) begin
      int sent_copies = copies_sent(limited[i]);
      if (sent_copies == 0) seen_whole++;
      else begin
        seen_admitted++;
        if (sent_copies < limited[i].copies) seen_partial++;
      end
      for (int e = 1; e < NumPorts; e++) begin
        if (!limited[i].sent_ports[e]) cut_seen[e]++;
        if (limited[i].sent_ports[e] && !limited[i].expect_ports[e])
          env.error($sformatf(
                    "%s: copy to port %0d left although its queue was past the limit",
                    limited[i].describe(),
                    e
                    ));
        if (!limited[i].sent_ports[e] && limited[i].expect_ports[e] &&
            !limited[i].copy_uncertain(e))
          env.error($sformatf("%s: copy to port %0d never left", limited[i].describe(), e));
      end
    end
    for (int e = 1; e < NumPorts; e++)
      $display("measure: top-%s port %0d lost %0d of %0d copies at the queue limit", name, e,
               cut_seen[e], frame_count);
    $display("target: top-%s DROP_QUEUE %0d for %0d short frames, ADMIT %0d for %0d kept frames",
             name, queue_after - queue_before, seen_partial + seen_whole,
             admit_after - admit_before, seen_admitted);
    if (cut_seen[busy] == 0) env.error($sformatf("no copy to port %0d was cut", busy));
    if (queue_after - queue_before != seen_partial + seen_whole)
      env.error($sformatf(
                "DROP_QUEUE rose by %0d, %0d frames lost copies at the queue limit",
                queue_after - queue_before,
                seen_partial + seen_whole
                ));
    if (admit_after - admit_before != seen_admitted)
      env.error($sformatf(
                "ADMIT rose by %0d, %0d frames left with at least one copy",
                admit_after - admit_before,
                seen_admitted
                ));
  endtask

  // Set REPL_FULL of one port in the block and the model
  task set_repl_full(int port, int unsigned copies);
    model.port_cfg[port].live.repl_full = 16'(copies);
    env.write_reg(krn_regs::port_setting(port, krn_regs::ReplFull), copies);
  endtask

  // Copies of the frames of a list, sorted into whole, lost and partial frames
  function void tally(krn_frame frames[$], output int unsigned whole, output int unsigned lost);
    whole = 0;
    lost  = 0;
    foreach (frames[i]) begin
      int sent_copies = copies_sent(frames[i]);
      if (sent_copies == frames[i].copies) whole++;
      else if (sent_copies == 0) lost++;
      else
        env.error($sformatf(
                  "%s left on %0d of %0d ports", frames[i].describe(), sent_copies, frames[i].copies
                  ));
    end
  endfunction

  // Lossy multicast from port 0 against its replication limit
  //
  // The model can name each dropped frame only at a REPL_FULL of zero, which
  // an empty replicator meets, and above the copies that 16 waiting frames
  // can hold, which no backlog meets. Between the two the model's limit does
  // not follow the replication queue, so the run at stream rate checks the
  // counts and whole-frame outcome only.
  task mc_repl_fill();
    logic [15:0] fan_out = all_ports() & ~16'h0001;
    int unsigned never_full = model.repl_frames * (NumPorts - 1) + 1;
    int unsigned fill_limit = 1;
    int unsigned multicast_count = 60;
    int unsigned flood_count = 400;
    int unsigned unicast = 0;
    int unsigned whole;
    int unsigned lost;
    longint repl_before;
    longint admit_before;
    longint repl_after;
    longint admit_after;
    longint value;
    krn_frame dropped[$];
    krn_frame kept[$];
    krn_frame flood[$];
    krn_frame wide[$];
    tests.start(25.0);
    env.max_cycles = 400000;
    model.repl_rule = 1;

    // port 0 drops every lossy multicast frame, port 1 none
    set_repl_full(0, 0);
    set_repl_full(1, never_full);
    env.commit();
    env.wait_cycles(200);
    env.note($sformatf(
             "REPL_FULL 0 on port 0 and %0d on port 1, %0d lossy multicast frames from each",
             never_full,
             multicast_count
             ));
    for (int n = 0; n < multicast_count; n++) begin
      krn_frame frame = traffic.make(0, fan_out, 64 + $urandom % 1455, 1, 1);
      dropped.push_back(frame);
      env.send(0, frame);
      if (n % 3 == 0) begin
        env.send(0, traffic.make(0, 16'(1 << (1 + n % (NumPorts - 1))), -1, 1, 1));
        unicast++;
      end
      frame = traffic.make(1, all_ports() & ~16'h0002, 64 + $urandom % 1455, 1, 1);
      kept.push_back(frame);
      env.send(1, frame);
    end
    tests.finish_traffic(200000);
    foreach (dropped[i])
      if (dropped[i].admitted || dropped[i].may_drop)
        env.error($sformatf("the model did not predict the drop of %s", dropped[i].describe()));
    foreach (kept[i])
      if (!kept[i].admitted || kept[i].may_drop)
        env.error($sformatf("the model did not predict the admission of %s", kept[i].describe()));
    tally(dropped, whole, lost);
    if (whole != 0) env.error($sformatf("%0d multicast frames of port 0 left the block", whole));
    tally(kept, whole, lost);
    if (lost != 0) env.error($sformatf("%0d multicast frames of port 1 were lost", lost));
    for (int p = 0; p < 2; p++)
      env.expect_counter(p, krn_regs::CntDropRepl, "DROP_REPL", model.count_drop[p][DropRepl],
                         model.count_drop[p][DropRepl] + model.count_drop_maybe[p][DropRepl]);
    $display("target: top-%s DROP_REPL of port 0 predicted %0d for %0d multicast frames, ADMIT %0d for %0d unicast frames",
             name, model.count_drop[0][DropRepl], multicast_count, model.count_admit[0], unicast);
    if (model.count_drop[0][DropRepl] != multicast_count || model.count_admit[0] != unicast)
      env.error("the model did not drop exactly the multicast frames of port 0");

    // short frames at stream rate build a backlog against a limit of one copy
    set_repl_full(0, fill_limit);
    env.commit();
    env.wait_cycles(200);
    env.rx[0].gbps = 60.0;
    env.read_counter(0, krn_regs::CntDropRepl, repl_before);
    env.read_counter(0, krn_regs::CntAdmit, admit_before);
    env.note($sformatf(
             "REPL_FULL %0d on port 0, %0d multicast frames of 64 to 69 B at stream rate",
             fill_limit,
             flood_count
             ));
    for (int n = 0; n < flood_count; n++) begin
      krn_frame frame = traffic.make(0, fan_out, 64 + $urandom % 6, 1, 1);
      flood.push_back(frame);
      env.send(0, frame);
    end
    tests.finish_traffic(200000);
    tally(flood, whole, lost);
    env.read_counter(0, krn_regs::CntDropRepl, repl_after);
    env.read_counter(0, krn_regs::CntAdmit, admit_after);
    $display("measure: top-%s %0d of %0d frames lost at REPL_FULL %0d, %0d replicated",
             name, lost, flood_count, fill_limit, whole);
    $display("target: top-%s DROP_REPL rose by %0d for %0d lost frames, ADMIT by %0d for %0d kept",
             name, repl_after - repl_before, lost, admit_after - admit_before, whole);
    if (repl_after - repl_before != lost)
      env.error($sformatf("DROP_REPL rose by %0d, %0d frames were lost", repl_after - repl_before,
                          lost));
    if (admit_after - admit_before != whole)
      env.error($sformatf("ADMIT rose by %0d, %0d frames were replicated",
                          admit_after - admit_before, whole));

    // the same burst above any backlog the replicator can hold loses nothing
    set_repl_full(0, never_full);
    env.commit();
    env.wait_cycles(200);
    env.read_counter(0, krn_regs::CntDropRepl, repl_before);
    env.note($sformatf("REPL_FULL %0d on port 0, %0d more frames at stream rate", never_full,
                       flood_count));
    for (int n = 0; n < flood_count; n++) begin
      krn_frame frame = traffic.make(0, fan_out, 64 + $urandom % 6, 1, 1);
      wide.push_back(frame);
      env.send(0, frame);
    end
    tests.finish_traffic(200000);
    foreach (wide[i])
      if (!wide[i].admitted || wide[i].may_drop)
        env.error($sformatf("the model did not predict the admission of %s", wide[i].describe()));
    tally(wide, whole, lost);
    env.read_counter(0, krn_regs::CntDropRepl, value);
    $display("target: top-%s %0d of %0d frames replicated with REPL_FULL %0d, DROP_REPL rose by %0d (goal 0)",
             name, whole, flood_count, never_full, value - repl_before);
    if (lost != 0 || value != repl_before)
      env.error($sformatf("%0d frames lost, DROP_REPL rose by %0d", lost, value - repl_before));
    env.rx[0].gbps = 25.0;
  endtask
endclass

`include "krn_tests_ecn.svh"
