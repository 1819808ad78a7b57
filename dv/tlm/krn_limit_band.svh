// Held-queue depth band

typedef enum int {
  LimitAdmit,
  LimitDrop,
  LimitEither
} krn_limit_outcome_e;

// The frames of one queue that nothing releases, with the receive cycle of
// every cell. A cell counts in the depth from a cycle in its count window
// (see krn_queue_charge_model). A frame discarded after its first cell keeps
// the cells it completed up to the discard until they leave (discard_gone).
// The lower end drops them in that cycle and the upper end after it. A
// frame's queue-limit check sees the depth of one cycle of its decision span
// (earliest_decision to latest_decision), so the frame is
// surely admitted when the upper end stays below the limit over that span,
// surely dropped when the lower end stays at or above it, and either
// otherwise. Frames are decided in order of their first beat, and a frame not
// decided yet counts in the upper end only.
//
// The queue limit is the only drop cause of these frames. A frame left either
// way that was dropped therefore met the limit at its decision, and while no
// discard takes cells off, the depth cannot fall below the limit again. So
// the check of a later frame counts the cells of such a frame in the lower
// end as if it had been admitted. The peak band does not.
class krn_limit_band;
  krn_queue_charge_model timing;
  int limit;
  int base;
  krn_frame frames[$];
  longint discard_at[int unsigned];
  krn_limit_outcome_e outcome[int unsigned];
  int sure;
  int either;

  function new(krn_queue_charge_model timing, int limit, int base = 0);
    this.timing = timing;
    this.limit = limit;
    this.base = base;
  endfunction

  // A frame of the queue, with the cycle of its discard when it is discarded after admission
  function void add(krn_frame frame, longint discard = -1);
    frames.push_back(frame);
    if (discard >= 0) discard_at[frame.id] = discard;
  endfunction

  function void decision_span(krn_frame frame, output longint first, output longint last);
    longint ends[$] = frame.rx_cell_cycles;
    first = frame.rx_start_cycle;
    last  = first;
    if (ends.size() == 0) return;
    first = timing.earliest_decision(ends);
    last  = timing.latest_decision(ends);
  endfunction

  // Cells of a frame that reach the depth, those past its discard left out.
  // The beat that discards a frame completes a cell only when it is the
  // frame's bad last beat, because the beat past 9,212 bytes is not taken.
  function int counted_cells(krn_frame frame);
    int cells = 0;
    foreach (frame.rx_cell_cycles[c]) begin
      longint cycle = frame.rx_cell_cycles[c];
      if (!discard_at.exists(frame.id) || cycle < discard_at[frame.id] ||
          (cycle == discard_at[frame.id] && frame.rx_end_cycle == cycle))
        cells++;
    end
    return cells;
  endfunction

  // Cycle in which a discarded frame's cells leave the depth
  function longint gone_at(krn_frame frame);
    longint ends[$];
    int cells = counted_cells(frame);
    for (int c = 0; c < cells; c++) ends.push_back(frame.rx_cell_cycles[c]);
    return timing.discard_gone(discard_at[frame.id], ends);
  endfunction

  // No discard takes cells off the depth from one cycle to another
  function bit no_fall(longint from, longint to);
    foreach (frames[i])
    if (discard_at.exists(frames[i].id) && of(frames[i]) != LimitDrop &&
        gone_at(frames[i]) >= from - 1 && gone_at(frames[i]) <= to + 1)
      return 0;
    return 1;
  endfunction

  // Lower and upper end of the depth in a cycle, without one frame, with the
  // frames left either way counted low as admitted when that is allowed
  function void depth_at(longint cycle, krn_frame skip, output int low, output int high,
                         input bit doubt_as_admit = 0);
    low  = base;
    high = base;
    foreach (frames[i]) begin
      krn_frame frame = frames[i];
      krn_limit_outcome_e state;
      longint gone = longint'(1) << 60;
      bit count_low;
      int cells;
      if (frame == skip) continue;
      state = outcome.exists(frame.id) ? outcome[frame.id] : LimitEither;
      if (state == LimitDrop) continue;
      count_low = state == LimitAdmit;
      if (state == LimitEither && doubt_as_admit && outcome.exists(frame.id)) begin
        longint first;
        longint last;
        decision_span(frame, first, last);
        count_low = last < cycle && no_fall(first, cycle);
      end
      if (discard_at.exists(frame.id)) gone = gone_at(frame);
      cells = counted_cells(frame);
      for (int c = 0; c < cells; c++) begin
        longint early;
        longint late;
        timing.count_window(frame.rx_cell_cycles, c, early, late);
        if (early <= cycle && cycle <= gone) high++;
        if (count_low && late <= cycle && cycle < gone) low++;
      end
    end
  endfunction

  // Decide every frame in order of its first beat
  function void decide();
    frames.sort() with (item.rx_start_cycle);
    outcome.delete();
    sure   = 0;
    either = 0;
    foreach (frames[i]) begin
      longint first;
      longint last;
      int lowest = 1 << 30;
      int highest = -1;
      decision_span(frames[i], first, last);
      for (longint t = first; t <= last; t++) begin
        int low;
        int high;
        depth_at(t, frames[i], low, high, 1);
        if (low < lowest) lowest = low;
        if (high > highest) highest = high;
      end
      if (highest < limit) outcome[frames[i].id] = LimitAdmit;
      else if (lowest >= limit) outcome[frames[i].id] = LimitDrop;
      else outcome[frames[i].id] = LimitEither;
      if (outcome[frames[i].id] == LimitEither) either++;
      else sure++;
    end
  endfunction

  // Highest lower and upper end over every cycle in which a count or a discard takes effect
  function void peak(output int low_peak, output int high_peak);
    longint cycles[$];
    low_peak  = base;
    high_peak = base;
    foreach (frames[i]) begin
      int cells = counted_cells(frames[i]);
      for (int c = 0; c < cells; c++) begin
        longint early;
        longint late;
        timing.count_window(frames[i].rx_cell_cycles, c, early, late);
        cycles.push_back(early);
        cycles.push_back(late);
      end
    end
    foreach (cycles[i]) begin
      int low;
      int high;
      depth_at(cycles[i], null, low, high);
      if (low > low_peak) low_peak = low;
      if (high > high_peak) high_peak = high;
    end
  endfunction

  // Band over a frame's decision span, for a report
  function string explain(krn_frame frame);
    longint first;
    longint last;
    string text;
    decision_span(frame, first, last);
    text = $sformatf("%s, decision from cycle %0d to %0d, depth", layout(frame), first, last);
    for (longint t = first; t <= last; t++) begin
      int low;
      int high;
      depth_at(t, frame, low, high);
      text = {text, $sformatf(" %0d..%0d", low, high)};
    end
    return text;
  endfunction

  // Tags, IP version and RoCE of a frame, which set how far its parser reads
  static function string layout(krn_frame frame);
    int unsigned offset = 12;
    int tags = 0;
    string l3 = "non-IP";
    string roce = "";
    while (tags < 2 && (frame.word16(offset) == 16'h8100 || frame.word16(offset) == 16'h88A8)) begin
      tags++;
      offset += 4;
    end
    if (frame.word16(offset) == 16'h0800) l3 = "IPv4";
    if (frame.word16(offset) == 16'h86DD) l3 = "IPv6";
    if (frame.word16(offset + 24) == 4791 || frame.word16(offset + 44) == 4791) roce = " UDP 4791";
    return $sformatf("%0d tags %s%s", tags, l3, roce);
  endfunction

  function void dump();
    foreach (frames[i]) begin
      longint first;
      longint last;
      string text = "";
      decision_span(frames[i], first, last);
      foreach (frames[i].rx_cell_cycles[c]) text = {text, $sformatf(" %0d", frames[i].rx_cell_cycles[c])};
      $display("band: id %0d port %0d cells %0d %s span %0d..%0d outcome %s sent %0d cells at%s",
               frames[i].id, frames[i].ingress, frames[i].cells(), layout(frames[i]), first, last,
               of(frames[i]).name(), frames[i].sent_ports[1], text);
    end
  endfunction

  function krn_limit_outcome_e of(krn_frame frame);
    return outcome.exists(frame.id) ? outcome[frame.id] : LimitEither;
  endfunction
endclass
