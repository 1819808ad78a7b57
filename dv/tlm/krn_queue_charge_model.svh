// Timing of queue-depth charges

// A cell of an admitted copy counts in its queue depth exactly count_after
// cycles after the receive beat that completes it, unless its frame's
// admission decision comes later. Then it counts exactly verdict_after cycles
// after the decision, which comes at the latest decision_lag cycles after the
// end of the frame's second cell. The queue-limit check of a frame sees the
// depth of its decision cycle, and WRED sees a depth of a cycle from
// prob_oldest to prob_newest cycles before it. A release counts down from
// release_lead cycles before to release_wait cycles after the cell's last byte
// on transmit, because the port reads up to two beats and a frame gap ahead of
// the wire.
class krn_queue_charge_model;
  bit enabled;
  int count_after;
  int verdict_after;
  int decision_lag;
  int prob_oldest;
  int prob_newest;
  int release_lead;
  int release_wait;

  function new(int unsigned ports);
    enabled = 0;
    count_after = 5;
    verdict_after = 4;
    decision_lag = 2;
    prob_oldest = 16;
    prob_newest = 4;
    release_lead = 4;
    release_wait = 5;
  endfunction

  // First and last cycle in which cell c of a frame may first count, from the
  // receive cycles of its cells so far
  function void count_window(longint ends[$], int c, output longint early, output longint late);
    longint decided = ends[(ends.size() > 1) ? 1 : 0] + decision_lag;
    early = ends[c] + count_after;
    late  = decided + verdict_after;
    if (late < early) late = early;
  endfunction

  // First and last cycle in which a release seen on transmit at cycle may count
  function void release_window(longint cycle, output longint early, output longint late);
    early = cycle - release_lead;
    late  = cycle + release_wait;
  endfunction
endclass
