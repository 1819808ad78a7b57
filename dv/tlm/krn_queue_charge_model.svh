// Timing of queue-depth charges

// A frame is decided exactly decision_first cycles after the receive beat
// that completes its first cell, or, when its CNP check reads its second cell,
// decision_lag cycles after the beat that completes that cell. A one-cell
// frame is decided decision_lag_single cycles after its beat. A cell of an
// admitted copy counts in its queue depth exactly count_after cycles after
// the receive beat that completes it, unless its frame's decision comes
// later. Then it counts exactly verdict_after cycles after the decision. The
// queue-limit check of a frame sees the depth of its decision cycle, and WRED
// sees a depth of a cycle from prob_oldest to prob_newest cycles before it.
// A discarded frame's cells leave discard_after cycles after the beat that
// discards it, and no earlier than discard_cell_after cycles after the beat
// that completes its last received cell. A release counts down from
// release_lead cycles before to release_wait cycles after the cell's last byte
// on transmit, because the port reads up to two beats and a frame gap ahead of
// the wire.
class krn_queue_charge_model;
  bit enabled;
  int count_after;
  int verdict_after;
  int decision_first;
  int decision_lag;
  int decision_lag_single;
  int prob_oldest;
  int prob_newest;
  int discard_after;
  int discard_cell_after;
  int release_lead;
  int release_wait;

  function new(int unsigned ports);
    enabled = 0;
    count_after = 5;
    verdict_after = 6;
    decision_first = 8;
    decision_lag = 7;
    decision_lag_single = 8;
    prob_oldest = 16;
    prob_newest = 4;
    discard_after = 6;
    discard_cell_after = 8;
    release_lead = 4;
    release_wait = 5;
  endfunction

  // Earliest and latest decision from the receive cycles of the cells so far.
  // With cells given, a frame of more cells whose second cell is not in yet
  // is not decided for sure.
  function longint earliest_decision(longint ends[$]);
    return ends[0] + decision_first;
  endfunction

  function longint latest_decision(longint ends[$], int cells = 0);
    if (ends.size() > 1) return ends[1] + decision_lag;
    if (cells > 1) return longint'(1) << 60;
    return ends[0] + decision_lag_single;
  endfunction

  // First and last cycle in which cell c of a frame may first count, from the
  // receive cycles of its cells so far
  function void count_window(longint ends[$], int c, output longint early, output longint late,
                            input int cells = 0);
    longint decided = latest_decision(ends, cells);
    early = ends[c] + count_after;
    late  = decided + verdict_after;
    if (late < early) late = early;
  endfunction

  // Cycle in which a discarded frame's cells leave the depth, from the beat
  // that discards it and the receive cycles of its cells up to that beat
  function longint discard_gone(longint discard, longint ends[$]);
    longint gone = discard + discard_after;
    if (ends.size() != 0 && ends[$] + discard_cell_after > gone) gone = ends[$] + discard_cell_after;
    return gone;
  endfunction

  // First and last cycle in which a release seen on transmit at cycle may count
  function void release_window(longint cycle, output longint early, output longint late);
    early = cycle - release_lead;
    late  = cycle + release_wait;
  endfunction
endclass
