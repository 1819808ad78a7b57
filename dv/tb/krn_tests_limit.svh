// Top-level tests of a held queue at its limit

class krn_tests_limit;
  krn_tests   tests;
  krn_env     env;
  krn_model   model;
  krn_traffic traffic;
  string      name;

  // queue 2 of port 1, held by a pause of priority 2
  int         egress = 1;
  int         prio = 2;

  // totals over the rounds of a test
  int unsigned frames_seen;
  int unsigned frames_sure;
  int unsigned frames_either;
  int unsigned either_admitted;

  function new(krn_tests tests);
    this.tests = tests;
    env = tests.env;
    model = tests.model;
    traffic = tests.traffic;
    name = tests.name;
  endfunction

  task run();
    case (name)
      "queue_limit_two_senders": two_senders();
      "queue_limit_discard": discard();
      default: begin
        krn_tests_headroom next = new(tests);
        next.run();
      end
    endcase
  endtask

  // Frame of a stream length from an ingress port to the held queue
  function krn_frame to_queue(int ingress, int unsigned stream_bytes);
    krn_frame frame = tests.frame_of(ingress, egress, prio, stream_bytes + 4);
    frame.ingress = ingress;
    return frame;
  endfunction

  function int unsigned status_addr(int unsigned offset);
    return krn_regs::port_status(egress, offset + 4 * prio);
  endfunction

  // Set QUEUE_LIMIT of the held queue in the model and the block
  task set_limit(int unsigned limit);
    model.port_cfg[egress].live.queue_limit[prio] = 20'(limit);
    env.write_reg(krn_regs::port_setting(egress, krn_regs::QueueLimit + 4 * prio), limit);
    env.commit();
    env.wait_cycles(200);
  endtask

  // Hold the queue from an empty start and restart its peak
  task hold_queue();
    logic [31:0] value;
    tests.pfc_to_block(egress, 8'(1 << prio), 16'hFFFF);
    env.wait_cycles(300);
    env.read_reg(status_addr(krn_regs::QueueDepth), value);
    if (value != 0) env.error($sformatf("QUEUE_DEPTH[%0d] is %0d before the round", prio, value));
    env.write_reg(status_addr(krn_regs::QueuePeak), 0);
  endtask

  // Release the queue, let every frame leave and check that the buffer is idle
  task release_queue();
    logic [31:0] value;
    tests.pfc_to_block(egress, 8'(1 << prio), 0);
    env.drain(100000);
    env.read_reg(status_addr(krn_regs::QueueDepth), value);
    if (value != 0) env.error($sformatf("QUEUE_DEPTH[%0d] is %0d after the drain", prio, value));
    env.read_reg(krn_regs::FreeCells, value);
    if (value != Cfg.num_cells)
      env.error($sformatf("FREE_CELLS is %0d after the drain, idle value %0d", value,
                          Cfg.num_cells));
  endtask

  task wait_quiet(int settle);
    while (!env.senders_idle()) env.wait_cycles(10);
    env.wait_cycles(settle);
  endtask

  // Peak and depth of the held queue against the band
  task check_depth(krn_limit_band band, output int unsigned peak);
    logic [31:0] value;
    int low_peak;
    int high_peak;
    int low;
    int high;
    band.peak(low_peak, high_peak);
    env.read_reg(status_addr(krn_regs::QueuePeak), value);
    peak = value;
    env.note($sformatf("QUEUE_PEAK[%0d] %0d, model band %0d to %0d", prio, value, low_peak,
                       high_peak));
    if (int'(value) < low_peak || int'(value) > high_peak)
      env.error($sformatf("QUEUE_PEAK[%0d] %0d outside the model band %0d to %0d", prio, value,
                          low_peak, high_peak));
    band.depth_at(env.cycle, null, low, high);
    env.read_reg(status_addr(krn_regs::QueueDepth), value);
    env.note($sformatf("QUEUE_DEPTH[%0d] %0d, model band %0d to %0d", prio, value, low, high));
    if (int'(value) < low || int'(value) > high)
      env.error($sformatf("QUEUE_DEPTH[%0d] %0d outside the model band %0d to %0d", prio, value,
                          low, high));
  endtask

  // Every frame the band is sure of left or stayed as it says, and the
  // counters of each sender rose by the frames that left and stayed
  task check_frames(krn_limit_band band, int senders[$], krn_frame frames[$],
                    longint admit_before[$], longint drop_before[$], int extra_admits[$]);
    if ($test$plusargs("BAND_DUMP")) band.dump();
    foreach (senders[k]) begin
      int p = senders[k];
      int unsigned sent = 0;
      int unsigned held = 0;
      int unsigned sure_drop = 0;
      int unsigned open = 0;
      longint admit_after;
      longint drop_after;
      foreach (frames[i]) begin
        krn_limit_outcome_e state;
        bit left;
        if (frames[i].ingress != p || frames[i].kind != FrameGood || frames[i].open_bytes != 0)
          continue;
        state = band.of(frames[i]);
        left = frames[i].sent_ports[egress];
        if (left) sent++;
        else held++;
        frames_seen++;
        if (state == LimitEither) begin
          frames_either++;
          open++;
          if (left) either_admitted++;
        end else frames_sure++;
        if (state == LimitDrop) sure_drop++;
        if (state == LimitAdmit && !left)
          env.error($sformatf("%s was dropped although the model admits it, %s",
                              frames[i].describe(), band.explain(frames[i])));
        if (state == LimitDrop && left)
          env.error($sformatf("%s left although the model drops it, %s", frames[i].describe(),
                              band.explain(frames[i])));
      end
      env.read_counter(p, krn_regs::CntAdmit, admit_after);
      env.read_counter(p, krn_regs::CntDropQueue, drop_after);
      env.note($sformatf(
               "port %0d: %0d frames left, %0d dropped (model %0d sure, %0d either), ADMIT +%0d, DROP_QUEUE +%0d",
               p,
               sent,
               held,
               sure_drop,
               open,
               admit_after - admit_before[k],
               drop_after - drop_before[k]
               ));
      if (drop_after - drop_before[k] != held || held < sure_drop || held > sure_drop + open)
        env.error($sformatf("port %0d DROP_QUEUE rose by %0d for %0d frames held, model %0d to %0d",
                            p, drop_after - drop_before[k], held, sure_drop, sure_drop + open));
      if (admit_after - admit_before[k] != sent + extra_admits[k])
        env.error($sformatf("port %0d ADMIT rose by %0d for %0d frames that left and %0d others",
                            p, admit_after - admit_before[k], sent, extra_admits[k]));
    end
  endtask

  task read_before(int senders[$], output longint admit_before[$], output longint drop_before[$]);
    admit_before.delete();
    drop_before.delete();
    foreach (senders[k]) begin
      longint value;
      env.read_counter(senders[k], krn_regs::CntAdmit, value);
      admit_before.push_back(value);
      env.read_counter(senders[k], krn_regs::CntDropQueue, value);
      drop_before.push_back(value);
    end
  endtask

  // Two or three ports send into the held queue past its limit, one round per
  // limit, frame size and start offset
  task two_senders();
    int unsigned sizes[9] = '{60, 124, 196, 252, 572, 1020, 1514, 3996, 9212};
    int all_senders[3] = '{0, 2, 3};
    int rounds = 14;
    int worst_over = -1000000;
    int worst_bound = 0;
    int worst_round = -1;
    tests.start(25.0, 0);
    env.max_cycles = 600000;
    model.queue_charge.enabled = 1;
    for (int round = 0; round < rounds; round++) begin
      int count = (round % 3 == 1) ? 2 : 3;
      int unsigned limit = 8 + $urandom % 56;
      bit mixed = (round % 4) >= 2;
      bit staggered = (round % 2) == 1;
      int senders[$];
      int unsigned largest[$];
      krn_frame frames[$];
      longint admit_before[$];
      longint drop_before[$];
      krn_limit_band band;
      int unsigned peak;
      int bound;
      string text = "";
      string up_to = "";

      // senders and their sizes
      if (mixed) up_to = "up to ";
      for (int k = 0; k < count; k++) begin
        senders.push_back(all_senders[(round + k) % 3]);
        largest.push_back(sizes[(round * 2 + k * 4) % 9]);
      end
      set_limit(limit);
      hold_queue();
      read_before(senders, admit_before, drop_before);

      // each sender passes the limit on its own share with frames to spare
      foreach (senders[k]) begin
        int unsigned cells = (largest[k] + 63) / 64;
        int unsigned n = limit / (count * cells) + 3;
        for (int i = 0; i < n; i++) begin
          int unsigned bytes = mixed ? 60 + $urandom % (largest[k] - 59) : largest[k];
          frames.push_back(to_queue(senders[k], bytes));
        end
        text = {text, $sformatf(", port %0d %0d frames of %s%0d B", senders[k], n, up_to,
                                largest[k])};
      end
      if (staggered) text = {text, ", starts staggered"};
      env.note($sformatf("round %0d: QUEUE_LIMIT[%0d] %0d%s", round, prio, limit, text));
      foreach (senders[k]) begin
        if (staggered && k > 0) env.wait_cycles(1 + $urandom % 24);
        foreach (frames[i]) if (frames[i].ingress == senders[k]) env.send(senders[k], frames[i]);
      end
      wait_quiet(200);

      // the band and the bound of the specification
      band = new(model.queue_charge, limit);
      foreach (frames[i]) band.add(frames[i]);
      band.decide();
      bound = int'(limit) - 1;
      foreach (senders[k]) begin
        int unsigned cells = 0;
        foreach (frames[i])
        if (frames[i].ingress == senders[k] && frames[i].cells() > cells) cells = frames[i].cells();
        bound += cells + ((NumPorts > 4) ? 5 : 2);
      end
      check_depth(band, peak);
      $display("measure: top-%s round %0d QUEUE_PEAK %0d, QUEUE_LIMIT %0d, past the limit by %0d, bound %0d (%0d past the limit)",
               name, round, peak, limit, int'(peak) - int'(limit), bound, bound - int'(limit));
      if (int'(peak) > bound)
        env.error($sformatf("QUEUE_PEAK[%0d] %0d past the bound %0d of %0d senders", prio, peak,
                            bound, count));
      if (int'(peak) - int'(limit) > worst_over) begin
        worst_over  = int'(peak) - int'(limit);
        worst_bound = bound - int'(limit);
        worst_round = round;
      end

      release_queue();
      check_frames(band, senders, frames, admit_before, drop_before, '{0, 0, 0});
    end
    $display("measure: top-%s largest excess %0d cells past QUEUE_LIMIT in round %0d, bound there %0d",
             name, worst_over, worst_round, worst_bound);
    one_sender(9);
    $display("target: top-%s %0d of %0d frames decided surely by the model, %0d either (%0d of them admitted)",
             name, frames_sure, frames_seen, frames_either, either_admitted);
    tests.finish_traffic(100000);
  endtask

  // Frame of a number of cells with a random tail in its last cell
  function krn_frame sized(int ingress, int unsigned cells);
    int unsigned bytes = 64 * (cells - 1) + 1 + $urandom % 64;
    if (bytes < 60) bytes = 60;
    return to_queue(ingress, bytes);
  endfunction

  // One port sends into the held queue so that a frame meets a depth of one
  // below, exactly at or one above the limit. Each frame of one port starts
  // after the cells of the one before it count, so the band is exact here.
  task one_sender(int rounds);
    int all_senders[3] = '{0, 2, 3};
    int unsigned probed[3] = '{0, 0, 0};
    int unsigned as_expected[3] = '{0, 0, 0};
    for (int round = 0; round < rounds; round++) begin
      int sender = all_senders[round % 3];
      int offset = (round % 3) - 1;
      int unsigned limit = 8 + $urandom % 56;
      int unsigned landing = limit + offset;
      int unsigned last_cells = (offset > 0) ? 2 + $urandom % 3 : 1 + $urandom % 4;
      int unsigned fill = landing - last_cells;
      int unsigned depth = 0;
      int unsigned drops = 0;
      int senders[$];
      krn_frame frames[$];
      bit kept[$];
      krn_frame probe;
      longint admit_before[$];
      longint drop_before[$];
      longint admit_after;
      longint drop_after;
      krn_limit_band band;
      logic [31:0] value;
      int low;
      int high;
      int unsigned peak;
      string text = "";

      senders.push_back(sender);
      set_limit(limit);
      hold_queue();
      read_before(senders, admit_before, drop_before);

      // fill below the landing depth, then the frame that lands on it
      while (fill > 0) begin
        int unsigned cells = 1 + $urandom % 4;
        if (cells > fill) cells = fill;
        frames.push_back(sized(sender, cells));
        fill -= cells;
      end
      frames.push_back(sized(sender, last_cells));

      // the probe meets the landing depth, and two more frames follow it
      probe = sized(sender, 1 + $urandom % 4);
      frames.push_back(probe);
      repeat (2) frames.push_back(sized(sender, 1 + $urandom % 4));
      foreach (frames[i]) text = {text, $sformatf(" %0d", frames[i].cells())};
      env.note($sformatf("one sender round %0d: QUEUE_LIMIT[%0d] %0d, port %0d, landing at %0d, cells%s",
                         round, prio, limit, sender, landing, text));
      foreach (frames[i]) env.send(sender, frames[i]);
      wait_quiet(200);

      // expected outcomes from the cells sent, a frame kept while the depth is below the limit
      foreach (frames[i]) begin
        bit keep = depth < limit;
        if (frames[i] == probe && depth != landing)
          env.error($sformatf("the probe meets a depth of %0d, not the landing %0d", depth, landing));
        if (keep) depth += frames[i].cells();
        else drops++;
        kept.push_back(keep);
      end

      // the band must agree and be sure of every frame
      band = new(model.queue_charge, limit);
      foreach (frames[i]) band.add(frames[i]);
      band.decide();
      foreach (frames[i]) begin
        krn_limit_outcome_e expected = kept[i] ? LimitAdmit : LimitDrop;
        krn_limit_outcome_e state = band.of(frames[i]);
        if (state != expected)
          env.error($sformatf("the band gives %s for %s, the cells sent give %s, %s", state.name(),
                              frames[i].describe(), expected.name(), band.explain(frames[i])));
      end
      band.depth_at(env.cycle, null, low, high);
      if (low != int'(depth) || high != int'(depth))
        env.error($sformatf("the band holds %0d to %0d cells, the cells sent %0d", low, high, depth));

      // the block's depth and counters against the cells sent
      env.read_reg(status_addr(krn_regs::QueueDepth), value);
      if (value != depth)
        env.error($sformatf("QUEUE_DEPTH[%0d] is %0d, expected %0d with the probe at %0d of QUEUE_LIMIT %0d",
                            prio, value, depth, landing, limit));
      check_depth(band, peak);
      env.read_counter(sender, krn_regs::CntDropQueue, drop_after);
      env.read_counter(sender, krn_regs::CntAdmit, admit_after);
      if (drop_after - drop_before[0] != drops)
        env.error($sformatf("port %0d DROP_QUEUE rose by %0d, expected %0d", sender,
                            drop_after - drop_before[0], drops));
      if (admit_after - admit_before[0] != frames.size() - drops)
        env.error($sformatf("port %0d ADMIT rose by %0d, expected %0d", sender,
                            admit_after - admit_before[0], frames.size() - drops));
      $display("measure: top-%s one sender round %0d QUEUE_LIMIT %0d, probe at %0d, QUEUE_DEPTH %0d (expected %0d), %0d drops",
               name, round, limit, landing, value, depth, drops);

      release_queue();
      check_frames(band, senders, frames, admit_before, drop_before, '{0});
      probed[offset + 1]++;
      if (probe.sent_ports[egress] == (landing < limit)) as_expected[offset + 1]++;
    end
    $display("target: top-%s one sender, probe kept at QUEUE_LIMIT - 1 in %0d of %0d rounds, dropped at QUEUE_LIMIT in %0d of %0d and at QUEUE_LIMIT + 1 in %0d of %0d",
             name, as_expected[0], probed[0], as_expected[1], probed[1], as_expected[2], probed[2]);
  endtask

  // Bad, oversize and cut frames into the held queue near its limit, with
  // short frames from another port behind them
  task discard();
    int rounds = 9;
    int unsigned cut_by_discard = 0;
    int unsigned kept_after = 0;
    tests.start(25.0, 0);
    env.max_cycles = 600000;
    model.queue_charge.enabled = 1;
    for (int round = 0; round < rounds; round++) begin
      int kind = round % 3;
      int unsigned limit = 16 + $urandom % 25;
      int unsigned gap = 6 + $urandom % 8;
      int unsigned fill = limit - gap;
      int unsigned stream;
      int unsigned arrive;
      int unsigned short_count;
      int senders[$] = '{0, 2};
      krn_frame frames[$];
      krn_frame victim;
      krn_frame follower;
      longint admit_before[$];
      longint drop_before[$];
      longint discard_cycle;
      longint gone;
      krn_limit_band band;
      int unsigned peak;
      int unsigned cut_here = 0;
      int unsigned kept_here = 0;
      string kinds[3] = '{"bad", "oversize", "cut"};

      set_limit(limit);
      hold_queue();
      read_before(senders, admit_before, drop_before);

      // fill the queue from port 2 to the gap below the limit
      while (fill > 0) begin
        int unsigned cells = 1 + $urandom % 4;
        krn_frame frame;
        if (cells > fill) cells = fill;
        frame = to_queue(2, 64 * cells - $urandom % 4);
        frames.push_back(frame);
        env.send(2, frame);
        fill -= cells;
      end
      wait_quiet(100);

      // the discarded frame from port 0
      case (kind)
        0: begin
          stream = 1500 + $urandom % 7700;
          victim = to_queue(0, stream);
          victim.bad = 1;
          arrive = stream;
        end
        1: begin
          stream = 9300 + $urandom % 600;
          victim = to_queue(0, stream);
          arrive = stream;
        end
        default: begin
          stream = 9000;
          victim = to_queue(0, stream);
          victim.open_bytes = 64 * (gap + 12 + $urandom % 50);
          arrive = victim.open_bytes;
        end
      endcase
      frames.push_back(victim);
      env.send(0, victim);
      if (kind == 2) begin
        follower = tests.frame_of(0, 3, prio, 128);
        env.send(0, follower);
      end

      // short frames from port 2 over the discarded frame and after it
      short_count = arrive / 150 + limit / 2 + 8;
      env.note($sformatf(
               "round %0d: QUEUE_LIMIT[%0d] %0d, %0d cells held, a %s frame of %0d B (%0d B sent) from port 0, then %0d short frames from port 2",
               round,
               prio,
               limit,
               limit - gap,
               kinds[kind],
               stream,
               arrive,
               short_count
               ));
      // start them once the discarded frame alone has taken the queue past its limit
      env.wait_cycles(20 + (gap + 4) * 7);
      for (int i = 0; i < short_count; i++) begin
        krn_frame frame = to_queue(2, 60 + $urandom % 140);
        frames.push_back(frame);
        env.send(2, frame);
      end
      wait_quiet(200);

      // the discard falls on the last beat, on the beat past 9,212 bytes, or on the next start of frame
      case (kind)
        0: discard_cycle = victim.rx_end_cycle;
        1: discard_cycle = victim.rx_cell_cycles[9212/64];
        default: discard_cycle = follower.rx_start_cycle;
      endcase
      band = new(model.queue_charge, limit);
      foreach (frames[i]) band.add(frames[i], (frames[i] == victim) ? discard_cycle : -1);
      band.decide();
      if (band.of(victim) != LimitAdmit)
        env.error($sformatf("the model does not admit the %s frame surely", kinds[kind]));

      // good frames cut while the discarded frame's cells counted, and kept after them
      gone = band.gone_at(victim);
      foreach (frames[i]) begin
        longint first;
        longint last;
        if (frames[i] == victim || frames[i].rx_start_cycle < victim.rx_start_cycle) continue;
        band.decision_span(frames[i], first, last);
        if (band.of(frames[i]) == LimitDrop && last <= gone) cut_here++;
        if (band.of(frames[i]) == LimitAdmit && first > gone) kept_here++;
      end
      env.note($sformatf(
               "discard at cycle %0d, model: %0d short frames surely cut while its cells counted, %0d surely kept after",
               discard_cycle,
               cut_here,
               kept_here
               ));
      if (cut_here == 0 || kept_here == 0)
        env.error("the round did not cut frames beside the discarded frame and keep frames after it");
      cut_by_discard += cut_here;
      kept_after += kept_here;
      check_depth(band, peak);
      $display("measure: top-%s round %0d %s frame, QUEUE_PEAK %0d at QUEUE_LIMIT %0d", name, round,
               kinds[kind], peak, limit);

      // the discarded frame counts in ADMIT, and so does the frame that cuts it
      release_queue();
      check_frames(band, senders, frames, admit_before, drop_before, '{(kind == 2) ? 2 : 1, 0});
    end
    $display("target: top-%s %0d short frames cut by the cells of discarded frames, %0d kept after the discards",
             name, cut_by_discard, kept_after);
    $display("target: top-%s %0d of %0d good frames decided surely by the model, %0d either (%0d of them admitted)",
             name, frames_sure, frames_seen, frames_either, either_admitted);
    tests.finish_traffic(100000);
  endtask
endclass
