// Top-level tests of short lossless multicast

typedef class krn_tests_raise;

class krn_tests_mcshort;
  krn_tests    tests;
  krn_env      env;
  krn_model    model;
  krn_traffic  traffic;
  string       name;

  // senders, paused destinations and the lossless priority
  int          senders     [$];
  int          paused      [$];
  int          prio = 3;
  real         gbps;

  // every frame sent
  krn_frame    frames      [$];

  // Per sender and phase, the model's first XOFF and whether the replication queue raised it,
  // the first cycle in which the block surely counts more than REPL_XOFF waiting copies, the
  // PFC frame that showed the XOFF to the peer and whether the peer held frames back
  longint      rise_at     [krn_pkg::MaxCopies];
  bit          rise_by_repl[krn_pkg::MaxCopies];
  longint      repl_sure_at[krn_pkg::MaxCopies];
  longint      sent_at     [krn_pkg::MaxCopies];
  longint      allowed     [krn_pkg::MaxCopies];
  int          repl_most   [krn_pkg::MaxCopies];
  bit          peer_held   [krn_pkg::MaxCopies];
  bit          watching;

  // figures over both phases
  longint      latency_worst = -1;
  longint      repl_latency_worst = -1;
  int          repl_peak;

  function new(krn_tests tests);
    this.tests = tests;
    env = tests.env;
    model = tests.model;
    traffic = tests.traffic;
    name = tests.name;
  endfunction

  task run();
    case (name)
      "mc_lossless_short", "large_mc_lossless_short": mc_lossless_short();
      default: begin
        krn_tests_raise next = new(tests);
        next.run();
      end
    endcase
  endtask

  function real bytes_per_cycle();
    return gbps * 3.125 / 8.0;
  endfunction

  // Cycles of one frame at line rate, with preamble, gap and FCS
  function real frame_cycles(int unsigned wire_len);
    return (wire_len + 20) / bytes_per_cycle();
  endfunction

  // Shortest wire length whose frames keep the replicator's one copy per cycle at line rate
  function int unsigned paced_length(int copies);
    int unsigned length = int'($ceil(copies * bytes_per_cycle() - 20.0));
    return (length < 64) ? 64 : length;
  endfunction

  function logic [15:0] others(int port);
    return 16'((1 << NumPorts) - 1) & ~16'(1 << port);
  endfunction

  // Copies of a port that surely wait for replication in the model
  function int repl_waiting(int p);
    int count = 0;
    foreach (model.repl_wait[p][i]) begin
      krn_repl_copy_t copy = model.repl_wait[p][i];
      if (copy.sure && env.cycle >= copy.enter_early && env.cycle < copy.leave_early) count++;
    end
    return count;
  endfunction

  // Follow every sender from the model's XOFF to the PFC frame that shows it to the peer
  //
  // An XOFF that a charge raises is bounded by the scoreboard. For the
  // replication queue the block's count is surely past REPL_XOFF once the
  // model counts enough copies from their latest entry, and the PFC frame
  // must then start within 32 cycles, or within 32 cycles of the end of a
  // data frame that had started by then. The 32 cycles are the testbench's
  // allowance for the 8 cycles of the request and a data frame already on
  // the port.
  task watch_senders();
    while (watching) begin
      foreach (senders[k]) begin
        int p = senders[k];
        bit cause;
        bit open;

        // note the model's first XOFF of the phase
        if (rise_at[p] < 0 && model.xoff[p][0]) begin
          rise_at[p] = env.cycle;
          model.repl_cause(p, cause, open);
          rise_by_repl[p] = cause && model.shared_use[p][0] < model.shared_limit(p, 0);
          env.note($sformatf("group 0 of port %0d XOFF in the model, %0d copies wait for replication, shared use %0d",
                             p, repl_waiting(p), model.shared_use[p][0]));
        end

        // note when the replication count is surely past REPL_XOFF
        if (repl_sure_at[p] < 0) begin
          model.repl_cause(p, cause, open);
          if (cause && !open) repl_sure_at[p] = env.cycle;
        end
        if (env.cycle % 8 == 0) begin
          int waiting = repl_waiting(p);
          if (waiting > repl_most[p]) repl_most[p] = waiting;
        end
        if (env.rx[p].peer_paused(prio, env.cycle) && env.rx[p].backlog() != 0) peer_held[p] = 1;

        // take the PFC frame that carried the XOFF
        if (rise_at[p] >= 0 && sent_at[p] < 0 && env.scoreboard.peer_xoff[p][0]) begin
          sent_at[p] = env.scoreboard.pfc_start[p];
          if (repl_sure_at[p] >= 0) begin
            longint sure = repl_sure_at[p];
            allowed[p] = sure + 32;
            if (env.tx[p].last_data_start <= sure + 32 && env.tx[p].last_data_end + 32 > allowed[p])
              allowed[p] = env.tx[p].last_data_end + 32;
          end
        end
      end
      env.wait_cycles(1);
    end
  endtask

  // One phase: pause the destinations, send from every sender at line rate, lift the pauses
  task phase(string label, int unsigned wire_len, int unsigned count);
    int copies = NumPorts - 1;
    bit outpaced = copies > frame_cycles(wire_len);
    int first = frames.size();
    int held_before[$];
    longint waited = 0;
    bit all_held = 0;
    string pace = outpaced ? "falls behind" : "keeps pace";

    // pause the lossless priority at the destinations
    env.note($sformatf("%s: %0d frames of %0d B from each of ports %p to all others, priority %0d paused at ports %p",
                       label, count, wire_len, senders, prio, paused));
    env.note($sformatf("%s: %0.2f cycles per frame at %0.0fG against %0d copies, the replicator %s",
                       label, frame_cycles(wire_len), gbps, copies, pace));
    foreach (paused[k]) tests.pfc_to_block(paused[k], 8'(1 << prio), 16'hFFFF);
    env.wait_cycles(300);
    foreach (paused[k]) held_before.push_back(env.tx_log[paused[k]].size());

    // start the watch from XON
    foreach (senders[k]) begin
      int p = senders[k];
      rise_at[p] = -1;
      rise_by_repl[p] = 0;
      repl_sure_at[p] = -1;
      sent_at[p] = -1;
      allowed[p] = -1;
      repl_most[p] = 0;
      peer_held[p] = 0;
      if (model.xoff[p][0] || env.scoreboard.peer_xoff[p][0])
        env.error($sformatf("%s: group 0 of port %0d is XOFF before the phase", label, p));
    end
    watching = 1;
    fork
      watch_senders();
    join_none

    // send at line rate
    for (int n = 0; n < count; n++)
      foreach (senders[k]) begin
        krn_frame frame = traffic.make(senders[k], others(senders[k]), wire_len, prio, prio);
        frames.push_back(frame);
        env.send(senders[k], frame);
      end

    // wait for every peer to hold frames back, then keep the pause one link delay longer
    while (!all_held && waited < 40 * env.link_delay) begin
      env.wait_cycles(100);
      waited += 100;
      all_held = 1;
      foreach (senders[k]) if (!peer_held[senders[k]] || sent_at[senders[k]] < 0) all_held = 0;
    end
    if (all_held) env.note($sformatf("%s: every peer holds frames back after %0d cycles", label, waited));
    else env.note($sformatf("%s: not every peer held frames back after %0d cycles", label, waited));
    env.wait_cycles(int'(env.link_delay));

    // check that the paused ports sent nothing, then lift the pauses
    foreach (paused[k])
      if (env.tx_log[paused[k]].size() != held_before[k])
        env.error($sformatf("%s: port %0d sent %0d frames while priority %0d was paused", label,
                            paused[k], env.tx_log[paused[k]].size() - held_before[k], prio));
    foreach (paused[k]) tests.pfc_to_block(paused[k], 8'(1 << prio), 0);
    env.note($sformatf("%s: pauses lifted", label));
    while (!env.senders_idle()) env.wait_cycles(100);
    env.drain(400000);
    watching = 0;
    env.wait_cycles(2);

    // check that the model admits every copy and that each one left
    for (int i = first; i < frames.size(); i++) begin
      krn_frame frame = frames[i];
      if (!frame.admitted || frame.may_drop || frame.expect_ports != frame.dest)
        env.error($sformatf("%s: the model does not admit every copy of %s for sure", label,
                            frame.describe()));
      else if (frame.sent_ports != frame.dest)
        env.error($sformatf("%s: %s left on ports %h of %h", label, frame.describe(),
                            frame.sent_ports, frame.dest));
    end

    // check the XOFF of every sender, and its cause where the replicator falls behind
    foreach (senders[k]) begin
      int p = senders[k];
      longint latency = sent_at[p] - rise_at[p];
      string cause = rise_by_repl[p] ? "the replication queue" : "another cause";
      string peer = peer_held[p] ? "held frames back" : "held nothing";
      if (latency < 0) latency = 0;
      if (repl_most[p] > repl_peak) repl_peak = repl_most[p];
      env.note($sformatf("%s: port %0d XOFF at %0d raised by %s, replication count sure at %0d, PFC frame at %0d (allowed %0d), at most %0d copies waited, peer %s",
                         label, p, rise_at[p], cause, repl_sure_at[p], sent_at[p], allowed[p],
                         repl_most[p], peer));
      if (rise_at[p] < 0)
        env.error($sformatf("%s: the model never put group 0 of port %0d into XOFF", label, p));
      else if (sent_at[p] < 0)
        env.error($sformatf("%s: port %0d sent no PFC frame with priority %0d in XOFF", label, p, prio));
      else begin
        if (latency > latency_worst) latency_worst = latency;
        if (allowed[p] >= 0) begin
          if (sent_at[p] - repl_sure_at[p] > repl_latency_worst)
            repl_latency_worst = sent_at[p] - repl_sure_at[p];
          if (sent_at[p] > allowed[p])
            env.error($sformatf("%s: port %0d sent its XOFF at cycle %0d, allowed until %0d", label,
                                p, sent_at[p], allowed[p]));
        end
      end
      if (!peer_held[p]) env.error($sformatf("%s: the peer of port %0d never held a frame back", label, p));
      if (outpaced && !(rise_by_repl[p] && repl_sure_at[p] >= 0))
        env.error($sformatf("%s: the first XOFF of port %0d did not come from the replication queue", label, p));
    end
  endtask

  // Frames of one (ingress, egress) leave in the order they were sent
  function int order_breaks();
    int breaks = 0;
    for (int e = 0; e < NumPorts; e++) begin
      int unsigned last_id[NumPorts] = '{default: 0};
      foreach (env.tx_log[e][i]) begin
        krn_frame frame = env.tx_log[e][i];
        if (frame.id < last_id[frame.ingress]) breaks++;
        last_id[frame.ingress] = frame.id;
      end
    end
    return breaks;
  endfunction

  // Per-queue sent frames and bytes of every port against the copies the model admitted
  task check_queue_sent(krn_tests_sched counters);
    longint sent_frames[NumPorts][krn_pkg::NumQueues];
    longint sent_bytes[NumPorts][krn_pkg::NumQueues];
    foreach (frames[i])
      for (int e = 0; e < NumPorts; e++)
        if (frames[i].expect_ports[e]) begin
          sent_frames[e][frames[i].queue]++;
          sent_bytes[e][frames[i].queue] += frames[i].length();
        end
    for (int e = 0; e < NumPorts; e++)
      for (int q = 0; q < krn_pkg::NumQueues; q++) begin
        longint value;
        counters.read_counter_at(krn_regs::queue_counter(e, krn_regs::QCntTxFrames, q), value);
        if (value != sent_frames[e][q])
          env.error($sformatf("port %0d Q_TX_FRAMES[%0d] is %0d, model %0d", e, q, value,
                              sent_frames[e][q]));
        counters.read_counter_at(krn_regs::queue_counter(e, krn_regs::QCntTxBytes, q), value);
        if (value != sent_bytes[e][q])
          env.error($sformatf("port %0d Q_TX_BYTES[%0d] is %0d, model %0d", e, q, value,
                              sent_bytes[e][q]));
      end
  endtask

  // Short lossless multicast at line rate from several ports, some destinations paused
  //
  // Priority 3 is lossless in group 0 on every port with the budget headroom
  // and a static shared limit of a quarter of a sender's 64 B frames, and
  // REPL_XOFF keeps its reset value. The first phase sends 64 B frames, which
  // outpace one copy per cycle in the large build, so the replication queue
  // must raise XOFF before the shared limit. The second phase sends the
  // shortest frames whose copies the replicator still takes at line rate. The
  // shared limit raises XOFF in both phases, because the paused ports hold
  // every frame.
  task mc_lossless_short();
    int unsigned headroom;
    int unsigned short_count;
    int unsigned paced_count;
    int unsigned paced;
    int unsigned limit;
    int unsigned peak = 0;
    int breaks;
    int unsigned copies = 0;
    krn_tests_sched counters = new(tests);
    gbps = (NumPorts > 4) ? 100.0 : 25.0;
    headroom = tests.budget_headroom(gbps);
    paced = paced_length(NumPorts - 1);
    short_count = int'($ceil(2.0 * env.link_delay / frame_cycles(64)));
    paced_count = int'($ceil(2.0 * env.link_delay / frame_cycles(paced)));
    limit = short_count / 4;
    for (int p = 0; p < NumPorts; p++) begin
      if (p < ((NumPorts >= 8) ? NumPorts / 4 : 2)) senders.push_back(p);
      else if (p >= NumPorts - NumPorts / 4) paused.push_back(p);
    end

    // set up the lossless group
    tests.start(gbps, 0);
    env.max_cycles = 600000;
    void'($value$plusargs("MAX_ERRORS=%d", env.max_errors));
    env.keep_tx_log = 1;
    env.scoreboard.pfc_exact = 1;
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[prio] = 3'd0;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.shared_limit[0] = 20'(limit);
      model.port_cfg[p].live.headroom[0] = 20'(headroom);
      model.port_cfg[p].live.hysteresis[0] = 20'd32;
      model.port_cfg[p].live.quanta_inc = model.quanta_inc_value(gbps);
      model.port_cfg[p].live.refresh = 16'h1000;
    end
    env.configure();
    env.note($sformatf("group 0 lossless at %0.0fG, shared limit %0d cells, headroom %0d, REPL_XOFF %0d",
                       gbps, limit, headroom, model.port_cfg[0].live.repl_xoff));

    // run both phases
    phase("short", 64, short_count);
    phase("paced", paced, paced_count);

    // check order, counters and the empty buffer
    breaks = order_breaks();
    if (breaks != 0) env.error($sformatf("%0d frames left out of order", breaks));
    counters.check_all_counters();
    for (int p = 0; p < NumPorts; p++) begin
      env.expect_counter(p, krn_regs::CntDiscAlloc, "DISC_ALLOC", 0);
      begin
        logic [31:0] value;
        env.read_reg(krn_regs::port_status(p, krn_regs::HeadroomPeak), value);
        if (value > peak) peak = value;
        if (value > headroom)
          env.error($sformatf("port %0d HEADROOM_PEAK[0] %0d above the headroom of %0d", p, value,
                              headroom));
      end
    end
    check_queue_sent(counters);
    env.check_empty();
    foreach (frames[i]) copies += $countones(frames[i].dest);

    $display("target: top-%s %0d lossless multicast frames of 64 B and %0d B, %0d copies, %0d matched, %0d out of order, %0d uncertain",
             name, frames.size(), paced, copies, env.scoreboard.matched, breaks,
             env.scoreboard.dropped_maybe);
    $display("target: top-%s first XOFF of a sender to its PFC frame worst %0d cycles, from the replication count surely past REPL_XOFF %0d worst %0d cycles (allowance 32), at most %0d copies waited",
             name, latency_worst, model.port_cfg[0].live.repl_xoff, repl_latency_worst, repl_peak);
    $display("target: top-%s XOFF raised by a charge to PFC frame worst %0d cycles (bound %0d) over %0d first cells, %0d cycles (bound %0d) over %0d later cells, %0d late, %0d already shown",
             name, env.scoreboard.first_latency_worst, env.scoreboard.first_latency_bound,
             env.scoreboard.first_latency_samples, env.scoreboard.xoff_latency_worst,
             env.scoreboard.xoff_latency_bound, env.scoreboard.xoff_latency_samples,
             env.scoreboard.xoff_latency_late, env.scoreboard.xoff_latency_shown);
    $display("measure: top-%s peak headroom %0d cells of %0d, %0d PFC frames explained, %0d settled states checked",
             name, peak, headroom, env.scoreboard.pfc_explained, env.scoreboard.settled_checks);
    if (env.scoreboard.xoff_latency_late != 0)
      env.error($sformatf("%0d XOFF decisions reached tx after the bound of their cell's charge",
                          env.scoreboard.xoff_latency_late));
    if (env.scoreboard.settled_checks == 0) env.error("no settled XOFF state was checked");
  endtask
endclass
