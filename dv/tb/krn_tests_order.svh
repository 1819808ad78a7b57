// Top-level tests from the protocol models

typedef class krn_tests_load;

// One frame seen on a transmit port
typedef struct {
  longint      start;
  longint      finish;
  bit          pfc;
  logic [7:0]  enables;
  int unsigned times[8];
} krn_tx_seen_t;

// A short pause sent after the zero time that ends the long one
typedef struct {
  int delay;
  int quanta;
} krn_short_pause_t;

class krn_tests_order;
  krn_tests     tests;
  krn_env       env;
  krn_model     model;
  krn_traffic   traffic;
  string        name;

  krn_tx_seen_t seen        [NumPorts]          [$];
  krn_frame     rise_frame  [NumPorts][longint];
  int           rise_cell   [NumPorts][longint];
  bit           incast_done;

  function new(krn_tests tests);
    this.tests = tests;
    env = tests.env;
    model = tests.model;
    traffic = tests.traffic;
    name = tests.name;
  endfunction

  task run();
    case (name)
      "return_reserve_order": return_reserve_order();
      "return_stale_copy": return_stale_copy();
      "pfc_xon_during_refresh": pfc_xon_during_refresh();
      "incast_reverse_jumbo", "large_incast_reverse": incast_reverse_jumbo();
      default: begin
        krn_tests_load load = new(tests);
        load.run();
      end
    endcase
  endtask

  // Record every frame that ends on a transmit port, after the environment has sampled
  //
  // The scoreboard empties its queue of XOFF rises at each PFC frame, so the
  // charged cell of each rise is copied here every cycle.
  task watch_tx();
    int unsigned frames[NumPorts];
    forever begin
      @(negedge env.vif.clk);
      #2;
      for (int p = 0; p < NumPorts; p++) begin
        foreach (model.xoff_rise_cycle[p][i])
        if (!rise_frame[p].exists(model.xoff_rise_cycle[p][i])) begin
          rise_frame[p][model.xoff_rise_cycle[p][i]] = model.xoff_rise_frame[p][i];
          rise_cell[p][model.xoff_rise_cycle[p][i]]  = model.xoff_rise_cell[p][i];
        end
        if (env.tx[p].frames != frames[p]) begin
          krn_tx_seen_t item;
          frames[p] = env.tx[p].frames;
          item.start = env.tx[p].start_cycle;
          item.finish = env.cycle;
          item.pfc = env.tx[p].bytes.size() >= 34 && {env.tx[p].bytes[12], env.tx[p].bytes[13]} ==
              16'h8808;
          item.enables = item.pfc ? env.tx[p].bytes[17] : 8'h00;
          for (int r = 0; r < 8; r++)
          item.times[r] = item.pfc ? {env.tx[p].bytes[18+2*r], env.tx[p].bytes[19+2*r]} : 0;
          seen[p].push_back(item);
        end
      end
    end
  endtask

  // Wait until a peer has handed over every frame
  task wait_idle(int port, int settle = 0);
    while (!env.rx[port].idle()) env.wait_cycles(1);
    env.wait_cycles(settle);
  endtask

  // Wait until every expected frame of one (egress, ingress, queue) has started
  task wait_started(int egress, int ingress, int queue, int limit);
    longint start = env.cycle;
    while (model.expect_q[egress][ingress][queue].size() != 0) begin
      if (env.cycle - start > limit) begin
        env.error($sformatf(
                  "%0d frames of queue %0d still wait on port %0d after %0d cycles",
                  model.expect_q[egress][ingress][queue].size(),
                  queue,
                  egress,
                  limit
                  ));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // Frames of queue 3 from port 0 to port 1, returned at the start gate of port 1
  //
  // A 1,518 B frame of queue 0 is held on transmit port 1 by keeping tx_tready
  // low, so the frames behind it are popped into the window. The long pause
  // arrives while they wait, and they reach the gate when the held frame ends.
  task return_at_gate(int wire_lens[$], ref krn_frame frames[$], output longint returned);
    longint   earlier;
    longint   later;
    krn_frame blocker = tests.frame_of(2, 1, 0, 1518);

    // hold a frame of another queue on transmit
    env.send(2, blocker);
    tests.wait_for(1, 1, 2);
    env.tx[1].stall_percent = 100;

    // queue the frames behind it, then pause their priority
    frames.delete();
    foreach (wire_lens[i]) frames.push_back(tests.frame_of(0, 1, 3, wire_lens[i]));
    foreach (frames[i]) env.send(0, frames[i]);
    wait_idle(0, 100);
    tests.pfc_to_block(1, 8'h08, 16'hFFFF);
    wait_idle(1, 30);
    env.read_counter(1, krn_regs::CntReturned, earlier);

    // release the held frame so the paused frames meet the gate
    env.tx[1].stall_percent = 0;
    while (env.tx[1].in_frame) env.wait_cycles(1);
    env.wait_cycles(300);
    env.read_counter(1, krn_regs::CntReturned, later);
    returned = later - earlier;
  endtask

  // End the long pause, then send short pauses while the re-served copies wait
  task reserve_with_pauses(krn_short_pause_t pauses[$], ref krn_frame frames[$],
                           output longint returned, output longint end_cycle);
    longint earlier;
    longint later;
    env.read_counter(1, krn_regs::CntReturned, earlier);
    tests.pfc_to_block(1, 8'h08, 0);
    wait_idle(1);
    end_cycle = env.cycle;
    foreach (pauses[i]) begin
      env.wait_cycles(pauses[i].delay);
      tests.pfc_to_block(1, 8'h08, pauses[i].quanta);
      wait_idle(1);
    end
    wait_started(1, 0, 3, 4000);
    env.wait_cycles(600);
    env.read_counter(1, krn_regs::CntReturned, later);
    returned = later - earlier;
  endtask

  function string starts_after(krn_frame frames[$], longint origin);
    string text = "";
    foreach (frames[i])
    text = {
      text,
      $sformatf(
          " %s%0d",
          i == 0 ? "" : "then ",
          frames[i].tx_start_cycle == 0 ? -1 : frames[i].tx_start_cycle - origin
      )
    };
    return text;
  endfunction

  // Crossing-block model, first counterexample
  //
  // Two frames of one queue are returned, both are re-served when the pause
  // ends, a short pause returns the older copy while the younger one is in the
  // window, and the pause ends before the younger copy meets the gate.
  task return_reserve_order();
    int both = 0;
    int older = 0;
    int older_only = 0;
    tests.start(25.0, 0);
    env.max_cycles = 400000;
    for (int run = 0; run < 40; run++) begin
      krn_frame frames[$];
      krn_short_pause_t pauses[$];
      int wire_lens[$];
      longint first;
      longint second;
      longint end_cycle;

      // the younger frame is long on even runs and short on odd runs
      wire_lens = '{2600, (run % 2 == 0) ? 2600 : 200};
      pauses = '{'{delay: run / 2, quanta: 1 + (run / 2) % 3}};
      return_at_gate(wire_lens, frames, first);
      reserve_with_pauses(pauses, frames, second, end_cycle);
      env.note($sformatf(
               "run %0d: short pause of %0d quanta %0d cycles after the zero time, %0d then %0d returned, starts at%s",
               run,
               pauses[0].quanta,
               pauses[0].delay,
               first,
               second,
               starts_after(
                   frames, end_cycle
               )
               ));
      if (first == 2) both++;
      if (first == 2 && second >= 1) older++;
      if (first == 2 && second == 1) older_only++;
    end
    tests.finish_traffic(100000);
    $display(
        "measure: top-%s %0d of 40 runs returned both frames, %0d then returned the re-served older copy, %0d of them with one return only",
        name, both, older, older_only);
    if (older == 0) env.error("no run returned a re-served copy, the case was not reached");
  endtask

  // Crossing-block model, second counterexample
  //
  // Three frames are returned and re-served. A first short pause returns the
  // oldest copy, so the copies behind it are stale, and a second short pause
  // is timed to meet a stale copy at the gate.
  task return_stale_copy();
    int both = 0;
    int again = 0;
    int twice = 0;
    tests.start(25.0, 0);
    env.max_cycles = 400000;
    for (int run = 0; run < 40; run++) begin
      krn_frame frames[$];
      krn_short_pause_t pauses[$];
      int wire_lens[$];
      longint first;
      longint second;
      longint end_cycle;
      wire_lens = '{2600, 2600, (run % 2 == 0) ? 2600 : 200};
      pauses = '{'{delay: 2 * (run % 10), quanta: 1}, '{delay: 4 * (run / 10), quanta: 2}};
      return_at_gate(wire_lens, frames, first);
      reserve_with_pauses(pauses, frames, second, end_cycle);
      env.note($sformatf(
               "run %0d: short pauses %0d cycles after the zero time and %0d after the first, %0d then %0d returned, starts at%s",
               run,
               pauses[0].delay,
               pauses[1].delay,
               first,
               second,
               starts_after(
                   frames, end_cycle
               )
               ));
      if (first == 3) both++;
      if (first == 3 && second >= 1) again++;
      if (first == 3 && second >= 2) twice++;
    end
    tests.finish_traffic(100000);
    $display(
        "measure: top-%s %0d of 40 runs returned all three frames, %0d then returned a re-served copy, %0d returned two or more",
        name, both, again, twice);
    if (again == 0) env.error("no run returned a re-served copy, the case was not reached");
  endtask

  // Lossless group 0 (priority 3) on every port, held behind paused priority 3 of port 1
  task setup_lossless(real gbps, int unsigned shared_limit, int unsigned headroom,
                      int unsigned pause_time, int unsigned refresh);
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[3] = 3'd0;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.shared_limit[0] = 20'(shared_limit);
      model.port_cfg[p].live.headroom[0] = 20'(headroom);
      model.port_cfg[p].live.hysteresis[0] = 20'd8;
      model.port_cfg[p].live.pause_time = 16'(pause_time);
      model.port_cfg[p].live.refresh = 16'(refresh);
      model.port_cfg[p].live.quanta_inc = model.quanta_inc_value(gbps);
    end
    env.configure();
  endtask

  // Last cycle at which the model moved group 0 of port 0 to a state
  function longint last_step(int port, int group, bit state);
    longint cycle = -1;
    foreach (model.xoff_log[port][group][i])
    if (model.xoff_log[port][group][i].xoff == state) cycle = model.xoff_log[port][group][i].cycle;
    return cycle;
  endfunction

  // PFC model, stale XOFF
  //
  // Group 0 of port 0 goes XOFF behind paused port 1 and is held until a
  // refresh has been sent. The egress is then released so that the group goes
  // XON at an offset from the next refresh, while port 0 transmits long lossy
  // frames on even rounds so that the refresh often waits behind one.
  task pfc_xon_during_refresh();
    real interval;
    longint lead = 300;
    int waiting = 0;
    int near = 0;
    int checked = 0;
    tests.start(25.0, 0);
    setup_lossless(25.0, 40, tests.budget_headroom(25.0), 600, 120);
    interval = model.refresh_cycles(0);
    env.max_cycles = 600000;
    env.note($sformatf("refresh due every %0.0f cycles on port 0", interval));
    fork
      watch_tx();
    join_none
    for (int round = 0; round < 40; round++) begin
      int offset = -200 + 10 * round;
      int pfc_before;
      longint refresh_start;
      longint due;
      longint release_cycle;
      longint xon;
      int xon_frame = -1;
      bit refresh_waited;

      // hold twelve frames of 256 B, 48 cells against a shared limit of 40
      tests.pfc_to_block(1, 8'h08, 16'hFFFF);
      wait_idle(1, 30);
      if (round % 2 == 0)
        for (int n = 0; n < 8; n++) env.send(2, tests.frame_of(2, 0, 0, 1500 + $urandom % 7700));
      pfc_before = seen[0].size();
      repeat (12) env.send(0, tests.frame_of(0, 1, 3, 256));
      wait_idle(0);
      while (!model.xoff[0][0]) env.wait_cycles(1);

      // the XOFF frame, then one refresh
      while (count_pfc(0, pfc_before, 3) < 2) env.wait_cycles(1);
      refresh_start = last_pfc(0, 3);
      due = refresh_start + longint'(interval);
      release_cycle = due - lead + offset;
      if (release_cycle > env.cycle) env.wait_cycles(int'(release_cycle - env.cycle));
      release_cycle = env.cycle;
      tests.pfc_to_block(1, 8'h08, 0);
      while (model.xoff[0][0]) env.wait_cycles(1);
      xon  = last_step(0, 0, 0);
      lead = (lead * 3 + (xon - release_cycle)) / 4;

      // long enough for a stale XOFF to follow, then check the order of PFC frames
      wait_started(1, 0, 3, 4000);
      env.wait_cycles(int'(interval) + 1200);
      for (int i = pfc_before; i < seen[0].size(); i++)
      if (seen[0][i].pfc && seen[0][i].start >= xon - 64 && seen[0][i].times[3] == 0) begin
        xon_frame = i;
        break;
      end
      if (xon_frame < 0) env.error($sformatf("round %0d: no XON frame on port 0", round));
      else begin
        checked++;
        for (int i = xon_frame + 1; i < seen[0].size(); i++)
        if (seen[0][i].pfc && seen[0][i].times[3] != 0)
          env.error($sformatf(
                    "round %0d: PFC frame at cycle %0d carries time %0d for priority 3 after the XON frame at cycle %0d, and group 0 did not go XOFF again",
                    round,
                    seen[0][i].start,
                    seen[0][i].times[3],
                    seen[0][xon_frame].start
                    ));
        refresh_waited = xon >= due && !pfc_between(0, due - 16, xon);
        if (refresh_waited) waiting++;
        if (xon >= due - 100 && xon <= due + 100) near++;
        env.note($sformatf(
                 "round %0d: XON %0d cycles from the refresh due, XON frame %0d cycles after XON%s",
                 round,
                 xon - due,
                 seen[0][xon_frame].start - xon,
                 refresh_waited ? ", refresh was waiting" : ""
                 ));
      end
    end
    tests.pfc_to_block(1, 8'h08, 0);
    tests.finish_traffic(200000);
    $display(
        "measure: top-%s %0d rounds checked, XON within 100 cycles of a refresh due in %0d, XON while a due refresh waited in %0d",
        name, checked, near, waiting);
    if (checked < 40) env.error("fewer than 40 rounds had an XON frame to check");
    if (waiting == 0) env.error("no XON fell while a refresh waited, the case was not reached");
  endtask

  // PFC frames on a port from an index on, those with a nonzero time for a priority
  function int count_pfc(int port, int from, int prio);
    int count = 0;
    for (int i = from; i < seen[port].size(); i++)
    if (seen[port][i].pfc && seen[port][i].times[prio] != 0) count++;
    return count;
  endfunction

  // Any PFC frame started on a port within a range of cycles
  function bit pfc_between(int port, longint first, longint last);
    foreach (seen[port][i])
    if (seen[port][i].pfc && seen[port][i].start >= first && seen[port][i].start <= last) return 1;
    return 0;
  endfunction

  function longint last_pfc(int port, int prio);
    for (int i = seen[port].size() - 1; i >= 0; i--)
    if (seen[port][i].pfc && seen[port][i].times[prio] != 0) return seen[port][i].start;
    return -1;
  endfunction

  // Incast into port 0 while its peer sends 9,216 B frames back to the senders
  //
  // The senders' transmit ports carry the long frames, so a PFC frame that
  // their XOFF needs often waits behind one, which is the case of DR-7.
  task incast_reverse_jumbo();
    real gbps = (NumPorts > 4) ? 100.0 : 25.0;
    int unsigned headroom = tests.budget_headroom(gbps);
    logic [31:0] value;
    longint drops = 0;
    int unsigned peak = 0;
    int unsigned jumbos = 0;
    incast_done = 0;
    tests.start(gbps, 0);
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
    env.max_cycles = 2000000;
    env.note($sformatf(
             "incast %0d-to-1 at %0.0fG with 9,216 B frames from port 0 to the senders, headroom %0d cells",
             NumPorts - 1,
             gbps,
             headroom
             ));
    fork
      watch_tx();
    join_none

    // lossless incast on priorities 3 and 4
    traffic.max_wire = 9216;
    traffic.small_percent = 40;
    for (int n = 0; n < 40; n++)
      for (int p = 1; p < NumPorts; p++)
        env.send(p, traffic.make(p, 16'h0001, -1, 3 + (n + p) % 2, 3 + (n + p) % 2));

    // lossy priority 1 from port 0 to each sender in turn while the incast lasts
    fork
      while (!incast_done) begin
        if (env.rx[0].backlog() < 2) begin
          env.send(0, tests.frame_of(0, 1 + jumbos % (NumPorts - 1), 1, 9216));
          jumbos++;
        end
        env.wait_cycles(50);
      end
    join_none
    for (int p = 1; p < NumPorts; p++) wait_idle(p);
    while (tests.env.outstanding() != 0 && incast_still_queued()) env.wait_cycles(100);
    incast_done = 1;
    env.note($sformatf("incast sent, %0d reverse frames of 9,216 B", jumbos));
    tests.finish_traffic(2000000);

    // drops and headroom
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
      end
    end
    if (drops != 0) env.error($sformatf("%0d lossless frames dropped", drops));
    $display("target: top-%s PFC drops %0d (goal 0)", name, drops);
    $display("target: top-%s peak headroom %0d cells of %0d configured per lossless group", name,
             peak, headroom);
    check_xoff_frames();
  endtask

  // Any frame of the incast still waiting for port 0
  function bit incast_still_queued();
    for (int i = 1; i < NumPorts; i++)
    for (int q = 0; q < krn_pkg::NumQueues; q++) if (model.expect_q[0][i][q].size() != 0) return 1;
    return 0;
  endfunction

  // Each XOFF of the model against the first PFC frame that carries it
  //
  // The frame must start by the latest first beat that the charge of the
  // rise's cell allows (the bound of pfc_latency), or as many cycles after
  // the end of a data frame that was already on the port. At most one data
  // frame may start in between, and only within that bound.
  function void check_xoff_frames();
    longint worst = -1;
    longint worst_bound = -1;
    longint worst_held = -1;
    int rises = 0;
    int held = 0;
    int held_jumbo = 0;
    for (int p = 1; p < NumPorts; p++)
    for (int g = 0; g < 2; g++)
    foreach (model.xoff_log[p][g][k]) begin
      longint rise = model.xoff_log[p][g][k].cycle;
      int prio = 3 + g;
      longint bound;
      int frame = -1;
      int between = 0;
      longint hold_end = rise;
      longint first_between = -1;
      longint latency;
      if (!model.xoff_log[p][g][k].xoff) continue;
      rises++;
      if (!rise_frame[p].exists(rise) || rise_frame[p][rise] == null) begin
        env.error($sformatf(
                  "port %0d: XOFF of group %0d at cycle %0d came from no charge, so no bound applies",
                  p,
                  g,
                  rise
                  ));
        continue;
      end
      bound = model.xoff_frame_due(rise_frame[p][rise], rise_cell[p][rise]) - rise;
      foreach (seen[p][i])
      if (seen[p][i].pfc && seen[p][i].start >= rise - 4 && seen[p][i].times[prio] != 0) begin
        frame = i;
        break;
      end
      if (frame < 0) begin
        env.error($sformatf("port %0d: XOFF of group %0d at cycle %0d never sent", p, g, rise));
        continue;
      end
      for (int i = 0; i < frame; i++)
      if (!seen[p][i].pfc && seen[p][i].finish >= rise) begin
        if (seen[p][i].start >= rise) begin
          between++;
          if (first_between < 0) first_between = seen[p][i].start;
        end
        if (seen[p][i].finish > hold_end) hold_end = seen[p][i].finish;
        if (seen[p][i].start < rise) begin
          held++;
          if (seen[p][i].finish - seen[p][i].start > 500) held_jumbo++;
          if (seen[p][frame].start - rise > worst_held) worst_held = seen[p][frame].start - rise;
        end
      end
      latency = seen[p][frame].start - hold_end;
      if (latency > worst) begin
        worst = latency;
        worst_bound = bound;
      end
      if (latency > bound || between > 1 || (between == 1 && first_between - rise > bound))
        env.error($sformatf(
                  "port %0d: XOFF of group %0d at cycle %0d sent at cycle %0d, %0d cycles after the port was free, %0d data frames started in between",
                  p,
                  g,
                  rise,
                  seen[p][frame].start,
                  latency,
                  between
                  ));
    end
    $display(
        "target: top-%s XOFF to PFC frame worst %0d cycles after the port was free over %0d XOFF decisions (bound %0d there, %0d from the XOFF check)",
        name, worst, rises, worst_bound, model.xoff_send_after);
    $display(
        "measure: top-%s %0d PFC frames with XOFF waited behind a data frame, %0d behind a 9,216 B frame, longest wait %0d cycles",
        name, held, held_jumbo, worst_held);
    if (rises == 0) env.error("no group went XOFF");
    if (held_jumbo == 0)
      env.error("no XOFF waited behind a 9,216 B frame, the case was not reached");
  endfunction
endclass

`include "krn_tests_load.svh"
