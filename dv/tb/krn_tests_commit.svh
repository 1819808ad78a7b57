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

    // other cycle offsets than the interface specification's, to find the block's own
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
