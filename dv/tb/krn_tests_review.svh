// Top-level PFC mode, fairness and throughput tests

typedef class krn_tests_commit;
typedef class krn_tests_limit;
typedef class krn_tests_headroom;

class krn_tests_review;
  krn_tests   tests;
  krn_env     env;
  krn_model   model;
  krn_traffic traffic;
  string      name;
  real        speeds  [2];
  bit         waive_peer_runout;

  // state shared with forked feeders
  krn_frame   fed     [$];
  bit         feeding;
  bit         watching;
  int unsigned fed_count;

  function new(krn_tests tests);
    this.tests = tests;
    env = tests.env;
    model = tests.model;
    traffic = tests.traffic;
    name = tests.name;
    speeds = '{10.0, 100.0};
  endfunction

  task run();
    case (name)
      "pfc_tx_disable": pfc_tx_disable();
      "pfc_rx_disable": pfc_rx_disable();
      "pfc_pause_exact": pfc_pause_exact();
      "pfc_short_pause": pfc_short_pause();
      "dwrr_pause": dwrr_pause();
      "quantum_zero": quantum_zero();
      "pool_rotation": pool_rotation();
      "pfc_ignored": pfc_ignored();
      "disc_alloc": disc_alloc();
      "large_underrun": underrun();
      default: begin
        krn_tests_commit next = new(tests);
        next.run();
      end
    endcase
  endtask

  // One lossless priority on every port, with a short refresh
  function void lossless_prio(int prio, int group, int unsigned shared_limit,
                              int unsigned headroom);
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[prio] = 3'(group);
      model.port_cfg[p].live.lossless[group] = 1'b1;
      model.port_cfg[p].live.shared_limit[group] = 20'(shared_limit);
      model.port_cfg[p].live.headroom[group] = 20'(headroom);
      model.port_cfg[p].live.hysteresis[group] = 20'd8;
      model.port_cfg[p].live.refresh = 16'h1000;
    end
  endfunction

  task set_all_speeds(real gbps);
    for (int p = 0; p < NumPorts; p++) env.set_speed(p, gbps);
    env.note($sformatf("every port at %0.0fG", gbps));
  endtask

  // Earliest start of a frame of the list after a cycle, -1 when none
  function longint first_start(krn_frame frames[$], longint after = 0);
    longint first = -1;
    foreach (frames[i])
    if (frames[i].tx_start_cycle > after && (first < 0 || frames[i].tx_start_cycle < first))
      first = frames[i].tx_start_cycle;
    return first;
  endfunction

  function int unsent(krn_frame frames[$]);
    int count = 0;
    foreach (frames[i]) if (frames[i].tx_start_cycle == 0) count++;
    return count;
  endfunction

  // Put group 0 of a port into XOFF behind a paused egress priority
  task hold_xoff(int port, int egress, int prio, int count);
    int unsigned prior = env.scoreboard.pfc_xoff_prio[port][prio];
    longint waited = 0;
    tests.pfc_to_block(egress, 8'(1 << prio), 16'hFFFF);
    env.wait_cycles(300);
    repeat (count) env.send(port, tests.frame_of(port, egress, prio, 256));
    while (env.scoreboard.pfc_xoff_prio[port][prio] == prior && waited < 40000) begin
      env.wait_cycles(10);
      waited += 10;
    end
    if (env.scoreboard.pfc_xoff_prio[port][prio] == prior)
      env.error($sformatf("port %0d never sent XOFF for priority %0d", port, prio));
  endtask

  // Clearing PFC_CTRL bit 1 in XOFF sends one XON, setting it again one XOFF
  task pfc_tx_disable();
    tests.start(10.0, 0);
    lossless_prio(3, 0, 40, 600);
    for (int p = 0; p < NumPorts; p++) model.port_cfg[p].live.refresh = 16'd200;
    env.configure();
    foreach (speeds[s]) begin
      int unsigned seen;
      int unsigned xoffs;
      longint written;
      longint waited;
      set_all_speeds(speeds[s]);
      hold_xoff(0, 1, 3, 20);
      env.wait_cycles(100);

      // clear bit 1 while group 0 of port 0 is in XOFF
      seen = env.scoreboard.pfc_seen[0];
      written = env.cycle;
      model.tx_disable(0);
      env.write_reg(krn_regs::port_setting(0, krn_regs::PfcCtrl), 32'h1);
      waited = 0;
      while (env.scoreboard.pfc_seen[0] == seen && waited < 2000) begin
        env.wait_cycles(1);
        waited++;
      end
      if (env.scoreboard.pfc_seen[0] == seen)
        env.error("no PFC frame followed the clearing of PFC_CTRL bit 1 in XOFF");
      else
        $display(
            "measure: top-%s at %0.0fG XON on clearing PFC_CTRL bit 1 started %0d cycles after the write began",
            name, speeds[s], env.scoreboard.pfc_start[0] - written);

      // nothing more while sending is off, for four refresh intervals
      env.wait_cycles(int'(4 * model.refresh_cycles(0)) + 500);
      if (env.scoreboard.pfc_seen[0] != seen + 1)
        env.error($sformatf(
                  "%0d PFC frames on port 0 after PFC_CTRL bit 1 was cleared, expected 1",
                  env.scoreboard.pfc_seen[0] - seen
                  ));
      if (!model.xoff[0][0]) env.error("group 0 of port 0 left XOFF, the re-enable is not tested");

      // set it again while the group is still in XOFF
      xoffs = env.scoreboard.pfc_xoff_prio[0][3];
      written = env.cycle;
      model.port_cfg[0].live.pfc_tx_en = 1'b1;
      env.write_reg(krn_regs::port_setting(0, krn_regs::PfcCtrl), 32'h3);
      waited = 0;
      while (env.scoreboard.pfc_xoff_prio[0][3] == xoffs && waited < 2000) begin
        env.wait_cycles(1);
        waited++;
      end
      if (env.scoreboard.pfc_xoff_prio[0][3] == xoffs)
        env.error("no XOFF followed the setting of PFC_CTRL bit 1 in XOFF");
      else begin
        longint latency = env.scoreboard.pfc_start[0] - written;
        $display(
            "target: top-%s at %0.0fG XOFF on setting PFC_CTRL bit 1 started %0d cycles after the write began (goal 8, testbench bound 16)",
            name, speeds[s], latency);
        if (latency > 16) env.error("XOFF on re-enable more than 16 cycles after the write");
      end

      // release and drain
      tests.pfc_to_block(1, 8'h08, 0);
      env.drain(200000);
    end
    tests.finish_traffic(200000);
  endtask

  // Clearing PFC_CTRL bit 0 ends running pauses at once
  task pfc_rx_disable();
    tests.start(10.0, 0);
    foreach (speeds[s]) begin
      krn_frame frames[$];
      longint written;
      longint first;
      longint waited;
      set_all_speeds(speeds[s]);

      // frames wait behind a long pause of priority 2 on port 1
      tests.pfc_to_block(1, 8'h04, 16'hFFFF);
      env.wait_cycles(300);
      repeat (10) begin
        krn_frame frame = tests.frame_of(0, 1, 2, 200);
        frames.push_back(frame);
        env.send(0, frame);
      end
      while (!env.rx[0].idle()) env.wait_cycles(10);
      env.wait_cycles(500);

      // clear bit 0
      written = env.cycle;
      model.rx_disable(1, written);
      env.write_reg(krn_regs::port_setting(1, krn_regs::PfcCtrl), 32'h2);
      waited = 0;
      while (unsent(frames) != 0 && waited < 5000) begin
        env.wait_cycles(1);
        waited++;
      end
      first = first_start(frames);
      if (first < 0)
        env.error("no frame left within 5,000 cycles of clearing PFC_CTRL bit 0 during a pause");
      else begin
        $display(
            "measure: top-%s at %0.0fG first start %0d cycles after the write of PFC_CTRL bit 0 began, pause of 65,535 quanta",
            name, speeds[s], first - written);
        if (first - written > 64)
          env.error($sformatf(
                    "first start %0d cycles after clearing PFC_CTRL bit 0, bound 64", first - written
                    ));
      end

      // a PFC received now is counted and not acted on
      frames.delete();
      tests.pfc_to_block(1, 8'h04, 16'hFFFF);
      env.wait_cycles(300);
      repeat (5) begin
        krn_frame frame = tests.frame_of(0, 1, 2, 200);
        frames.push_back(frame);
        env.send(0, frame);
      end
      waited = 0;
      while (unsent(frames) != 0 && waited < 5000) begin
        env.wait_cycles(10);
        waited += 10;
      end
      if (unsent(frames) != 0)
        env.error($sformatf(
                  "%0d frames held by a PFC received with PFC_CTRL bit 0 clear", unsent(frames)));
      env.drain(100000);
      model.port_cfg[1].live.pfc_rx_en = 1'b1;
      env.write_reg(krn_regs::port_setting(1, krn_regs::PfcCtrl), 32'h3);
    end
    tests.finish_traffic(100000);
  endtask

  // A received pause of T quanta holds its priority for ceil(T x 65,536 / QUANTA_INC) cycles
  task pfc_pause_exact();
    int quanta[2][3] = '{'{100, 257, 1000}, '{100, 1000, 4000}};
    longint worst_excess = -1;
    longint least_excess = -1;
    tests.start(10.0, 0);
    foreach (speeds[s]) begin
      set_all_speeds(speeds[s]);
      for (int k = 0; k < 3; k++) begin
        int t = quanta[s][k];
        longint cycles = model.pause_cycles(1, t);
        longint prior;
        longint stop;
        longint restart;
        longint waited;
        krn_frame frames[$];

        // a stream of 64 B frames on priority 4 from port 0 to port 1
        repeat (60) begin
          krn_frame frame = tests.frame_of(0, 1, 4, 64);
          frames.push_back(frame);
          env.send(0, frame);
        end
        while (first_start(frames) < 0) env.wait_cycles(1);
        env.wait_cycles(20);

        // pause it while frames are in flight
        prior = model.pause_rx_cycle[1][4];
        tests.pfc_to_block(1, 8'h10, t);
        while (model.pause_rx_cycle[1][4] == prior) env.wait_cycles(1);
        stop = model.pause_rx_cycle[1][4];
        waited = 0;
        while (unsent(frames) != 0 && waited < cycles + 5000) begin
          env.wait_cycles(10);
          waited += 10;
        end
        restart = first_start(frames, stop + 12);
        if (restart < 0) begin
          env.error($sformatf("priority 4 never started again after a pause of %0d quanta", t));
          continue;
        end
        $display(
            "measure: top-%s at %0.0fG pause of %0d quanta (%0d cycles): first start %0d cycles after the PFC frame's last beat, %0d after the pause",
            name, speeds[s], t, cycles, restart - stop, restart - stop - cycles);
        if (restart < stop + cycles)
          env.error($sformatf(
                    "pause of %0d quanta ended %0d cycles early at %0.0fG",
                    t,
                    stop + cycles - restart,
                    speeds[s]
                    ));
        if (restart - stop - cycles > worst_excess) worst_excess = restart - stop - cycles;
        if (least_excess < 0 || restart - stop - cycles < least_excess)
          least_excess = restart - stop - cycles;
        if (restart - stop - cycles > 40)
          env.error($sformatf(
                    "priority 4 restarted %0d cycles after a pause of %0d quanta ended, bound 40",
                    restart - stop - cycles,
                    t
                    ));
        env.drain(100000);
      end
    end
    $display(
        "target: top-%s first start after a received pause %0d to %0d cycles after its end (goal: never early)",
        name, least_excess, worst_excess);
    tests.finish_traffic(100000);
  endtask

  // PAUSE_TIME of 100 quanta, with refreshes no closer than 146 quanta and data frames still leaving
  task pfc_short_pause();
    tests.start(10.0, 0);
    lossless_prio(3, 0, 40, 600);
    for (int p = 0; p < NumPorts; p++) model.port_cfg[p].live.pause_time = 16'd100;
    env.configure();

    // a pause this short always runs out at the peer before the refresh, so
    // the peer's run-out check is waived here
    waive_peer_runout = 1;
    fork
      while (waive_peer_runout) begin
        for (int p = 0; p < NumPorts; p++)
        foreach (env.rx[p].peer_pause_held[r]) env.rx[p].peer_pause_held[r] = 0;
        env.wait_cycles(1);
      end
    join_none

    foreach (speeds[s]) begin
      longint floor_cycles;
      longint hold = 0;
      longint last_pfc;
      longint shortest = -1;
      int unsigned intervals = 0;
      int unsigned dry = 0;
      int unsigned data_before;
      int unsigned data_frames = 0;
      longint data_bytes;
      set_all_speeds(speeds[s]);
      floor_cycles = longint'($floor(146.0 * 65536.0 / real'(model.port_cfg[0].live.quanta_inc)));

      // lossy 1,500 B frames from port 2 keep the egress of port 0 busy
      feeding = 1;
      fork
        while (feeding) begin
          while (env.rx[2].backlog() < 4) env.send(2, tests.frame_of(2, 0, 5, 1500));
          env.wait_cycles(20);
        end
      join_none
      hold_xoff(0, 1, 3, 20);

      // every PFC frame while the group is held in XOFF
      last_pfc = env.scoreboard.pfc_start[0];
      data_before = env.tx[0].frames - env.scoreboard.pfc_seen[0];
      data_bytes = env.tx[0].wire_bytes;
      while (hold < 14 * floor_cycles) begin
        env.wait_cycles(1);
        hold++;
        if (env.scoreboard.pfc_start[0] != last_pfc) begin
          longint interval = env.scoreboard.pfc_start[0] - last_pfc;
          int unsigned data_now = env.tx[0].frames - env.scoreboard.pfc_seen[0];
          intervals++;
          if (shortest < 0 || interval < shortest) shortest = interval;
          if (interval < floor_cycles - 1)
            env.error($sformatf(
                      "PFC frames on port 0 %0d cycles apart, floor of 146 quanta is %0d",
                      interval,
                      floor_cycles
                      ));
          if (data_now == data_before) dry++;
          data_frames += data_now - data_before;
          data_before = data_now;
          last_pfc = env.scoreboard.pfc_start[0];
        end
      end
      if (!model.xoff[0][0]) env.error("group 0 of port 0 left XOFF during the hold");
      $display(
          "measure: top-%s at %0.0fG PAUSE_TIME 100: %0d PFC frames, shortest interval %0d cycles (floor %0d), %0d data frames between them, %0d intervals without one, egress at %0.1f%% of line rate",
          name, speeds[s], intervals, shortest, floor_cycles, data_frames, dry,
          100.0 * (env.tx[0].wire_bytes - data_bytes) / (hold * speeds[s] * 3.125 / 8.0));
      if (intervals < 5) env.error($sformatf("only %0d PFC refreshes during the hold", intervals));
      if (dry != 0) env.error($sformatf("%0d PFC intervals without a data frame", dry));

      // release and drain
      feeding = 0;
      tests.pfc_to_block(1, 8'h08, 0);
      env.drain(200000);
    end
    tests.finish_traffic(200000);
    waive_peer_runout = 0;
  endtask

  // Share of queue 3 against queue 5 on port 0, both kept busy, counted over
  // the starts in a window after skipping the frames popped before it
  function real share_in(krn_frame frames[$], longint window_start, longint window_end, int skip,
                         output int counted);
    krn_frame chosen[$];
    int first_queue = 0;
    int second_queue = 0;
    foreach (frames[i])
    if (frames[i].tx_start_cycle >= window_start && frames[i].tx_start_cycle < window_end)
      chosen.push_back(frames[i]);
    chosen.sort(frame) with (frame.tx_start_cycle);
    foreach (chosen[i]) begin
      if (i < skip) continue;
      if (chosen[i].queue == 3) first_queue += chosen[i].length();
      else second_queue += chosen[i].length();
    end
    counted = chosen.size() > skip ? chosen.size() - skip : 0;
    if (first_queue + second_queue == 0) return -1.0;
    return real'(first_queue) / real'(first_queue + second_queue);
  endfunction

  // Feed queues 3 and 5 of port 0 from ports 1 and 2 with 64 B frames
  task feed_two_queues();
    while (feeding) begin
      while (env.rx[1].backlog() < 8) begin
        krn_frame frame = tests.frame_of(1, 0, 3, 64);
        fed.push_back(frame);
        env.send(1, frame);
      end
      while (env.rx[2].backlog() < 8) begin
        krn_frame frame = tests.frame_of(2, 0, 5, 64);
        fed.push_back(frame);
        env.send(2, frame);
      end
      env.wait_cycles(20);
    end
  endtask

  // DWRR shares of two queues while one is paused and resumed repeatedly
  task dwrr_pause();
    longint pause_end[$];
    longint pause_stop[$];
    longint returned_before;
    longint returned_after;
    int rounds = 16;
    int pause_quanta = 60;
    int gap = 5000;
    int ahead = 16;
    int depth = 200;
    longint sum_first = 0;
    longint sum_all = 0;
    real sum_expected = 0.0;
    real lowest = 1.0;
    real highest = 0.0;
    real weight;
    real returned;
    real expected;
    real share;
    tests.start(25.0, 0);
    model.port_cfg[0].live.quantum[3] = 16'd128;
    model.port_cfg[0].live.quantum[5] = 16'd256;
    env.configure();
    weight = 128.0 / (128.0 + 256.0);

    // A paused queue keeps its deficit and is not charged again for a returned
    // frame, so the frames of queue 3 in flight at a pause (the window of 16
    // frames popped at the weights) start after the pause without a charge.
    returned = real'(ahead) * weight;
    env.note($sformatf(
             "QUANTUM 128 and 256 B on queues 3 and 5 of port 0, priority 3 paused for %0d quanta %0d times",
             pause_quanta,
             rounds
             ));
    // keep both queues backlogged below a depth that the buffer holds for
    // the whole run, so that nothing is dropped
    feeding = 1;
    fork
      while (feeding) begin
        while (env.rx[1].backlog() < 8 && model.queue_use[0][3] < depth) begin
          krn_frame frame = tests.frame_of(1, 0, 3, 64);
          fed.push_back(frame);
          env.send(1, frame);
        end
        while (env.rx[2].backlog() < 8 && model.queue_use[0][5] < depth) begin
          krn_frame frame = tests.frame_of(2, 0, 5, 64);
          fed.push_back(frame);
          env.send(2, frame);
        end
        env.wait_cycles(20);
      end
    join_none
    env.wait_cycles(2000);
    env.read_counter(0, krn_regs::CntReturned, returned_before);

    // short pauses of priority 3, each one returning frames at the start gate
    for (int round = 0; round < rounds; round++) begin
      longint prior = model.pause_rx_cycle[0][3];
      tests.pfc_to_block(0, 8'h08, pause_quanta);
      while (model.pause_rx_cycle[0][3] == prior) env.wait_cycles(1);
      pause_stop.push_back(model.pause_rx_cycle[0][3]);
      pause_end.push_back(model.pause_rx_cycle[0][3] + model.pause_cycles(0, pause_quanta));
      env.wait_cycles(int'(model.pause_cycles(0, pause_quanta)) + gap);
    end
    env.read_counter(0, krn_regs::CntReturned, returned_after);
    feeding = 0;
    tests.finish_traffic(400000);
    $display("measure: top-%s %0d frames returned at the start gate by %0d pauses", name,
             returned_after - returned_before, rounds);
    if (returned_after == returned_before)
      env.error("no frame was returned at the start gate, the case is not reached");

    // shares between one pause's end and the next pause
    for (int round = 0; round + 1 < rounds; round++) begin
      int counted;
      real window_share = share_in(fed, pause_end[round], pause_stop[round+1], ahead, counted);
      if (window_share < 0 || counted <= returned) begin
        env.error($sformatf("too few frames of queue 3 or 5 started after pause %0d", round));
        continue;
      end
      sum_first += longint'(window_share * counted);
      sum_all += counted;
      sum_expected += returned + (real'(counted) - returned) * weight;
      if (window_share < lowest) lowest = window_share;
      if (window_share > highest) highest = window_share;
    end
    share = (sum_all != 0) ? real'(sum_first) / real'(sum_all) : -1.0;
    expected = (sum_all != 0) ? sum_expected / real'(sum_all) : weight;
    $display(
        "target: top-%s queue 3 share %0.3f between pauses (windows %0.3f to %0.3f, %0d frames), QUANTUM gives %0.3f and %0.3f with the returned frames, tolerance 0.04",
        name, share, lowest, highest, sum_all, weight, expected);
    if (share < expected - 0.04 || share > expected + 0.04)
      env.error($sformatf("queue 3 share %0.3f, expected %0.3f +- 0.04", share, expected));
  endtask

  // QUANTUM of zero acts as 64 and does not starve its queue
  task quantum_zero();
    logic [31:0] value;
    longint window_start;
    longint window_end;
    int counted;
    real share;
    real expected = 64.0 / (64.0 + 256.0);
    tests.start(25.0, 0);
    env.max_cycles = 600000;
    model.port_cfg[0].live.quantum[3] = 16'd0;
    model.port_cfg[0].live.quantum[5] = 16'd256;
    env.configure();
    env.read_reg(krn_regs::port_setting(0, krn_regs::Quantum + 4 * 3), value);
    if (value != 0) env.error($sformatf("QUANTUM[3] reads %0d after a write of 0", value));
    feeding = 1;
    fork
      feed_two_queues();
    join_none
    env.wait_cycles(3000);
    window_start = env.cycle;
    env.wait_cycles(12000);
    window_end = env.cycle;
    feeding = 0;
    share = share_in(fed, window_start, window_end, 0, counted);
    $display(
        "target: top-%s queue 3 with QUANTUM 0 takes %0.3f of %0d frames beside QUANTUM 256, %0.3f expected with the floor of 64, tolerance 0.03",
        name, share, counted, expected);
    if (share < expected - 0.03 || share > expected + 0.03)
      env.error($sformatf("queue 3 share %0.3f, expected %0.3f +- 0.03", share, expected));
    tests.finish_traffic(400000);
  endtask

  // Four ports asking for the last room of the shared pool in the same cycles
  task pool_rotation();
    int unsigned pool = 300;
    longint admit_from[NumPorts];
    longint admit_to[NumPorts];
    longint total = 0;
    real worst = 0.0;
    tests.start(25.0, 0);
    model.glb_cfg.global_reserve = 20'(Cfg.num_cells - pool);

    // four ports decide in the same cycles and each admitted frame holds a
    // cell of room for 12 cycles, so the model's band is widened to 16 cells
    model.decision_slack = 16;
    env.configure();
    env.note($sformatf(
             "shared pool of %0d cells, 64 B frames at line rate from every port, ports 0 to %0d to port %0d",
             model.shared_pool(),
             NumPorts - 2,
             NumPorts - 1
             ));

    // the peers start together, so their first cells meet in the same cycles
    feeding = 1;
    fork
      while (feeding) begin
        for (int p = 0; p < NumPorts; p++)
        while (env.rx[p].backlog() < 8)
        env.send(p, tests.frame_of(p, (p == NumPorts - 1) ? 0 : NumPorts - 1, 1, 64));
        env.wait_cycles(20);
      end
    join_none
    env.wait_cycles(3000);
    for (int p = 0; p < NumPorts; p++) env.read_counter(p, krn_regs::CntAdmit, admit_from[p]);
    env.wait_cycles(20000);
    for (int p = 0; p < NumPorts; p++) begin
      env.read_counter(p, krn_regs::CntAdmit, admit_to[p]);
      total += admit_to[p] - admit_from[p];
    end
    feeding = 0;
    for (int p = 0; p < NumPorts; p++) begin
      real share = (total != 0) ? real'(admit_to[p] - admit_from[p]) / real'(total) : 0.0;
      real off = share - 1.0 / NumPorts;
      $display("measure: top-%s port %0d admitted %0d frames, %0.3f of the admissions", name, p,
               admit_to[p] - admit_from[p], share);
      if (off < 0) off = -off;
      if (off > worst) worst = off;
    end
    $display(
        "target: top-%s largest departure from an equal share %0.3f over %0d admissions (tolerance 0.05)",
        name, worst, total);
    if (total == 0) env.error("no frame admitted in the window");
    if (worst > 0.05) env.error($sformatf("admission shares depart by %0.3f from equal", worst));
    tests.finish_traffic(200000);
  endtask

  // A peer that ignores PFC fills the headroom, and only then are frames dropped
  task pfc_ignored();
    int unsigned headroom = 200;
    logic [31:0] value;
    longint drops;
    tests.start(25.0, 0);
    lossless_prio(3, 0, 40, headroom);
    env.configure();
    env.write_reg(krn_regs::IrqEnable, 32'h1);
    env.rx[1].honour_pfc = 0;
    env.note($sformatf("peer of port 1 ignores PFC, headroom %0d cells", headroom));

    // lossless frames of ports 1 and 3 behind paused priority 3 of port 2
    tests.pfc_to_block(2, 8'h08, 16'hFFFF);
    env.wait_cycles(300);
    if (env.vif.irq !== 1'b0) env.error("irq high before any PFC drop");
    for (int n = 0; n < 120; n++) begin
      env.send(1, tests.frame_of(1, 2, 3, 256));
      if (n < 30) env.send(3, tests.frame_of(3, 2, 3, 256));
    end
    while (!env.rx[1].idle() || !env.rx[3].idle()) env.wait_cycles(100);
    env.wait_cycles(500);

    // drops only on port 1, once its headroom was full
    env.read_counter(1, krn_regs::CntDropPfc, drops);
    env.read_reg(krn_regs::port_status(1, krn_regs::HeadroomPeak), value);
    $display(
        "measure: top-%s port 1 DROP_PFC %0d (model %0d to %0d), HEADROOM_PEAK %0d of %0d cells",
        name, drops, model.count_drop[1][DropPfc],
        model.count_drop[1][DropPfc] + model.count_drop_maybe[1][DropPfc], value, headroom);
    if (drops == 0) env.error("no PFC drop although the peer ignored PFC");
    if (value < headroom)
      env.error($sformatf("HEADROOM_PEAK %0d below the headroom of %0d with PFC drops", value,
                          headroom));
    if (env.vif.irq !== 1'b1) env.error("irq low after a PFC drop with IRQ_ENABLE bit 0 set");
    env.read_reg(krn_regs::IrqStatus, value);
    if (value[0] !== 1'b1) env.error($sformatf("IRQ_STATUS is %h after a PFC drop", value));
    env.write_reg(krn_regs::IrqStatus, 32'h1);
    env.wait_cycles(4);
    env.read_reg(krn_regs::IrqStatus, value);
    if (value[0] !== 1'b0) env.error("IRQ_STATUS bit 0 still set after writing 1 to it");
    if (env.vif.irq !== 1'b0) env.error("irq high after IRQ_STATUS was cleared");

    // release and drain, every counter against the model
    tests.pfc_to_block(2, 8'h08, 0);
    tests.finish_traffic(200000);
    env.rx[1].honour_pfc = 1;
  endtask

  // Frames admitted with no global reserve run out of cells while written
  task disc_alloc();
    longint sent[NumPorts];
    longint disc = 0;
    longint dropped = 0;
    longint admitted = 0;
    int delivered = 0;
    int count = 50;
    logic [31:0] free_cells;
    tests.start(25.0, 0);
    env.max_cycles = 1000000;
    model.glb_cfg.global_reserve = 0;
    env.configure();
    env.note("GLOBAL_RESERVE 0, 9,216 B frames from three ports into a paused queue of port 1");

    // the model cannot tell which frames find no cell, so each is left uncertain
    watching = 1;
    fork
      while (watching) begin
        foreach (fed[i])
        if (fed[i].rx_start_cycle != 0 && !fed[i].may_drop) begin
          if (fed[i].admitted) begin
            model.count_admit[fed[i].ingress]--;
            model.count_admit_maybe[fed[i].ingress]++;
          end
          fed[i].may_drop = 1;
        end
        env.wait_cycles(1);
      end
    join_none
    tests.pfc_to_block(1, 8'h01, 16'hFFFF);
    env.wait_cycles(300);
    foreach (sent[p]) sent[p] = 0;
    for (int n = 0; n < count; n++)
      for (int p = 0; p < NumPorts; p++) begin
        krn_frame frame;
        if (p == 1) continue;
        frame = tests.frame_of(p, 1, 0, 9216);
        fed.push_back(frame);
        env.send(p, frame);
        sent[p]++;
      end
    while (!env.senders_idle()) env.wait_cycles(100);
    env.wait_cycles(1000);
    env.read_reg(krn_regs::FreeCells, free_cells);
    env.note($sformatf("FREE_CELLS %0d with the queue full", free_cells));

    // release and wait until no frame has started for 5,000 cycles, since the
    // drain gives uncertain frames only 3,000 cycles
    tests.pfc_to_block(1, 8'h01, 0);
    begin
      int started = 0;
      int quiet = 0;
      while (quiet < 5000) begin
        int now_started = 0;
        env.wait_cycles(500);
        foreach (fed[i]) if (fed[i].tx_start_cycle != 0) now_started++;
        if (now_started == started) quiet += 500;
        else quiet = 0;
        started = now_started;
      end
    end
    env.drain(600000);
    watching = 0;
    env.check_empty();
    for (int p = 0; p < NumPorts; p++) begin
      longint value;
      env.expect_counter(p, krn_regs::CntRxFrames, "RX_FRAMES", model.count_rx[p]);
      env.read_counter(p, krn_regs::CntDiscAlloc, value);
      disc += value;
      env.read_counter(p, krn_regs::CntDropShared, value);
      dropped += value;
      env.read_counter(p, krn_regs::CntAdmit, value);
      admitted += value;
      env.expect_counter(p, krn_regs::CntDropQueue, "DROP_QUEUE", 0);
      env.expect_counter(p, krn_regs::CntDropDesc, "DROP_DESC", 0);
      env.expect_counter(p, krn_regs::CntUnderrun, "UNDERRUN", 0);
    end
    foreach (fed[i]) if (fed[i].sent_ports != 0) delivered++;
    $display(
        "target: top-%s %0d frames sent, %0d delivered, DISC_ALLOC %0d, DROP_SHARED %0d, ADMIT %0d",
        name, fed.size(), delivered, disc, dropped, admitted);
    if (disc == 0) env.error("no frame was discarded for lack of cells");
    if (delivered + disc + dropped != fed.size())
      env.error($sformatf(
                "%0d delivered, %0d discarded and %0d dropped do not add up to %0d sent",
                delivered,
                disc,
                dropped,
                fed.size()
                ));
    if (admitted != delivered + disc && admitted != delivered)
      env.error($sformatf("ADMIT %0d against %0d delivered and %0d discarded", admitted, delivered,
                          disc));
  endtask

  // Every port at 100G to the next port with short and jumbo frames, UNDERRUN read at the end
  task underrun();
    real gbps = (NumPorts > 4) ? 100.0 : 25.0;
    longint window = 60000;
    longint underruns = 0;
    int unsigned gaps = 0;
    void'($value$plusargs("WINDOW=%d", window));
    tests.start(gbps, 0);
    env.max_cycles = window + 400000;
    traffic.max_wire = 9216;
    traffic.small_percent = 50;
    env.note($sformatf("%0d ports at %0.0fG, half the frames 64 to 69 B, the rest up to 9,216 B",
                       NumPorts, gbps));
    feeding = 1;
    fed_count = 0;
    fork
      while (feeding) begin
        for (int p = 0; p < NumPorts; p++)
        while (env.rx[p].backlog() < 8) begin
          int wire_len = ($urandom % 8 == 0) ? 9216 : -1;
          env.send(p, traffic.make(p, 16'(1 << ((p + 1) % NumPorts)), wire_len));
          fed_count++;
        end
        env.wait_cycles(50);
      end
    join_none
    for (longint done = 0; done < window; done += 10000) begin
      env.wait_cycles(10000);
      env.note($sformatf("%0d of %0d cycles, %0d frames sent", done + 10000, window, fed_count));
    end
    feeding = 0;
    tests.finish_traffic(400000);
    for (int p = 0; p < NumPorts; p++) begin
      longint value;
      env.read_counter(p, krn_regs::CntUnderrun, value);
      underruns += value;
      gaps += env.tx[p].gaps;
    end
    $display(
        "target: top-%s UNDERRUN %0d and %0d gaps inside frames over %0d frames on %0d ports (goal 0)",
        name, underruns, gaps, fed_count, NumPorts);
  endtask
endclass

`include "krn_tests_commit.svh"
`include "krn_tests_limit.svh"
`include "krn_tests_review2.svh"
`include "krn_tests_headroom.svh"
`include "krn_tests_raise.svh"
`include "krn_tests_keep.svh"
