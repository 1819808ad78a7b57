// Top-level tests of frames that straddle a commit

class krn_tests_commit;
  krn_tests    tests;
  krn_env      env;
  krn_model    model;
  string       name;

  // ports that send, and the port that holds their frames behind a pause
  int          senders      [3] = '{0, 1, 3};
  int          holder = 2;

  // apply cycle of the current commit, and whether its write has finished
  longint      commit_cycle;
  bit          commit_done;

  // frames sent since the last release, and each frame's commit
  krn_frame    held         [$];
  krn_frame    round_frames [$];
  longint      frame_commit [int unsigned];
  bit          frame_second [int unsigned];

  // counts per priority (1 to 4), direction (to set B or back to A) and side
  // of the commit: before, after, surely straddling, possibly straddling
  int unsigned seen         [5] [2] [4];
  int unsigned certain      [5] [2] [4];

  // admitted frames per group with cells on both sides of their commit, and
  // the most cells whose bucket the model left open
  int unsigned crossing     [krn_pkg::NumGroups];
  int          most_doubt;

  // +COMMIT_TRACE prints every frame with its side of the commit
  bit          trace;

  // whether the shared limit of group 3 alternates with the map, and
  // whether LOSSLESS and the minimum reserves alternate instead of the map
  static bit   vary_limit = 1;
  static bit   vary_class = 0;

  // commits between releases of the held frames
  int          release_every = 8;

  function new(krn_tests tests);
    this.tests = tests;
    trace = $test$plusargs("COMMIT_TRACE");
    env = tests.env;
    model = tests.model;
    name = tests.name;
  endfunction

  task run();
    case (name)
      "commit_split_frame": commit_split_frame();
      "commit_split_map": begin
        vary_limit = 0;
        commit_split_frame();
      end
      "commit_split_lossless": begin
        vary_class = 1;
        release_every = 4;
        commit_split_frame();
      end
      "headroom_limit_grows": headroom_limit_grows();
      "lossless_toggle_xoff": lossless_toggle_xoff();
      "wred_class_commit": wred_class_commit();
      "lossless_toggle_free": lossless_toggle_free();
      "reserve_lowered": reserve_lowered();
      "reserve_pool_gap": reserve_pool_gap();
      default: begin
        krn_tests_limit next = new(tests);
        next.run();
      end
    endcase
  endtask

  // Group of a sweep priority in set A (second = 0) or set B
  static function int group_of(int prio, bit second);
    if (vary_class) return prio;
    case (prio)
      1: return second ? 2 : 1;
      2: return 3;
      3: return second ? 1 : 3;
      default: return second ? 0 : 4;
    endcase
  endfunction

  // Outcome of a frame of a priority classified with one set and decided
  // with another. With the map alternating, group 3 admits in set A only, or
  // in both sets when its limit stays, groups 0 and 1 always, groups 2 and 4
  // never. With LOSSLESS alternating, groups 1 and 3 admit the frames
  // classified lossless in A, group 2 admits in its minimum reserve of A, and
  // group 4 always admits.
  static function bit admits(int prio, bit class_second, bit second);
    int group = group_of(prio, class_second);
    if (vary_class)
      case (group)
        1, 3: return lossless_in(group, class_second);
        2: return !second;
        default: return 1;
      endcase
    case (group)
      0, 1: return 1;
      3: return !second || !vary_limit;
      default: return 0;
    endcase
  endfunction

  // Groups 1 and 3 are lossless in set A only
  static function bit lossless_in(int group, bit second);
    return (group == 1 || group == 3) && !second;
  endfunction

  static function krn_port_regs_t with_set(krn_port_regs_t cfg, bit second);
    for (int prio = 1; prio <= 4; prio++) cfg.live.prio_group[prio] = 3'(group_of(prio, second));
    if (vary_class) begin
      cfg.live.lossless = second ? 4'b0000 : 4'b1010;
      cfg.live.headroom[3] = second ? 20'd0 : 20'd800;
      cfg.live.min_reserve[2] = second ? 20'd0 : 20'd1000;
      cfg.live.min_reserve[krn_pkg::LossyGroup] = second ? 20'd800 : 20'd0;
      return cfg;
    end
    cfg.live.shared_limit[3] = (second && vary_limit) ? 20'd0 : 20'hFFFFF;
    return cfg;
  endfunction

  // Side of the commit: 0 decided before, 1 classified after, 2 classified
  // before and surely decided after, 3 classified before and decided on
  // either side
  function int side_of(krn_frame frame, longint apply_cycle);
    if (frame.rx_start_cycle + model.group_after_first_beat >= apply_cycle) return 1;
    if (frame.decide_late < apply_cycle) return 0;
    if (frame.decide_early >= apply_cycle) return 2;
    return 3;
  endfunction

  // Outcome by the rule, group and class from the first beat and limits and
  // reserves from the decision: 1 admitted, 0 dropped, -1 either
  static function int rule_outcome(int prio, bit second, bit class_second, krn_frame frame,
                                   longint apply_cycle);
    if (frame.decide_late < apply_cycle) return admits(prio, class_second, !second);
    if (frame.decide_early >= apply_cycle) return admits(prio, class_second, second);
    if (admits(prio, class_second, !second) == admits(prio, class_second, second))
      return admits(prio, class_second, second);
    return -1;
  endfunction

  // A RoCEv2 frame over IPv6 behind one or two tags, whose CNP check reads
  // past the first cell, or now and then one that decides at its first cell
  function krn_frame sweep_frame(int prio, int unsigned wire_len);
    krn_frame frame;
    int kind = $urandom % 10;
    int tags = 1 + $urandom % 2;
    if (kind < 8) frame = krn_frame_builder::build(wire_len, tags, prio, 6, $urandom % 64, 0, 1, 0);
    else if (kind == 8) frame = krn_frame_builder::build(wire_len, tags, prio, 4, $urandom % 64, 0, 1, 0);
    else frame = krn_frame_builder::build(wire_len, tags, prio, 0, 0, 0, 0, 0);
    frame.dest = 16'(1 << holder);
    frame.tc = 3'(prio);

    // hold the frame after its first beat or before its fifth
    if ($urandom % 5 != 0) begin
      frame.hold_offset = ($urandom % 2) ? 16 : 64;
      frame.hold_cycles = 1 + $urandom % 60;
    end
    return frame;
  endfunction

  // Watch the block take the COMMIT write, give the model the apply cycle
  // and check that BVALID rises in it
  task watch_commit();
    longint address_cycle = -1;
    longint data_cycle = -1;
    longint taken;
    string problem;
    while (address_cycle < 0 || data_cycle < 0) begin
      @(negedge env.vif.clk);
      #1;
      if (address_cycle < 0 && env.vif.awvalid && env.vif.awready) address_cycle = env.cycle;
      if (data_cycle < 0 && env.vif.wvalid && env.vif.wready) data_cycle = env.cycle;
    end
    taken = (address_cycle > data_cycle) ? address_cycle : data_cycle;
    commit_cycle = taken + 86;
    problem = model.commit_taken(commit_cycle);
    if (problem != "") env.error(problem);
    while (!env.vif.bvalid) begin
      @(negedge env.vif.clk);
      #1;
    end
    if (env.cycle != commit_cycle)
      env.error($sformatf("COMMIT taken in cycle %0d raised BVALID in %0d, expected %0d", taken,
                          env.cycle, commit_cycle));
  endtask

  task commit_now();
    commit_done = 0;
    fork
      watch_commit();
      begin
        env.commit();
        commit_done = 1;
      end
    join_none
  endtask

  // One commit with a frame of every sender placed around its apply cycle.
  // The apply cycle is about 88 cycles after the write starts, and each
  // sender's first frame starts u cycles before it, with u swept over the
  // frame's hold and second cell, or over the whole of a long frame.
  task sweep_round(bit second);
    int offsets[$];
    krn_frame frames[$];
    int ports[$];
    int earliest = 0;
    int latest = 0;

    // shadow copies of the next set
    for (int p = 0; p < NumPorts; p++) begin
      krn_port_regs_t next = with_set(model.port_cfg[p], second);
      model.staged_cfg[p] = next;
      if (vary_class) begin
        env.write_reg(krn_regs::port_setting(p, krn_regs::Lossless), {28'd0, next.live.lossless});
        env.write_reg(krn_regs::port_setting(p, krn_regs::Headroom + 4 * 3),
                      {12'd0, next.live.headroom[3]});
        env.write_reg(krn_regs::port_setting(p, krn_regs::MinReserve + 4 * 2),
                      {12'd0, next.live.min_reserve[2]});
        env.write_reg(krn_regs::port_setting(p, krn_regs::MinReserve + 4 * krn_pkg::LossyGroup),
                      {12'd0, next.live.min_reserve[krn_pkg::LossyGroup]});
        continue;
      end
      env.write_reg(krn_regs::port_setting(p, krn_regs::PrioGroup),
                    krn_regs::nibbles(next.live.prio_group));
      env.write_reg(krn_regs::port_setting(p, krn_regs::SharedLimit + 4 * 3),
                    {12'd0, next.live.shared_limit[3]});
    end
    model.staged_glb = model.glb_cfg;

    // place the frames
    foreach (senders[i]) begin
      int p = senders[i];
      bit long_frame = $urandom % 10 < 3;
      int unsigned wire_len = long_frame ? 2000 + $urandom % 7217 : 88 + $urandom % 1431;
      krn_frame target = sweep_frame(1 + $urandom % 4, wire_len);
      int span = long_frame ? int'((wire_len + 11) / 16) : 14;
      int u = -6 + int'($urandom % (span + target.hold_cycles + 21));
      offsets.push_back(88 - u);
      frames.push_back(target);
      ports.push_back(p);
      repeat (1 + $urandom % 2) begin
        offsets.push_back(88 - u);
        frames.push_back(sweep_frame(1 + $urandom % 4, 88 + $urandom % 1431));
        ports.push_back(p);
      end
      if (88 - u < earliest) earliest = 88 - u;
      if (88 - u > latest) latest = 88 - u;
    end

    // hand each frame to its peer at its offset from the write, which starts at offset 0
    for (int at = earliest; at <= latest; at++) begin
      if (at == 0) commit_now();
      foreach (frames[i])
      if (offsets[i] == at) begin
        env.send(ports[i], frames[i]);
        frame_second[frames[i].id] = second;
        round_frames.push_back(frames[i]);
        held.push_back(frames[i]);
      end
      env.wait_cycles(1);
    end
    if (latest < 0) commit_now();
    while (!commit_done || !env.senders_idle()) env.wait_cycles(10);
    foreach (round_frames[i]) frame_commit[round_frames[i].id] = commit_cycle;
    env.wait_cycles(100);
  endtask

  // The rule's outcome against the model for every frame of the rounds since the last call
  function void check_round();
    foreach (round_frames[i]) begin
      krn_frame frame = round_frames[i];
      bit second = frame_second[frame.id];
      int side = side_of(frame, frame_commit[frame.id]);
      bit class_second = (side == 1) ? second : !second;
      int outcome = rule_outcome(frame.prio, second, class_second, frame, frame_commit[frame.id]);
      if (trace)
        env.note($sformatf("%s first beat %0d, decision %0d to %0d, commit %0d, side %0d, model %s",
                           frame.describe(), frame.rx_start_cycle, frame.decide_early,
                           frame.decide_late, frame_commit[frame.id], side,
                           frame.may_drop ? "either" : (frame.admitted ? "admit" : "drop")));
      seen[frame.prio][second][side]++;
      if (!frame.may_drop) certain[frame.prio][second][side]++;
      if (!frame.may_drop && frame.admitted && frame.rx_cell_cycles.size() != 0 &&
          frame.rx_cell_cycles[0] < frame_commit[frame.id] &&
          frame.rx_cell_cycles[$] > frame_commit[frame.id] + 8)
        crossing[frame.group]++;
      if (frame.group != group_of(frame.prio, class_second))
        env.error($sformatf("model put %s (first beat %0d, commit %0d) in group %0d", frame.describe(),
                            frame.rx_start_cycle, frame_commit[frame.id], frame.group));
      if (vary_class && frame.lossless != lossless_in(frame.group, class_second))
        env.error($sformatf("model took %s (first beat %0d, commit %0d) as %s", frame.describe(),
                            frame.rx_start_cycle, frame_commit[frame.id], frame.lossless ? "lossless" : "lossy"));
      if (outcome >= 0 && (frame.may_drop || frame.admitted != outcome))
        env.error($sformatf("%s (first beat %0d, decision %0d to %0d, commit %0d): model %s, rule %s",
                            frame.describe(), frame.rx_start_cycle, frame.decide_early, frame.decide_late,
                            frame_commit[frame.id], frame.may_drop ? "either" : (frame.admitted ? "admit" : "drop"),
                            outcome ? "admit" : "drop"));
      if (outcome < 0 && !frame.may_drop)
        env.error($sformatf("%s: model certain where the rule allows both outcomes", frame.describe()));
    end
    round_frames.delete();
  endfunction

  // Cells of every group against the model, within the cells of uncertain
  // frames and of the cells whose bucket the model leaves open
  task check_uses();
    int low[krn_pkg::MaxCopies][krn_pkg::NumGroups];
    int high[krn_pkg::MaxCopies][krn_pkg::NumGroups];
    foreach (low[p, g]) begin
      low[p][g] = model.shared_use[p][g] - model.bucket_doubt[p][g];
      high[p][g] = model.shared_use[p][g] + model.bucket_doubt[p][g];
      if (model.bucket_doubt[p][g] > most_doubt) most_doubt = model.bucket_doubt[p][g];
    end
    foreach (held[i])
    if (held[i].may_drop) begin
      if (held[i].admitted) low[held[i].ingress][held[i].group] -= held[i].cells();
      else high[held[i].ingress][held[i].group] += held[i].cells();
    end
    foreach (senders[i])
    for (int g = 0; g < krn_pkg::NumGroups; g++) begin
      logic [31:0] value;
      int p = senders[i];
      env.read_reg(krn_regs::port_status(p, krn_regs::SharedUse + 4 * g), value);
      if (int'(value) < low[p][g] || int'(value) > high[p][g])
        env.error($sformatf("port %0d SHARED_USE[%0d] is %0d, model %0d..%0d", p, g, value, low[p][g],
                            high[p][g]));
      if (g < krn_pkg::NumLossless) begin
        int doubt = model.bucket_doubt[p][g];
        env.read_reg(krn_regs::port_status(p, krn_regs::HeadroomUse + 4 * g), value);
        if (int'(value) < model.head_use[p][g] - doubt || int'(value) > model.head_use[p][g] + doubt)
          env.error($sformatf("port %0d HEADROOM_USE[%0d] is %0d, model %0d..%0d", p, g, value,
                              model.head_use[p][g] - doubt, model.head_use[p][g] + doubt));
      end
    end
  endtask

  // Let the held frames leave and hold the next ones again
  task release_held(bit hold_again);
    tests.pfc_to_block(holder, 8'hFF, 0);
    env.drain(100000);
    if (trace)
      foreach (held[i])
        env.note($sformatf("id %0d prio %0d hold %0d at %0d check %0d first beat %0d decision %0d to %0d from commit, %s, block %s",
                           held[i].id, held[i].prio, held[i].hold_cycles, held[i].hold_offset,
                           held[i].cnp_check_end, held[i].rx_start_cycle - frame_commit[held[i].id],
                           held[i].decide_early - frame_commit[held[i].id],
                           held[i].decide_late - frame_commit[held[i].id],
                           frame_second[held[i].id] ? "to B" : "to A",
                           held[i].sent_ports != 0 || env.scoreboard.unexpected_tag.exists(held[i].id) ?
                           "sent" : "dropped"));
    held.delete();
    if (!hold_again) return;
    tests.pfc_to_block(holder, 8'hFF, 16'hFFFF);
    env.wait_cycles(300);
  endtask

  // A frame's first beat and its admission decision on the two sides of a commit
  //
  // Sets A and B differ in the priority map and in the shared limit of group
  // 3. Priority 1 moves between group 1, which admits, and group 2, which
  // drops, so its frames show the group taken at the first beat. Priority 2
  // stays in group 3, whose limit admits in A and drops in B, so its frames
  // show the limits taken at the decision. Priority 3 moves from group 3 in A
  // to group 1 in B, so a frame classified in A and decided in B is the only
  // one that drops. Priority 4 moves between lossy group 4, which drops, and
  // lossless group 0. Every commit alternates the sets.
  //
  // commit_split_map keeps the limit of group 3 in both sets, so that every
  // outcome follows from the group of the first beat alone, whatever the
  // decision cycle.
  //
  // commit_split_lossless keeps the map and alternates LOSSLESS, the headroom
  // of group 3 and the minimum reserves of groups 2 and 4 instead. Lossy
  // frames of group 1 meet a queue limit of zero and those of group 3 a
  // shared limit of zero, so priorities 1 and 3 show the class taken at the
  // first beat. Group 2 admits in its reserve of set A only, so priority 2
  // shows the reserves taken at the decision. The frames of groups 2, 3 and 4
  // that are charged across a commit show each cell in the bucket of its
  // write cycle.
  task commit_split_frame();
    int rounds = 96;
    int unsigned straddling = 0;
    int unsigned straddling_certain = 0;
    int unsigned surely = 0;
    tests.start(50.0, 0);

    // other cycle offsets than the specification's, to find the block's own
    if ($value$plusargs("GROUP_AFTER_FIRST_BEAT=%d", model.group_after_first_beat) |
        $value$plusargs("DECISION_AFTER_FIRST_CELL=%d", model.decision_after_first_cell) |
        $value$plusargs("DECISION_AFTER_CELL=%d", model.decision_after_cell))
      env.note($sformatf("map read %0d cycles after the first beat, decision %0d cycles after the first cell or %0d after the second",
                         model.group_after_first_beat, model.decision_after_first_cell,
                         model.decision_after_cell));
    env.max_cycles = 1000000;
    if (trace) env.max_errors = 100000;
    for (int p = 0; p < NumPorts; p++) begin
      if (vary_class) begin
        model.port_cfg[p].live.headroom[1] = 20'd100;
        model.port_cfg[p].live.shared_limit[2] = 20'd0;
        model.port_cfg[p].live.shared_limit[3] = 20'd0;
      end else begin
        model.port_cfg[p].live.lossless = 4'b0001;
        model.port_cfg[p].live.prio_group[6] = 3'd0;
        model.port_cfg[p].live.headroom[0] = 20'd600;
        model.port_cfg[p].live.shared_limit[2] = 20'd0;
        model.port_cfg[p].live.shared_limit[krn_pkg::LossyGroup] = 20'd0;
      end
      model.port_cfg[p] = with_set(model.port_cfg[p], vary_class);
    end

    // Start in set B, so that the model follows the first XOFF of group 3
    // from its commit. Lossy frames of priority 1 meet a queue limit of zero,
    // and the peers keep sending into the XOFF of group 3.
    if (vary_class) begin
      model.port_cfg[holder].live.queue_limit[1] = 20'd0;
      foreach (senders[i]) env.rx[senders[i]].honour_pfc = 0;
      env.scoreboard.pfc_exact = 1;
    end
    env.configure();
    model.commit_tracking = 1;
    tests.pfc_to_block(holder, 8'hFF, 16'hFFFF);
    env.wait_cycles(300);

    for (int round = 0; round < rounds; round++) begin
      bit second = (round % 2 == 0) != vary_class;
      sweep_round(second);
      check_round();
      check_uses();
      if (round % release_every == release_every - 1) begin
        env.note($sformatf("round %0d of %0d, %0d frames matched", round + 1, rounds, env.scoreboard.matched));
        release_held(round + 1 < rounds);
      end
    end
    tests.finish_traffic(100000);

    // frames per side of the commit, and how many the model was certain of
    for (int prio = 1; prio <= 4; prio++)
    for (int second = 0; second < 2; second++) begin
      env.note($sformatf(
               "priority %0d to set %s: before %0d/%0d, after %0d/%0d, surely straddling %0d/%0d, possibly straddling %0d/%0d (certain/seen)",
               prio, second ? "B" : "A", certain[prio][second][0], seen[prio][second][0],
               certain[prio][second][1], seen[prio][second][1], certain[prio][second][2],
               seen[prio][second][2], certain[prio][second][3], seen[prio][second][3]));
      straddling += seen[prio][second][2] + seen[prio][second][3];
      straddling_certain += certain[prio][second][2] + certain[prio][second][3];
      surely += certain[prio][second][2];

      // every priority and direction must have straddling frames the model decided
      if (certain[prio][second][2] + certain[prio][second][3] < 4)
        env.error($sformatf("priority %0d to set %s: only %0d straddling frames decided", prio,
                            second ? "B" : "A", certain[prio][second][2] + certain[prio][second][3]));
    end
    $display("measure: %0d frames straddled a commit, the model was certain of %0d, %0d of them decided surely after it",
             straddling, straddling_certain, surely);
    if (straddling_certain * 4 < straddling * 3)
      env.error("the model was certain of fewer than three quarters of the straddling frames");
    if (vary_class) begin
      check_class_counts();
      return;
    end
    for (int prio = 2; prio <= 3; prio++)
    if (certain[prio][1][2] < 4)
      env.error($sformatf("priority %0d: only %0d frames classified in A surely decided in B", prio,
                          certain[prio][1][2]));
  endtask

  // Frames that tell the class of the first beat from the class of the
  // decision, and the reserves of the decision from those of each charge
  function void check_class_counts();
    for (int prio = 1; prio <= 3; prio += 2)
    for (int second = 0; second < 2; second++)
    if (certain[prio][second][2] < 4)
      env.error($sformatf("priority %0d: only %0d frames classified in %s surely decided in %s", prio,
                          certain[prio][second][2], second ? "A" : "B", second ? "B" : "A"));
    if (certain[2][1][2] < 4)
      env.error($sformatf("priority 2: only %0d frames classified in A surely decided in B",
                          certain[2][1][2]));
    for (int g = 2; g < krn_pkg::NumGroups; g++) begin
      env.note($sformatf("group %0d: %0d admitted frames with cells on both sides of a commit", g,
                         crossing[g]));
      if (crossing[g] < 4)
        env.error($sformatf("group %0d: only %0d admitted frames charged across a commit", g,
                            crossing[g]));
    end
    $display("measure: at most %0d cells of a group with a bucket open across a commit", most_doubt);
  endfunction

  // Outcome of a lossless frame of group 0 of port 0 by the admission rule alone,
  // on a quiet block with alpha one and no minimum reserve, and the
  // buckets of its cells. The free shared pool is the pool less the shared
  // cells of the other groups and of group 0.
  static function bit spec_admit(int pool, int others, int headroom, int cells, inout int shared,
                                 inout int held);
    if (shared >= pool - others - shared && held >= headroom) return 0;
    for (int c = 0; c < cells; c++)
    if (shared < pool - others - shared) shared++;
    else held++;
    return 1;
  endfunction

  // Send lossless frames from port 0 to port 1 one at a time, each against the rule
  task send_spaced(string phase, int count, int pool, int others, int headroom, ref int shared,
                   ref int held, ref krn_frame frames[$], ref bit expected[$]);
    int admitted = 0;
    for (int n = 0; n < count; n++) begin
      krn_frame frame = tests.frame_of(0, 1, 3, 132 + $urandom % 385);
      bit admit = spec_admit(pool, others, headroom, frame.cells(), shared, held);

      // leave the previous frame's charges settled for the model's decision
      env.send(0, frame);
      while (frame.rx_end_cycle == 0) env.wait_cycles(1);
      env.wait_cycles(80);
      frames.push_back(frame);
      expected.push_back(admit);
      admitted += admit;
      if (!frame.lossless || frame.group != 0)
        env.error($sformatf("%s: model puts %s outside lossless group 0", phase, frame.describe()));
      if (frame.may_drop)
        env.error($sformatf("%s: model uncertain of %s", phase, frame.describe()));
      else if (frame.admitted != admit)
        env.error($sformatf("%s: model %s %s, the rule %s it (shared %0d, headroom %0d after it)",
                            phase, frame.admitted ? "admits" : "drops", frame.describe(),
                            admit ? "admits" : "drops", shared, held));
    end
    env.note($sformatf("%s: %0d of %0d frames admitted by the rule, group 0 shared %0d headroom %0d",
                       phase, admitted, count, shared, held));
  endtask

  // SHARED_USE[0], HEADROOM_USE[0] and the XOFF bit of port 0 against the model and the rule
  // The block can split a group's cells between the shared pool and headroom
  // within the model's band, so only their sum is exact.
  task check_group(string phase, int shared, int held, bit xoff);
    logic [31:0] shared_read;
    logic [31:0] held_read;
    logic [31:0] state;
    int least = model.head_least(0, 0);
    int most = model.head_most(0, 0);
    env.read_reg(krn_regs::port_status(0, krn_regs::SharedUse), shared_read);
    env.read_reg(krn_regs::port_status(0, krn_regs::HeadroomUse), held_read);
    env.read_reg(krn_regs::port_status(0, krn_regs::PfcState), state);
    env.note($sformatf("%s: SHARED_USE[0] %0d HEADROOM_USE[0] %0d XOFF %0d, model %0d %0d (%0d to %0d) %0d, rule %0d %0d %0d",
                       phase, shared_read, held_read, state[8], model.shared_use[0][0],
                       model.head_use[0][0], least, most, model.xoff[0][0], shared, held, xoff));
    if (int'(shared_read + held_read) != model.shared_use[0][0] + model.head_use[0][0] ||
        int'(held_read) < least || int'(held_read) > most || state[8] != model.xoff[0][0])
      env.error($sformatf("%s: block shared %0d headroom %0d XOFF %0d, model %0d in all with headroom %0d to %0d, XOFF %0d",
                          phase, shared_read, held_read, state[8],
                          model.shared_use[0][0] + model.head_use[0][0], least, most,
                          model.xoff[0][0]));
    if (model.shared_use[0][0] != shared || model.head_use[0][0] != held || model.xoff[0][0] != xoff)
      env.error($sformatf("%s: model shared %0d headroom %0d XOFF %0d, rule %0d %0d %0d", phase,
                          model.shared_use[0][0], model.head_use[0][0], model.xoff[0][0], shared,
                          held, xoff));
  endtask

  // Lossless frames that find headroom full after their dynamic limit has grown
  //
  // Group 0 (priority 3) is lossless on a dynamic limit with alpha one in a
  // shared pool of 1,000 cells, with 40 cells of headroom, and the peer of
  // port 0 ignores PFC. Lossy frames held at port 3 take most of the pool, so
  // group 0 of port 0 reaches its limit, fills its headroom and loses frames.
  // Releasing the lossy frames raises the limit far above the shared use
  // while the full headroom keeps the group in XOFF. The frames sent then go
  // to the shared pool until the limit is met again, and only the frames
  // after that are dropped.
  task headroom_limit_grows();
    int pool = 1000;
    int headroom = 40;
    int lossy_cells = 0;
    int shared = 0;
    int held = 0;
    int admitted = 0;
    int dropped = 0;
    int late_admitted = 0;
    int xoff_steps;
    int unsigned pfc_before;
    int unsigned xoff_before;
    longint waited = 0;
    krn_frame frames[$];
    bit expected[$];
    int late_from;
    tests.start(25.0, 0);
    env.max_cycles = 400000;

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
      model.port_cfg[p].live.refresh = 16'h0400;
    end
    env.configure();
    env.rx[0].honour_pfc = 0;
    env.scoreboard.pfc_exact = 1;
    if (model.shared_pool() != pool)
      env.error($sformatf("shared pool %0d cells in the model, %0d set", model.shared_pool(), pool));

    // hold lossy frames at port 3 and group 0 of port 0 at port 1
    tests.pfc_to_block(3, 8'h20, 16'hFFFF);
    tests.pfc_to_block(1, 8'h08, 16'hFFFF);
    env.wait_cycles(300);
    repeat (30 + $urandom % 10) begin
      krn_frame frame = tests.frame_of(2, 3, 5, 1028);
      env.send(2, frame);
      lossy_cells += frame.cells();
    end
    while (!env.rx[2].idle()) env.wait_cycles(100);
    env.wait_cycles(500);
    env.note($sformatf("%0d lossy cells held at port 3", lossy_cells));
    if (model.shared_use[2][krn_pkg::LossyGroup] != lossy_cells)
      env.error($sformatf("model holds %0d lossy cells, %0d sent",
                          model.shared_use[2][krn_pkg::LossyGroup], lossy_cells));

    // fill group 0 past its limit and its headroom
    send_spaced("before the release", 70, pool, lossy_cells, headroom, shared, held, frames,
                expected);
    if (held < headroom || frames.size() == 0 || expected[$])
      env.error("group 0 never filled its headroom before the release");
    env.wait_cycles(300);
    check_group("before the release", shared, held, 1);
    if (env.scoreboard.pfc_xoff_prio[0][3] == 0) env.error("port 0 sent no XOFF for priority 3");

    // release the lossy frames, so the limit grows while the headroom stays full
    tests.pfc_to_block(3, 8'h20, 0);
    while (model.shared_use[2][krn_pkg::LossyGroup] != 0 && waited < 100000) begin
      env.wait_cycles(100);
      waited += 100;
    end
    env.wait_cycles(500);
    env.note($sformatf("lossy cells left, group 0 limit %0d cells over shared use %0d",
                       model.shared_limit(0, 0), model.shared_use[0][0]));
    if (model.shared_use[2][krn_pkg::LossyGroup] != 0) env.error("the lossy frames did not leave");
    if (model.shared_limit(0, 0) <= model.shared_use[0][0] + 16)
      env.error("the limit of group 0 did not grow past its shared use");
    check_group("after the release", shared, held, 1);

    // send into the grown limit with the headroom full and the group in XOFF
    late_from = frames.size();
    xoff_steps = model.xoff_log[0][0].size();
    pfc_before = env.scoreboard.pfc_seen[0];
    xoff_before = env.scoreboard.pfc_xoff_prio[0][3];
    send_spaced("limit grown", 100, pool, 0, headroom, shared, held, frames, expected);
    for (int i = late_from; i < frames.size(); i++) late_admitted += expected[i];
    if (late_admitted == 0 || late_admitted == frames.size() - late_from)
      env.error($sformatf("%0d of %0d frames admitted after the release, the rule must admit some and drop some",
                          late_admitted, frames.size() - late_from));
    if (model.xoff_log[0][0].size() != xoff_steps)
      env.error("group 0 of port 0 left XOFF in the model while frames arrived");
    env.wait_cycles(300);
    check_group("limit met again", shared, held, 1);
    env.note($sformatf("%0d PFC frames sent by port 0 while the limit was grown, %0d with priority 3 in XOFF",
                       env.scoreboard.pfc_seen[0] - pfc_before,
                       env.scoreboard.pfc_xoff_prio[0][3] - xoff_before));
    if (env.scoreboard.pfc_seen[0] == pfc_before ||
        env.scoreboard.pfc_xoff_prio[0][3] - xoff_before != env.scoreboard.pfc_seen[0] - pfc_before)
      env.error("port 0 must refresh XOFF for priority 3 in every PFC frame while the limit is grown");

    // release group 0 and drain
    tests.pfc_to_block(1, 8'h08, 0);
    tests.finish_traffic(200000);

    // every frame sent or dropped as the model and the rule expect
    foreach (frames[i]) begin
      bit sent = frames[i].sent_ports != 0 || env.scoreboard.unexpected_tag.exists(frames[i].id);
      admitted += expected[i];
      dropped += !expected[i];
      if (sent != expected[i])
        env.error($sformatf("%s %s by the block, the rule %s it", frames[i].describe(),
                            sent ? "sent" : "dropped", expected[i] ? "admits" : "drops"));
    end
    env.expect_counter(0, krn_regs::CntDropPfc, "DROP_PFC", dropped);
    env.expect_counter(0, krn_regs::CntAdmit, "ADMIT", admitted);
    $display("measure: top-%s %0d frames, %0d admitted and %0d dropped, %0d admitted with headroom full in XOFF",
             name, frames.size(), admitted, dropped, late_admitted);
  endtask

  // PFC frames seen on the transmit stream of the watched port
  typedef struct {
    longint      start;
    logic [7:0]  enables;
    int unsigned times[8];
  } pfc_seen_t;

  pfc_seen_t   pfc_log     [$];
  int          pfc_checked;
  longint      bvalid_cycle;

  function string pfc_text(logic [7:0] enables, int unsigned times[8]);
    string text = $sformatf("enables %02h, times", enables);
    foreach (times[r]) text = {text, $sformatf(" %0d", times[r])};
    return text;
  endfunction

  // Record every PFC frame that leaves on one port, with the cycle of its first beat
  task watch_pfc(int port);
    byte unsigned bytes[$];
    longint start = -1;
    forever begin
      @(negedge env.vif.clk);
      #1;
      if (!(env.vif.tx_tvalid[port] && env.vif.tx_tready[port])) continue;
      if (env.vif.tx_tuser[port]) begin
        bytes.delete();
        start = env.cycle;
      end
      for (int i = 0; i < KeepBits; i++)
      if (env.vif.tx_tkeep[port][i]) bytes.push_back(env.vif.tx_tdata[port][8*i+:8]);
      if (env.vif.tx_tlast[port] && bytes.size() >= 34 && {bytes[12], bytes[13]} == 16'h8808) begin
        pfc_seen_t seen;
        seen.start = start;
        seen.enables = bytes[17];
        foreach (seen.times[r]) seen.times[r] = {bytes[18+2*r], bytes[19+2*r]};
        pfc_log.push_back(seen);
        env.note($sformatf("PFC frame on port %0d from cycle %0d: %s", port, start,
                           pfc_text(seen.enables, seen.times)));
      end
    end
  endtask

  // Step to the next cycle, just after its inputs are driven, and note BVALID
  task next_cycle();
    @(negedge env.vif.clk);
    #1;
    if (env.vif.bvalid && bvalid_cycle < 0) bvalid_cycle = env.cycle;
  endtask

  // Write 1 to COMMIT on channels driven here, and read PFC_STATE of a port
  // with each read showing the state of cycle t + offset. The block takes one
  // read at a time, so the offsets must be at least 7 cycles apart.
  task commit_sampled(int port, int offsets[$], output longint taken, output logic [31:0] states[$]);
    longint address_cycle = -1;
    longint data_cycle = -1;
    string problem;
    states.delete();
    env.axil.lock.get();
    bvalid_cycle = -1;

    // present address and data together and take the response at once
    next_cycle();
    env.vif.awaddr  = krn_pkg::CsrAddrBits'(krn_regs::Commit);
    env.vif.awvalid = 1;
    env.vif.wdata   = 32'h1;
    env.vif.wstrb   = 4'hF;
    env.vif.wvalid  = 1;
    env.vif.bready  = 1;
    forever begin
      if (address_cycle < 0 && env.vif.awvalid && env.vif.awready) address_cycle = env.cycle;
      if (data_cycle < 0 && env.vif.wvalid && env.vif.wready) data_cycle = env.cycle;
      if (address_cycle >= 0 && data_cycle >= 0) break;
      next_cycle();
      if (address_cycle >= 0) env.vif.awvalid = 0;
      if (data_cycle >= 0) env.vif.wvalid = 0;
    end
    taken = (address_cycle > data_cycle) ? address_cycle : data_cycle;
    problem = model.commit_taken(taken + 86);
    if (problem != "") env.error(problem);
    env.scoreboard.commit_cycle = taken + 86;
    next_cycle();
    env.vif.awvalid = 0;
    env.vif.wvalid  = 0;

    // one read per offset, its AR handshake two cycles before the cycle it shows
    foreach (offsets[i]) begin
      longint ar_cycle = taken + offsets[i] - 2;
      while (env.cycle < ar_cycle) next_cycle();
      if (env.cycle != ar_cycle || !env.vif.arready) begin
        env.error($sformatf("the read for t + %0d cannot take its AR handshake in cycle %0d",
                            offsets[i], ar_cycle));
        states.push_back('x);
        continue;
      end
      env.vif.araddr  = krn_pkg::CsrAddrBits'(krn_regs::port_status(port, krn_regs::PfcState));
      env.vif.arvalid = 1;
      env.vif.rready  = 1;
      next_cycle();
      env.vif.arvalid = 0;
      while (!env.vif.rvalid) next_cycle();
      if (env.cycle != ar_cycle + 6)
        env.error($sformatf("PFC_STATE read with AR in cycle %0d answered in %0d, expected %0d",
                            ar_cycle, env.cycle, ar_cycle + 6));
      states.push_back(env.vif.rdata);
      next_cycle();
      env.vif.rready = 0;
    end

    // the response of the commit came in t + 86
    while (bvalid_cycle < 0) next_cycle();
    if (bvalid_cycle != taken + 86)
      env.error($sformatf("COMMIT taken in cycle %0d raised BVALID in %0d, expected %0d", taken,
                          bvalid_cycle, taken + 86));
    env.vif.bready = 0;
    env.axil.idle();
    env.axil.lock.put();
  endtask

  // PFC_STATE reads against the model, and the model against the rule. The
  // XOFF bits keep the old state up to t + 86 and show the new one from t + 87.
  function void check_states(int port, longint taken, int offsets[$], logic [31:0] states[$],
                             logic [3:0] old_state, logic [3:0] new_state);
    foreach (offsets[i]) begin
      longint sample = taken + offsets[i];
      logic [3:0] rule = (offsets[i] >= 87) ? new_state : old_state;
      logic [3:0] modelled;
      logic [7:0] paused;
      for (int g = 0; g < krn_pkg::NumLossless; g++) modelled[g] = model.xoff_at(port, g, sample);
      for (int r = 0; r < 8; r++) paused[r] = model.paused_at(port, r, sample);
      if (modelled != rule)
        env.error($sformatf("model XOFF %04b in t + %0d, the rule gives %04b", modelled, offsets[i], rule));
      if (states[i][11:8] !== modelled || states[i][7:0] !== paused)
        env.error($sformatf("port %0d PFC_STATE in t + %0d is %03h, model %03h", port, offsets[i],
                            states[i][11:0], {modelled, paused}));
    end
  endfunction

  // The PFC frames seen since the last check against the frames expected
  function void check_pfc_frames(string phase, logic [7:0] enables[$], int unsigned times[$][8],
                                 longint earliest, longint latest);
    int seen = pfc_log.size() - pfc_checked;
    if (seen != enables.size())
      env.error($sformatf("%s: %0d PFC frames sent, the model expects %0d", phase, seen, enables.size()));
    for (int i = 0; i < seen && i < enables.size(); i++) begin
      pfc_seen_t frame = pfc_log[pfc_checked+i];
      if (frame.enables != enables[i] || frame.times != times[i])
        env.error($sformatf("%s: PFC frame %0d has %s, the model %s", phase, i,
                            pfc_text(frame.enables, frame.times), pfc_text(enables[i], times[i])));
      if (i == 0 && (frame.start <= earliest || frame.start > latest))
        env.error($sformatf("%s: PFC frame at cycle %0d, expected after %0d and by %0d", phase,
                            frame.start, earliest, latest));
    end
    pfc_checked = pfc_log.size();
  endfunction

  // The frame that a commit sends, from the model's states before and after it
  function void commit_frame(int port, logic [7:0] prios_before, logic [3:0] xoff_before,
                             output logic [7:0] enables, output int unsigned times[8]);
    logic [7:0] prios_after = model.lossless_prios(port);
    krn_port_regs_t cfg = model.port_cfg[port];
    enables = prios_after;
    for (int r = 0; r < 8; r++) begin
      int g = cfg.live.prio_group[r];
      bit xoff_now = g < krn_pkg::NumLossless && model.xoff[port][g];
      bit left = g < krn_pkg::NumLossless && prios_before[r] && !prios_after[r] && xoff_before[g];
      if (left) enables[r] = 1'b1;
      times[r] = (prios_after[r] && xoff_now) ? int'(cfg.live.pause_time) : 0;
    end
  endfunction

  function logic [3:0] xoff_of(int port);
    logic [3:0] state;
    for (int g = 0; g < krn_pkg::NumLossless; g++) state[g] = model.xoff[port][g];
    return state;
  endfunction

  // A group made lossy in XOFF and lossless again past its limit
  //
  // Priority 1 of port 0 is in group 1 with a static limit of 90 cells. Lossy
  // frames to paused port 2 fill the shared use to the limit and past it.
  // Seven commits then set and clear LOSSLESS bit 1 of port 0. Each reads
  // PFC_STATE in t + 85, t + 86 or t + 87 and three times later. The PFC
  // frames on port 0 are checked against the model: one frame per commit, a
  // refresh after the first, and one XON once port 2 lets the frames go.
  task lossless_toggle_xoff();
    int sender = 0;
    int holder = 2;
    int group = 1;
    int limit = 90;
    int commits = 7;
    int frames_sent = 0;
    logic [31:0] value;
    logic [7:0] enables[$];
    int unsigned times[$][8];
    tests.start(50.0, 0);
    env.max_cycles = 400000;
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[1] = 3'(group);
      model.port_cfg[p].live.shared_limit[group] = 20'(limit);
      model.port_cfg[p].live.headroom[group] = 20'd300;
      model.port_cfg[p].live.hysteresis[group] = 20'd20;
      model.port_cfg[p].live.refresh = 16'd1000;
    end
    fork
      watch_pfc(sender);
    join_none
    env.configure();
    model.commit_tracking = 1;
    env.scoreboard.pfc_exact = 1;

    // fill group 1 past its limit behind the pause of port 2
    tests.pfc_to_block(holder, 8'h02, 16'hFFFF);
    env.wait_cycles(300);
    repeat (40) begin
      env.send(sender, tests.frame_of(sender, holder, 1, 256));
      frames_sent++;
      env.wait_cycles(80);
    end
    env.wait_cycles(500);
    env.read_reg(krn_regs::port_status(sender, krn_regs::SharedUse + 4 * group), value);
    env.note($sformatf("group %0d of port %0d: SHARED_USE %0d, model %0d, limit %0d", group, sender,
                       value, model.shared_use[sender][group], limit));
    if (int'(value) != model.shared_use[sender][group])
      env.error($sformatf("SHARED_USE[%0d] is %0d, model %0d", group, value, model.shared_use[sender][group]));
    if (model.shared_use[sender][group] < limit)
      env.error("the lossy frames did not take the group to its limit, the test does not apply");
    check_pfc_frames("lossy fill", enables, times, 0, 0);

    for (int n = 0; n < commits; n++) begin
      bit on = n % 2 == 0;
      int first = 85 + (n / 2) % 3;
      int offsets[$] = '{first, first + 7, first + 14, first + 120};
      logic [31:0] states[$];
      logic [7:0] prios_before = model.lossless_prios(sender);
      logic [3:0] xoff_before = xoff_of(sender);
      logic [3:0] rule = xoff_before;
      logic [7:0] expected_enables;
      int unsigned expected_times[8];
      longint taken;
      string phase = $sformatf("commit %0d (LOSSLESS bit %0d cleared)", n + 1, group);

      if (on) phase = $sformatf("commit %0d (LOSSLESS bit %0d set)", n + 1, group);

      // stage the set and commit it
      for (int p = 0; p < NumPorts; p++) model.staged_cfg[p] = model.port_cfg[p];
      model.staged_cfg[sender].live.lossless[group] = on;
      model.staged_glb = model.glb_cfg;
      env.write_reg(krn_regs::port_setting(sender, krn_regs::Lossless),
                    {28'd0, model.staged_cfg[sender].live.lossless});
      rule[group] = on && model.shared_use[sender][group] >= limit;
      commit_sampled(sender, offsets, taken, states);
      env.wait_cycles(300);
      check_states(sender, taken, offsets, states, xoff_before, rule);

      // one frame for the commit
      commit_frame(sender, prios_before, xoff_before, expected_enables, expected_times);
      enables = '{expected_enables};
      times = '{expected_times};
      check_pfc_frames(phase, enables, times, taken + 86, taken + 86 + env.scoreboard.pfc_send_bound);
      env.note($sformatf("%s in cycle %0d, PFC_STATE %03h %03h %03h %03h in t + %0d, %0d, %0d, %0d",
                         phase, taken + 86, states[0][11:0], states[1][11:0], states[2][11:0],
                         states[3][11:0], offsets[0], offsets[1], offsets[2], offsets[3]));

      // one refresh after the first, counted from the start of the commit's frame
      if (n == 0 && pfc_log.size() != 0) begin
        longint from = pfc_log[$].start;
        real interval = model.refresh_cycles(sender);
        while (env.cycle < from + longint'(interval) + 200) env.wait_cycles(100);
        check_pfc_frames("refresh", enables, times, from + longint'(interval) - 2,
                         from + longint'(interval) + env.scoreboard.pfc_send_bound);
        if (pfc_log.size() != 0)
          env.note($sformatf("refresh %0d cycles after the commit's frame, due after %0.1f",
                             pfc_log[$].start - from, interval));
      end
    end

    // let the frames go and expect one XON
    tests.pfc_to_block(holder, 8'h02, 0);
    env.drain(100000);
    if (xoff_of(sender) != 0) env.error("the model left a group of port 0 in XOFF");
    enables = '{8'h02};
    times = '{'{0, 0, 0, 0, 0, 0, 0, 0}};
    check_pfc_frames("release", enables, times, 0, env.cycle);
    env.read_reg(krn_regs::port_status(sender, krn_regs::PfcState), value);
    if (value[11:8] != 0) env.error($sformatf("PFC_STATE of port %0d is %03h after the drain", sender, value));
    tests.finish_traffic(100000);
    $display("measure: top-%s %0d lossy frames, %0d commits, %0d PFC frames on port %0d", name,
             frames_sent, commits, pfc_log.size(), sender);
  endtask

  // A frame of priority 1 without ECT, for one egress port
  function krn_frame plain_frame(int egress, int unsigned wire_len);
    krn_frame frame = krn_frame_builder::build(wire_len, 1, 1, 4, $urandom % 64, 0, 0, 0);
    frame.dest = 16'(1 << egress);
    frame.tc = 3'd1;
    return frame;
  endfunction

  // WRED hits of a frame classified lossless whose group is lossy at its decision
  //
  // Group 1 of every port is lossless, and queue 1 of port 1 has WRED on with
  // WRED_MAX[1] at 0, so that every draw hits. Frames of priority 1 without
  // ECT go from port 0 to that queue. A commit makes group 1 lossy while one
  // frame, held after its first beat, waits for its decision. The frames
  // before it and the held frame are lossless and sent unchanged, and the
  // frames after it are lossy and dropped by WRED.
  task wred_class_commit();
    int sender = 0;
    int egress = 1;
    int lossless_count = 4;
    int lossy_count = 3;
    krn_frame held_frame;
    krn_frame late[$];
    longint value;
    tests.start(50.0, 0);
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[1] = 3'd1;
      model.port_cfg[p].live.lossless[1] = 1'b1;
      model.port_cfg[p].live.headroom[1] = 20'd200;
      model.port_cfg[p].live.wred_en[1] = 1'b1;
      model.port_cfg[p].wred_min[1] = 20'd0;
      model.port_cfg[p].wred_max[1] = 20'd0;
    end
    env.configure();
    for (int p = 0; p < NumPorts; p++) begin
      env.write_reg(krn_regs::port_setting(p, krn_regs::WredEn), {19'd0, model.port_cfg[p].live.wred_en});
      env.write_reg(krn_regs::port_setting(p, krn_regs::WredMax + 4), 32'd0);
    end
    env.commit();
    model.wred.reload(model.port_cfg);
    env.wait_cycles(64);
    model.commit_tracking = 1;

    // lossless frames before the commit
    repeat (lossless_count) begin
      env.send(sender, plain_frame(egress, 200 + $urandom % 800));
      env.wait_cycles(150);
    end
    env.wait_cycles(300);

    // group 1 lossy in the next set, with a frame held across the commit
    for (int p = 0; p < NumPorts; p++) begin
      model.staged_cfg[p] = model.port_cfg[p];
      model.staged_cfg[p].live.lossless[1] = 1'b0;
      env.write_reg(krn_regs::port_setting(p, krn_regs::Lossless), {28'd0, model.staged_cfg[p].live.lossless});
    end
    model.staged_glb = model.glb_cfg;
    held_frame = plain_frame(egress, 600);
    held_frame.hold_offset = 16;
    held_frame.hold_cycles = 300;
    commit_now();
    env.wait_cycles(30);
    env.send(sender, held_frame);
    while (!commit_done) env.wait_cycles(1);
    env.note($sformatf("commit in force from cycle %0d, held frame: first beat %0d, decision %0d to %0d",
                       commit_cycle, held_frame.rx_start_cycle, held_frame.decide_early,
                       held_frame.decide_late));
    if (held_frame.rx_start_cycle >= commit_cycle || held_frame.decide_early < commit_cycle)
      env.error("the held frame does not straddle the commit");
    if (!held_frame.lossless || held_frame.group != 1)
      env.error($sformatf("the model classified the held frame as %s in group %0d",
                          held_frame.lossless ? "lossless" : "lossy", held_frame.group));
    if (!held_frame.admitted || held_frame.may_drop)
      env.error("the model does not admit the held frame for sure");

    // lossy frames after the commit
    env.wait_cycles(400);
    repeat (lossy_count) begin
      krn_frame frame = plain_frame(egress, 200 + $urandom % 800);
      late.push_back(frame);
      env.send(sender, frame);
      env.wait_cycles(150);
    end
    tests.finish_traffic(100000);
    foreach (late[i])
    if (late[i].lossless || late[i].admitted || late[i].may_drop)
      env.error($sformatf("the model did not drop %s for WRED for sure", late[i].describe()));
    if (!held_frame.sent_ports[egress]) env.error($sformatf("%s never left", held_frame.describe()));

    // admissions and WRED drops of the port and the queue
    env.expect_counter(sender, krn_regs::CntAdmit, "ADMIT", lossless_count + 1);
    env.expect_counter(sender, krn_regs::CntDropWred, "DROP_WRED", lossy_count);
    if (model.count_drop[sender][DropWred] != lossy_count)
      env.error($sformatf("model DROP_WRED %0d, %0d frames sent after the commit",
                          model.count_drop[sender][DropWred], lossy_count));
    read_queue_counter(egress, krn_regs::QCntWredDrop, 1, value);
    if (value != model.wred.queue_drops_sure[egress][1] || value != lossy_count)
      env.error($sformatf("port %0d Q_WRED_DROP[1] is %0d, model %0d, frames sent after the commit %0d",
                          egress, value, model.wred.queue_drops_sure[egress][1], lossy_count));
    $display("measure: top-%s %0d lossless frames admitted with every draw hitting, %0d lossy frames dropped",
             name, lossless_count + 1, lossy_count);
  endtask

  task read_queue_counter(int port, int unsigned kind, int queue, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    env.read_reg(krn_regs::queue_counter(port, kind, queue), low);
    env.read_reg(krn_regs::queue_counter(port, kind, queue) + 4, high);
    value = {high[7:0], low};
  endtask

  // Commit LOSSLESS and the shared limit of one group of a port, with
  // PFC_STATE read in t + 86 and t + 87 and the commit's PFC frame checked
  task commit_group(int port, int group, bit lossless, int limit, string phase);
    int offsets[$] = '{86, 93};
    logic [31:0] states[$];
    logic [7:0] prios_before = model.lossless_prios(port);
    logic [3:0] xoff_before = xoff_of(port);
    logic [3:0] rule = xoff_before;
    logic [7:0] enables[$];
    int unsigned times[$][8];
    logic [7:0] expected_enables;
    int unsigned expected_times[8];
    longint taken;
    for (int p = 0; p < NumPorts; p++) model.staged_cfg[p] = model.port_cfg[p];
    model.staged_cfg[port].live.lossless[group] = lossless;
    model.staged_cfg[port].live.shared_limit[group] = 20'(limit);
    model.staged_glb = model.glb_cfg;
    env.write_reg(krn_regs::port_setting(port, krn_regs::Lossless),
                  {28'd0, model.staged_cfg[port].live.lossless});
    env.write_reg(krn_regs::port_setting(port, krn_regs::SharedLimit + 4 * group), {12'd0, 20'(limit)});
    rule[group] = lossless && model.shared_use[port][group] >= limit;
    commit_sampled(port, offsets, taken, states);
    env.wait_cycles(300);
    check_states(port, taken, offsets, states, xoff_before, rule);
    commit_frame(port, prios_before, xoff_before, expected_enables, expected_times);
    enables = '{expected_enables};
    times = '{expected_times};
    check_pfc_frames(phase, enables, times, taken + 86, taken + 86 + env.scoreboard.pfc_send_bound);
  endtask

  // SHARED_USE, HEADROOM_USE and PFC_STATE of a group against the model, with the block quiet
  task check_group_uses(int port, int group, string phase);
    logic [31:0] shared;
    logic [31:0] headroom;
    logic [31:0] state;
    env.read_reg(krn_regs::port_status(port, krn_regs::SharedUse + 4 * group), shared);
    env.read_reg(krn_regs::port_status(port, krn_regs::HeadroomUse + 4 * group), headroom);
    env.read_reg(krn_regs::port_status(port, krn_regs::PfcState), state);
    env.note($sformatf("%s: SHARED_USE %0d, HEADROOM_USE %0d, XOFF %0d, model %0d, %0d, %0d", phase,
                       shared, headroom, state[8+group], model.shared_use[port][group],
                       model.head_use[port][group], model.xoff[port][group]));
    if (int'(shared) != model.shared_use[port][group] || int'(headroom) != model.head_use[port][group] ||
        state[8+group] != model.xoff[port][group])
      env.error($sformatf("%s: group %0d of port %0d differs from the model", phase, group, port));
  endtask

  // Frees across a lossless and lossy toggle
  //
  // Group 3 of port 0 is lossless with a static limit of 40 cells. Frames of
  // priority 3 go to paused ports 1 and 2 (40 cells in the shared pool, 100 in
  // headroom). A commit makes the group lossy with a limit of 1,000, and 52
  // cells of lossy frames to paused port 3 go to the shared pool. A second
  // commit makes it lossless again with its limit of 40, so it is in XOFF at
  // once. Ports 3, 2 and 1 are then released in turn. Every free comes off
  // headroom first, whatever bucket its cell went to, so after port 3 the
  // group holds 48 cells of headroom and 92 shared. The uses and the XOFF
  // state are read after each step and checked against the model, and so are
  // the PFC frames of port 0 from the commit of the settings on.
  task lossless_toggle_free();
    int sender = 0;
    int group = 3;
    int holders[3] = '{1, 2, 3};
    int counts[3] = '{10, 25, 13};
    logic [7:0] enables[$];
    int unsigned times[$][8];
    tests.start(50.0, 0);
    env.max_cycles = 400000;
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[3] = 3'(group);
      model.port_cfg[p].live.lossless[group] = 1'b1;
      model.port_cfg[p].live.shared_limit[group] = 20'd40;
      model.port_cfg[p].live.headroom[group] = 20'd400;
      model.port_cfg[p].live.hysteresis[group] = 20'd8;
    end
    fork
      watch_pfc(sender);
    join_none
    env.configure();
    model.commit_tracking = 1;
    env.scoreboard.pfc_exact = 1;
    env.rx[sender].honour_pfc = 0;
    foreach (holders[i]) tests.pfc_to_block(holders[i], 8'h08, 16'hFFFF);
    env.wait_cycles(300);

    // lossless frames: 40 shared cells to port 1, 100 headroom cells to port 2
    for (int i = 0; i < 2; i++)
      repeat (counts[i]) begin
        env.send(sender, tests.frame_of(sender, holders[i], 3, 256));
        env.wait_cycles(80);
      end
    env.wait_cycles(500);
    check_group_uses(sender, group, "lossless frames held");
    enables = '{8'h08, 8'h08};
    times = '{'{0, 0, 0, 0, 0, 0, 0, 0}, '{0, 0, 0, 65535, 0, 0, 0, 0}};
    check_pfc_frames("lossless frames held", enables, times, 0, env.cycle);

    // lossy, then 52 shared cells to port 3, then lossless again
    commit_group(sender, group, 0, 1000, "group made lossy");
    repeat (counts[2]) begin
      env.send(sender, tests.frame_of(sender, holders[2], 3, 256));
      env.wait_cycles(80);
    end
    env.wait_cycles(500);
    check_group_uses(sender, group, "lossy frames held");
    commit_group(sender, group, 1, 40, "group made lossless");
    check_group_uses(sender, group, "group made lossless");

    // release the ports one at a time
    for (int i = 2; i >= 0; i--) begin
      longint start = env.cycle;
      tests.pfc_to_block(holders[i], 8'h08, 0);
      while (model.expect_q[holders[i]][sender][3].size() != 0 && env.cycle - start < 50000)
        env.wait_cycles(50);
      if (model.expect_q[holders[i]][sender][3].size() != 0)
        env.error($sformatf("port %0d still holds frames 50,000 cycles after its release", holders[i]));
      env.wait_cycles(300);
      check_group_uses(sender, group, $sformatf("port %0d released", holders[i]));
    end
    enables = '{8'h08};
    times = '{'{0, 0, 0, 0, 0, 0, 0, 0}};
    check_pfc_frames("every port released", enables, times, 0, env.cycle);
    tests.finish_traffic(100000);
    $display("measure: top-%s %0d PFC frames on port %0d", name, pfc_log.size(), sender);
  endtask

  // frames fed at line rate, and the flag that ends the feed
  krn_frame    fed          [$];
  bit          feed_stop;

  // Keep a port's peer busy with frames of one priority until feed_stop is set
  task feed_port(int port, int egress, int prio, int unsigned wire_len);
    while (!feed_stop) begin
      if (env.rx[port].frames.num() < 2) begin
        krn_frame frame = tests.frame_of(port, egress, prio, wire_len);
        env.send(port, frame);
        fed.push_back(frame);
      end
      env.wait_cycles(8);
    end
  endtask

  // A lowered minimum reserve is given back while its group stays busy
  //
  // Priority 1 of port 0 is lossy in group 1 with a static shared limit of 300 cells and a
  // minimum reserve of 1,000. Port 1 holds the frames behind a pause until the group has 1,000
  // cells in the reserve and 200 shared. A commit then sets the reserve to 0, the pause ends
  // and port 0 sends at line rate into port 1 at half of it. Once the old cells have left, the
  // group's cells must all be shared and frames must be dropped at the shared limit.
  task reserve_lowered();
    int unsigned limit = 300;
    int unsigned reserve = 1000;
    int unsigned fill = 1200;
    int unsigned wire_len = 512;
    int unsigned cells = 0;
    int unsigned samples = 0;
    int worst = 0;
    int in_transit = 12;
    int low;
    int high;
    longint drops_before;
    longint drops_after;
    logic [31:0] shared;
    logic [31:0] depth;
    krn_frame frame;
    tests.start(25.0, 0);
    env.max_cycles = 600000;
    if (trace) env.max_errors = 100000;
    env.set_speed(1, 12.5, 0);
    model.port_cfg[0].live.prio_group[1] = 3'd1;
    model.port_cfg[0].live.shared_limit[1] = 20'(limit);
    model.port_cfg[0].live.min_reserve[1] = 20'(reserve);
    env.configure();
    env.note($sformatf("group 1 of port 0 lossy, shared limit %0d, minimum reserve %0d, port 1 at 12.5G",
                       limit, reserve));

    // fill the reserve and part of the shared limit behind a pause
    tests.pfc_to_block(1, 8'h02, 16'hFFFF);
    env.wait_cycles(300);
    while (cells < fill) begin
      frame = tests.frame_of(0, 1, 1, wire_len);
      env.send(0, frame);
      cells += frame.cells();
    end
    while (!env.senders_idle()) env.wait_cycles(100);
    env.wait_cycles(500);
    env.note($sformatf("group 1 holds %0d cells in the reserve and %0d shared in the model",
                       model.min_use[0][1], model.shared_use[0][1]));
    if (model.min_use[0][1] != int'(reserve) || model.shared_use[0][1] != int'(fill - reserve))
      env.error($sformatf("the model holds %0d reserve and %0d shared cells, %0d and %0d expected",
                          model.min_use[0][1], model.shared_use[0][1], reserve, fill - reserve));
    env.read_reg(krn_regs::port_status(0, krn_regs::SharedUse + 4 * 1), shared);
    if (int'(shared) != model.shared_use[0][1])
      env.error($sformatf("port 0 SHARED_USE[1] is %0d before the commit, model %0d", shared,
                          model.shared_use[0][1]));

    // lower the reserve while nothing moves
    env.write_reg(krn_regs::port_setting(0, krn_regs::MinReserve + 4 * 1), 32'h0);
    env.commit();
    model.port_cfg[0].live.min_reserve[1] = 20'h0;
    env.note("minimum reserve of group 1 set to 0");
    env.read_counter(0, krn_regs::CntDropShared, drops_before);

    // send at line rate into the half-rate port and sample once the old cells are gone
    tests.pfc_to_block(1, 8'h02, 0);
    feed_stop = 0;
    fork
      feed_port(0, 1, 1, wire_len);
      begin
        env.wait_cycles(30000);
        repeat (12) begin
          env.wait_cycles(1500 + $urandom % 500);
          low  = model.queue_use[1][1];
          high = low;
          env.read_reg(krn_regs::port_status(1, krn_regs::QueueDepth + 4 * 1), depth);
          if (model.queue_use[1][1] < low) low = model.queue_use[1][1];
          if (model.queue_use[1][1] > high) high = model.queue_use[1][1];
          env.read_reg(krn_regs::port_status(0, krn_regs::SharedUse + 4 * 1), shared);
          env.note($sformatf("port 1 QUEUE_DEPTH[1] %0d (model %0d to %0d), port 0 SHARED_USE[1] %0d, reserve %0d in the model",
                             depth, low, high, shared, model.min_use[0][1]));
          if (int'(depth) > high + in_transit || int'(depth) + in_transit < low)
            env.error($sformatf("port 1 QUEUE_DEPTH[1] is %0d, model %0d to %0d", depth, low, high));
          if (int'(depth) - high > worst) worst = int'(depth) - high;
          if (low - int'(depth) > worst) worst = low - int'(depth);
          samples++;
        end

        // hold the last frames behind a pause for an exact count
        tests.pfc_to_block(1, 8'h02, 16'hFFFF);
        env.wait_cycles(2000);
        feed_stop = 1;
      end
    join
    while (!env.senders_idle()) env.wait_cycles(100);
    env.wait_cycles(1000);

    // every cell of the group is shared and sits in queue 1 of port 1
    low  = model.shared_use[0][1];
    high = low;
    foreach (fed[i])
    if (fed[i].may_drop && fed[i].tx_start_cycle == 0) begin
      if (fed[i].admitted) low -= fed[i].cells();
      else high += fed[i].cells();
    end
    env.read_reg(krn_regs::port_status(0, krn_regs::SharedUse + 4 * 1), shared);
    env.read_reg(krn_regs::port_status(1, krn_regs::QueueDepth + 4 * 1), depth);
    env.note($sformatf("held: port 0 SHARED_USE[1] %0d (model %0d to %0d), port 1 QUEUE_DEPTH[1] %0d, model reserve %0d and group %0d cells",
                       shared, low, high, depth, model.min_use[0][1], model.group_use(0, 1)));
    if (model.min_use[0][1] != 0 || model.group_use(0, 1) != model.shared_use[0][1])
      env.error($sformatf("the model keeps %0d cells of group 1 in the lowered reserve",
                          model.min_use[0][1]));
    if (int'(shared) < low || int'(shared) > high)
      env.error($sformatf("port 0 SHARED_USE[1] is %0d, model %0d to %0d", shared, low, high));
    if (shared != depth)
      env.error($sformatf("port 0 SHARED_USE[1] is %0d and port 1 QUEUE_DEPTH[1] is %0d", shared,
                          depth));
    if (int'(shared) > int'(limit) + 2 * int'(frame.cells()))
      env.error($sformatf("port 0 SHARED_USE[1] is %0d, past the limit of %0d by more than two frames",
                          shared, limit));

    // frames were dropped at the shared limit after the commit
    env.read_counter(0, krn_regs::CntDropShared, drops_after);
    env.note($sformatf("port 0 DROP_SHARED rose by %0d after the commit, model %0d in all",
                       drops_after - drops_before, model.count_drop[0][DropShared]));
    if (drops_after == drops_before) env.error("no frame of group 1 was dropped at the shared limit");
    // let the half-rate port empty the queue before the drain allowance starts
    tests.pfc_to_block(1, 8'h02, 0);
    for (int waited = 0; depth != 0 && waited < 40000; waited += 500) begin
      env.wait_cycles(500);
      env.read_reg(krn_regs::port_status(1, krn_regs::QueueDepth + 4 * 1), depth);
    end
    tests.finish_traffic(200000);
    $display("measure: top-%s %0d samples, queue depth at most %0d cells from the model, %0d frames sent",
             name, samples, worst, fed.size());
  endtask

  // Wait for queues of the block to empty, so that the drain allowance of the
  // uncertain frames starts behind them
  task wait_queues_empty(int ports[$], int queues[$], longint limit);
    longint start = env.cycle;
    bit empty = 0;
    while (!empty && env.cycle - start < limit) begin
      empty = 1;
      foreach (ports[i]) begin
        logic [31:0] depth;
        env.read_reg(krn_regs::port_status(ports[i], krn_regs::QueueDepth + 4 * queues[i]), depth);
        if (depth != 0) empty = 0;
      end
      if (!empty) env.wait_cycles(1000);
    end
    if (!empty) env.error($sformatf("queues still hold cells after %0d cycles", limit));
  endtask

  // A lowered reserve stays out of the shared pool while its cells are held
  //
  // Group 0 of port 0 holds its reserve of 1,000 cells in a paused queue, and group 1 of port 1
  // has an unused reserve of 500. A commit sets the reserve of group 0 to 0, and lossy group 2
  // of ports 2 and 3, with no shared limit, floods paused queues until the free shared pool is
  // empty. Port 1 then fills its reserve. Those cells must come from the pool's carve and not
  // from GLOBAL_RESERVE, which holds cells for the frames in flight.
  task reserve_pool_gap();
    int unsigned wire_len = 512;
    int unsigned reserve = 1000;
    int unsigned spare = 500;
    int unsigned global_reserve;
    int unsigned frame_cells;
    int in_flight;
    int lowest = 1 << 30;
    int model_lowest = 1 << 30;
    int worst = 0;
    int in_transit = 12;
    int unsigned cells = 0;
    int unsigned samples = 0;
    longint waited = 0;
    logic [31:0] free_cells;
    krn_frame frame;
    tests.start(25.0, 0);
    env.max_cycles = 1000000;
    if (trace) env.max_errors = 100000;
    for (int p = 0; p < NumPorts; p++)
      for (int prio = 0; prio < 3; prio++) model.port_cfg[p].live.prio_group[prio] = 3'(prio);
    model.port_cfg[0].live.min_reserve[0] = 20'(reserve);
    model.port_cfg[0].live.shared_limit[0] = 20'h0;
    model.port_cfg[1].live.min_reserve[1] = 20'(spare);
    model.port_cfg[1].live.shared_limit[1] = 20'h0;
    env.configure();
    global_reserve = model.glb_cfg.global_reserve;
    env.note($sformatf("reserves %0d in group 0 of port 0 and %0d in group 1 of port 1, GLOBAL_RESERVE %0d, shared pool %0d",
                       reserve, spare, global_reserve, model.shared_pool()));

    // hold the reserve of group 0 behind a pause
    tests.pfc_to_block(3, 8'h07, 16'hFFFF);
    tests.pfc_to_block(0, 8'h04, 16'hFFFF);
    env.wait_cycles(300);
    while (cells < reserve) begin
      frame = tests.frame_of(0, 3, 0, wire_len);
      env.send(0, frame);
      cells += frame.cells();
    end
    frame_cells = frame.cells();
    while (!env.senders_idle()) env.wait_cycles(100);
    env.wait_cycles(500);
    if (model.min_use[0][0] != int'(reserve))
      env.error($sformatf("the model holds %0d cells in the reserve of group 0, %0d expected",
                          model.min_use[0][0], reserve));

    // lower the reserve while nothing moves
    env.write_reg(krn_regs::port_setting(0, krn_regs::MinReserve), 32'h0);
    env.commit();
    model.port_cfg[0].live.min_reserve[0] = 20'h0;
    env.note($sformatf("reserve of group 0 set to 0, shared pool %0d in the model", model.shared_pool()));

    // flood group 2 of ports 2 and 3 until the free shared pool is empty
    feed_stop = 0;
    fork
      feed_port(2, 3, 2, wire_len);
      feed_port(3, 0, 2, wire_len);
      begin
        while (model.free_shared_pool() != 0 && waited < 200000) begin
          env.wait_cycles(1000);
          waited += 1000;
        end
        env.note($sformatf("free shared pool %0d in the model after %0d cycles, %0d cells used",
                           model.free_shared_pool(), waited, model.used_cells));

        // fill the spare reserve while the flood goes on
        cells = 0;
        while (cells + frame_cells <= spare) begin
          frame = tests.frame_of(1, 3, 1, wire_len);
          env.send(1, frame);
          cells += frame.cells();
        end
        repeat (16) begin
          int expected;
          env.wait_cycles(800 + $urandom % 400);
          expected = int'(model.total_cells) - model.used_cells;
          env.read_reg(krn_regs::FreeCells, free_cells);
          if (int'(free_cells) < lowest) lowest = int'(free_cells);
          if (expected < model_lowest) model_lowest = expected;
          if (int'(free_cells) - expected > worst) worst = int'(free_cells) - expected;
          if (expected - int'(free_cells) > worst) worst = expected - int'(free_cells);
          samples++;
        end
        feed_stop = 1;
      end
    join
    while (!env.senders_idle()) env.wait_cycles(100);
    env.wait_cycles(1000);

    // each sender can have two frames between decision and last write
    in_flight = 3 * 2 * int'(frame_cells);
    env.read_reg(krn_regs::FreeCells, free_cells);
    if (int'(free_cells) < lowest) lowest = int'(free_cells);
    env.note($sformatf("FREE_CELLS at least %0d in %0d samples (model at least %0d, at most %0d apart), %0d after the flood, GLOBAL_RESERVE %0d",
                       lowest, samples + 1, model_lowest, worst, free_cells, global_reserve));
    if (lowest + in_flight < int'(global_reserve))
      env.error($sformatf("FREE_CELLS fell to %0d, more than %0d cells in flight below GLOBAL_RESERVE %0d",
                          lowest, in_flight, global_reserve));
    if (model_lowest + in_flight < int'(global_reserve))
      env.error($sformatf("the model's free cells fell to %0d, below GLOBAL_RESERVE %0d", model_lowest,
                          global_reserve));
    if (worst > in_transit)
      env.error($sformatf("FREE_CELLS was %0d cells from the model", worst));
    if (model.min_use[1][1] != int'(cells))
      env.error($sformatf("group 1 of port 1 holds %0d cells of its reserve in the model, %0d sent",
                          model.min_use[1][1], cells));
    for (int p = 0; p < NumPorts; p++) env.expect_counter(p, krn_regs::CntDiscAlloc, "DISC_ALLOC", 0);

    // release the paused queues and let them empty at line rate
    tests.pfc_to_block(3, 8'h07, 0);
    tests.pfc_to_block(0, 8'h04, 0);
    wait_queues_empty('{3, 3, 3, 0}, '{0, 1, 2, 2}, 400000);
    tests.finish_traffic(200000);
    $display("measure: top-%s FREE_CELLS at least %0d against GLOBAL_RESERVE %0d, %0d frames fed",
             name, lowest, global_reserve, fed.size());
  endtask
endclass
