// Top-level tests of traffic patterns and multicast load

typedef class krn_tests_ecn;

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
      "uniform", "large_uniform": uniform();
      "large_mc_fanout": mc_fanout();
      "mc_xoff": mc_xoff();
      "desc_drop": desc_drop();
      "mc_repl_fill": mc_repl_fill();
      "pool_xoff": pool_xoff();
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
        model.port_cfg[p].prio_group[3+g] = 3'(g);
        model.port_cfg[p].lossless[g] = 1'b1;
        model.port_cfg[p].shared_limit[g] = 20'(shared_limit);
        model.port_cfg[p].headroom[g] = 20'(headroom);
        model.port_cfg[p].hysteresis[g] = 20'd32;
      end
      model.port_cfg[p].quanta_inc = model.quanta_inc_value(gbps);
      model.port_cfg[p].refresh = 16'h1000;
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

  function void print_idle(longint idle[NumPorts][IdleCauses]);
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
      $display("measure: top-%s idle port %0d, %0d cycles%s", name, p, total, line);
    end
  endfunction

  // Unicast at line rate from every port to random other ports
  //
  // Random destinations oversubscribe an egress port now and then, so the
  // traffic rides on two lossless groups and PFC absorbs the excess. The
  // measurement starts once every port has reached the shared limit of a
  // group in the model and sent an XOFF, so the buffer is in its steady state.
  // An ideal output-queued switch runs on the same frames beside the block.
  task uniform();
    real gbps = (NumPorts > 4) ? 100.0 : 25.0;
    int unsigned headroom = tests.budget_headroom(gbps);
    int alpha_code = krn_pkg::AlphaCodeOne + 3;
    longint warmup_least = 20000;
    longint warmup_most = 400000;
    longint window = 100000;
    longint start_bytes[NumPorts];
    longint ideal_start[NumPorts];
    longint idle[NumPorts][IdleCauses];
    longint start_pfc[NumPorts];
    longint xoff_settle[NumPorts];
    longint start_cycle;
    longint warmup;
    longint drops;
    longint refused;
    longint lossy_drops;
    longint underruns;
    int unsigned sent = 0;
    int unsigned sent_69 = 0;
    int unsigned peak;
    int unsigned xoff_frames = 0;
    bit feeding;
    bit measuring;
    bit steady;
    real worst = 2.0;
    real mean = 0.0;
    real ideal_worst = 2.0;
    real ideal_mean = 0.0;
    krn_ideal_switch ideal;
    void'($value$plusargs("WINDOW=%d", window));
    void'($value$plusargs("ALPHA_CODE=%d", alpha_code));
    tests.start(gbps, 0);
    env.max_cycles = warmup_most + window + 800000;

    // Set the groups as a deployment would. The dynamic limit with alpha 8
    // lets the 2 x NumPorts groups together take all but 1/(2 x NumPorts x 8 + 1)
    // of the shared pool, the headroom covers the 4 us link budget, and a
    // hysteresis of zero is the smallest the specification allows.
    lossless_setup(gbps, 4'b0011, 20'hFFFFF);
    for (int p = 0; p < NumPorts; p++)
    for (int g = 0; g < 2; g++) begin
      model.port_cfg[p].dynamic[g] = 1'b1;
      model.port_cfg[p].alpha_code[g] = 4'(alpha_code);
      model.port_cfg[p].hysteresis[g] = '0;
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
        // keep every peer of the block and of the ideal switch supplied, one frame in 16 of 69 B
        while (feeding) begin
          for (int p = 0; p < NumPorts; p++)
          while (env.rx[p].backlog() < 8 || ideal.backlog(p) < 8) begin
            int prio = 3 + $urandom % 2;
            int wire_len = (sent % 16 == 5) ? 69 : -1;
            krn_frame frame = traffic.make(p, traffic.other_port(p), wire_len, prio, prio);
            env.send(p, frame);
            ideal.push(p, frame, frame.prio);
            if (wire_len == 69) sent_69++;
            sent++;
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
        // Fill the buffer with the data pauses held at every port, then
        // release them and let the ports settle. Random destinations at full
        // load grow the queues too slowly to reach the dynamic limits alone.
        env.wait_cycles(200);
        for (int p = 0; p < NumPorts; p++) tests.pfc_to_block(p, 8'h18, 16'hFFFF);
        ideal.egress_hold = 1;
        while (!every_port_xoff() && env.cycle < warmup_most) env.wait_cycles(1000);
        env.note($sformatf("buffer filled after %0d cycles, %0d frames sent", env.cycle, sent));
        for (int p = 0; p < NumPorts; p++) tests.pfc_to_block(p, 8'h18, 16'h0000);
        ideal.egress_hold = 0;

        // settle until every port has again sent XOFF
        steady = 0;
        warmup = env.cycle + warmup_least;
        foreach (xoff_settle[p]) xoff_settle[p] = env.scoreboard.pfc_xoff_prio[p][3] +
            env.scoreboard.pfc_xoff_prio[p][4];
        while (!steady && env.cycle < warmup_most) begin
          env.wait_cycles(5000);
          steady = env.cycle >= warmup;
          for (int p = 0; p < NumPorts; p++)
          if (env.scoreboard.pfc_xoff_prio[p][3] + env.scoreboard.pfc_xoff_prio[p][4] ==
              xoff_settle[p])
            steady = 0;
        end
        warmup = env.cycle;
        if (!steady)
          env.error($sformatf(
                    "not every port sent XOFF after the buffer filled within %0d cycles",
                    warmup_most
                    ));
        env.note($sformatf("warm-up over after %0d cycles, %0d frames sent", warmup, sent));

        // measure
        start_cycle = env.cycle;
        for (int p = 0; p < NumPorts; p++) begin
          start_bytes[p] = env.tx[p].wire_bytes;
          ideal_start[p] = ideal.tx_wire[p];
          start_pfc[p]   = env.scoreboard.pfc_seen[p];
        end
        measuring = 1;
        for (longint done = 0; done < window; done += 10000) begin
          env.wait_cycles(int'((window - done < 10000) ? window - done : 10000));
          env.note($sformatf(
                   "measured %0d of %0d cycles, %0d frames sent, %0d matched",
                   env.cycle - start_cycle,
                   window,
                   sent,
                   env.scoreboard.matched
                   ));
        end
        measuring = 0;
        for (int p = 0; p < NumPorts; p++) begin
          real line = (env.cycle - start_cycle) * gbps * 3.125 / 8.0;
          real rate = (env.tx[p].wire_bytes - start_bytes[p]) / line;
          real ideal_rate = (ideal.tx_wire[p] - ideal_start[p]) / line;
          $display(
              "measure: top-%s egress port %0d at %0.2f%% of line rate, ideal switch %0.2f%%, %0d PFC frames sent",
              name, p, rate * 100.0, ideal_rate * 100.0, env.scoreboard.pfc_seen[p] - start_pfc[p]);
          mean += rate / NumPorts;
          ideal_mean += ideal_rate / NumPorts;
          if (rate < worst) worst = rate;
          if (ideal_rate < ideal_worst) ideal_worst = ideal_rate;
        end
        print_idle(idle);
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
    if (NumPorts > 4 && worst < 0.99)
      env.error($sformatf("egress rate %0.2f%% of line rate on the worst port", worst * 100.0));
    if (drops + refused + lossy_drops != 0)
      env.error($sformatf("%0d frames lost", drops + refused + lossy_drops));
    if (env.scoreboard.matched != sent || env.scoreboard.dropped_maybe != 0)
      env.error($sformatf(
                "%0d frames sent, %0d matched, %0d uncertain frames dropped",
                sent,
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
             model.port_cfg[0].shared_limit[0],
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
    model.port_cfg[3].min_reserve[4] = 20'(moved);
    model.port_cfg[2].min_reserve[4] = 20'(taken_over);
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
    model.port_cfg[0].min_reserve[4] = 20'(moved);
    model.port_cfg[3].min_reserve[4] = 20'h0;
    model.port_cfg[2].min_reserve[4] = 20'h0;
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
    model.port_cfg[0].desc_reserve = 20'(reserve);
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

    // port 0 lossy from now on, so a replication backlog raises no XOFF
    model.port_cfg[0].lossless = '0;
    env.write_reg(krn_regs::port_setting(0, krn_regs::Lossless), 32'd0);
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].queue_limit[8] = 20'(queue_limit);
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
      model.port_cfg[p].queue_limit[8] = 20'hFFFFF;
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

  // Set REPL_FULL of one port in the block and the model
  task set_repl_full(int port, int unsigned copies);
    model.port_cfg[port].repl_full = 16'(copies);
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
  // can hold, which no backlog meets. Between the two the specification gives
  // no time at which a frame enters the replicator, so the run at stream rate
  // checks the counts and whole-frame outcome only.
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
