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
  endfunction

  function longint detect_cycles();
    return longint'(model.port_cfg[port].wd_detect) * Unit;
  endfunction

  function longint restore_cycles();
    return longint'(model.port_cfg[port].wd_restore) * Unit;
  endfunction

  function longint window_cycles();
    return longint'(model.port_cfg[port].wd_storm_window) * Unit;
  endfunction

  // Paused cycles a window may hold before the priority is in storm
  function longint storm_limit();
    return longint'(model.port_cfg[port].wd_storm_share) * longint'(model.port_cfg[port].wd_storm_window);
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
    bit enabled = model.port_cfg[port].wd_en;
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
