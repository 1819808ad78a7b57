// PFC watchdog model

class krn_wd_model;
  // detection, restore and storm times count in units of 256 cycles
  static int unsigned Unit = 256;

  // cycles allowed between the ports and the watchdog at the top level
  int unsigned      slack;

  krn_model         model;
  krn_counter_model counters;
  int               port;
  int               prio;

  // detection and drain
  longint           run;
  bit               draining;
  longint           drain_start;
  longint           last_xoff;
  longint           fires;
  longint           fires_maybe;
  longint           drain_from      [$];
  longint           drain_to        [$];

  // drained copies, freed at the earliest end of their drain (one cycle per
  // cell), with the XOFF state of their ingress group left open until the
  // latest (one cycle per beat and the frame gap, held back while the port
  // sends)
  int unsigned      beat_bytes;
  int unsigned      frame_gap;
  int unsigned      open_margin;
  bit               gate_shared;
  longint           gate_early;
  longint           gate_late;
  bit               taken           [int unsigned];
  krn_frame         drain_q         [$];
  longint           drain_early     [$];
  longint           drain_late      [$];
  krn_frame         open_q          [$];
  longint           open_late       [$];
  int unsigned      drained_sure;
  int unsigned      drained_maybe;

  // storm windows
  longint           window_start;
  longint           window_paused;
  bit               storm;
  bit               storm_maybe;
  longint           storms;
  longint           storms_maybe;

  function new(krn_model model, krn_counter_model counters, int port, int prio);
    this.model = model;
    this.counters = counters;
    this.port = port;
    this.prio = prio;
    slack = 16;
    last_xoff = -1;
    window_start = -1;
    beat_bytes = DataBits / 8;
    frame_gap = 16;
    open_margin = (MaxStreamBytes + beat_bytes - 1) / beat_bytes + 64;
    gate_shared = 1;
  endfunction

  function longint detect_cycles();
    return longint'(model.port_cfg[port].live.wd_detect) * Unit;
  endfunction

  function longint restore_cycles();
    return longint'(model.port_cfg[port].live.wd_restore) * Unit;
  endfunction

  function longint window_cycles();
    return longint'(model.port_cfg[port].live.wd_storm_window) * Unit;
  endfunction

  // Paused cycles a window may hold before the priority is in storm
  function longint storm_limit();
    return longint'(model.port_cfg[port].live.wd_storm_share) * longint'(model.port_cfg[port].live.wd_storm_window);
  endfunction

  // Storm detection starts with a non-zero window
  function void start_storm_windows(longint cycle);
    window_start  = cycle;
    window_paused = 0;
  endfunction

  // One cycle of the port. The caller says whether a frame of the priority's
  // queues waits, whether one started and whether an XOFF of the priority
  // arrived in this cycle.
  function void tick(longint cycle, bit stuck, bit started, bit xoff);
    bit paused = model.paused_at(port, prio, cycle);
    bit enabled = model.port_cfg[port].live.wd_en;
    if (xoff) last_xoff = cycle;

    // restore once no XOFF came for the restore time
    if (draining) begin
      longint from = (last_xoff > drain_start) ? last_xoff : drain_start;
      if (!enabled || cycle >= from + restore_cycles()) begin
        draining = 0;
        drain_to.push_back(cycle);
        run = 0;
      end
    end

    // detect a priority held paused with frames waiting and nothing started
    if (!draining) begin
      if (enabled && paused && stuck && !started) run++;
      else begin
        if (run + slack >= detect_cycles() && run > 0 && run < detect_cycles()) fires_maybe++;
        run = 0;
      end
      if (enabled && run >= detect_cycles() && run > 0) begin
        draining = 1;
        drain_start = cycle;
        drain_from.push_back(cycle);
        fires++;
        run = 0;
      end
    end

    // storm windows follow each other back to back
    if (window_start >= 0 && window_cycles() != 0) begin
      if (paused) window_paused++;
      if (cycle - window_start + 1 >= window_cycles()) begin
        bit next = window_paused > storm_limit();
        bit close = window_paused + 4 * slack > storm_limit() &&
            window_paused <= storm_limit() + 4 * slack;
        if (close) storm_maybe = 1;
        if (next && !storm) storms++;
        else if (close && !storm) storms_maybe++;
        storm = next;
        window_start = cycle + 1;
        window_paused = 0;
      end
    end
    counters.wd_fire_low[port][prio]   = fires;
    counters.wd_fire_high[port][prio]  = fires + fires_maybe;
    counters.wd_storm_low[port][prio]  = storms;
    counters.wd_storm_high[port][prio] = storms + storms_maybe;
  endfunction

  // Cycle of the restore if no further XOFF arrives
  function longint restore_at(longint cycle);
    longint from = (last_xoff > drain_start) ? last_xoff : drain_start;
    if (!draining || !model.port_cfg[port].live.wd_en) return cycle;
    return from + restore_cycles();
  endfunction

  // Take every frame of the priority's queues that waits while the priority
  // drains. A frame whose drain may end near the restore, or whose copy the
  // block may have dropped, is left to the test as uncertain.
  function void collect(longint cycle);
    if (!draining) return;
    for (int q = 0; q < krn_pkg::NumQueues; q++) begin
      if (!model.port_cfg[port].live.queue_prios[q][prio]) continue;
      for (int i = 0; i < krn_pkg::MaxCopies; i++)
      foreach (model.expect_q[port][i][q][k]) begin
        krn_frame frame = model.expect_q[port][i][q][k];
        longint beats;
        longint cells;
        longint arrive;
        longint early;
        longint late;
        if (frame.rx_end_cycle == 0 || frame.sent_ports[port] || taken.exists(frame.id)) continue;
        taken[frame.id] = 1;
        beats = (frame.length() + beat_bytes - 1) / beat_bytes;
        cells = (frame.length() + Cfg.cell_bytes - 1) / Cfg.cell_bytes;
        arrive = (frame.rx_end_cycle > drain_start - slack) ? frame.rx_end_cycle :
            drain_start - slack;
        early = ((gate_early > arrive) ? gate_early : arrive) + cells;
        gate_early = early;
        arrive = ((frame.rx_end_cycle > drain_start) ? frame.rx_end_cycle : drain_start) + slack;
        late = ((gate_late > arrive) ? gate_late : arrive) + beats + frame_gap;
        gate_late = late;
        if (frame.admitted && !frame.copy_uncertain(port) && late + slack < restore_at(cycle)) begin
          drain_q.push_back(frame);
          drain_early.push_back(early);
          drain_late.push_back(late);
        end else begin
          frame.maybe_ports[port] = 1'b1;
          counters.drained_maybe(port, frame);
          drained_maybe++;
        end
      end
    end
  endfunction

  // One cycle of the drain. While the gate is shared, a frame that the port
  // sends holds back the latest end of every drain still to finish.
  function void drain_step(longint cycle, bit port_busy);
    if (gate_shared && port_busy) begin
      if (gate_late > cycle) gate_late++;
      foreach (drain_late[i]) if (drain_late[i] > cycle) drain_late[i]++;
      foreach (open_late[i]) if (open_late[i] > cycle) open_late[i]++;
    end

    // free the cells of each frame at its earliest end
    while (drain_q.size() != 0 && drain_early[0] <= cycle) begin
      krn_frame frame = drain_q.pop_front();
      void'(drain_early.pop_front());
      open_q.push_back(frame);
      open_late.push_back(drain_late.pop_front());
      if (model.drain_copy(frame, port)) begin
        counters.drained(port, frame);
        drained_sure++;
      end
    end

    // the block may free them up to the latest end
    for (int i = open_q.size() - 1; i >= 0; i--)
    if (open_late[i] + longint'(open_margin) < cycle) begin
      open_q.delete(i);
      open_late.delete(i);
    end else model.open_xoff(open_q[i].ingress, open_q[i].group, open_late[i] + open_margin);
  endfunction

  // The priority may be draining at a cycle, with the slack at both ends
  function bit may_drain(longint cycle);
    foreach (drain_from[i]) begin
      longint to = (i < drain_to.size()) ? drain_to[i] : cycle + slack + 1;
      if (cycle + slack >= drain_from[i] && cycle <= to + slack) return 1;
    end
    if (draining) return 1;
    return !draining && run + slack >= detect_cycles() && run > 0;
  endfunction
endclass
