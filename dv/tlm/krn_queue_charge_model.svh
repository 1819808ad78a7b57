// Timing of queue-depth charges

// A cell of an admitted copy counts in its queue depth from count_after
// cycles after its buffer write. The write follows the receive beat that
// completes the cell by write_min to write_max cycles, except that the first
// cell of a frame waits for the admission decision, which comes at the latest
// decision_lag cycles after the end of the frame's second cell. The
// queue-limit check of a frame sees the depth of its decision cycle, and WRED
// sees a depth of a cycle from prob_oldest to prob_newest cycles before it. A
// release counts down from release_lead cycles before to release_wait cycles
// after the cell's last byte on transmit, because the port reads up to two
// beats and a frame gap ahead of the wire.
class krn_queue_charge_model;
  bit enabled;
  int write_min;
  int write_max;
  int decision_lag;
  int count_after;
  int prob_oldest;
  int prob_newest;
  int release_lead;
  int release_wait;

  function new(int unsigned ports);
    enabled = 0;
    write_min = 2;
    write_max = 6;
    decision_lag = 2;
    count_after = 3;
    prob_oldest = 16;
    prob_newest = 4;
    release_lead = 4;
    release_wait = 5;
  endfunction

  // First and last cycle in which cell c of a frame may first count, from the
  // receive cycles of its cells so far
  function void count_window(longint ends[$], int c, output longint early, output longint late);
    longint wait_end = (c == 0) ? ends[(ends.size() > 1) ? 1 : 0] + decision_lag : ends[c];
    early = ends[c] + write_min + count_after;
    late  = wait_end + write_max + count_after;
  endfunction

  // First and last cycle in which a release seen on transmit at cycle may count
  function void release_window(longint cycle, output longint early, output longint late);
    early = cycle - release_lead;
    late  = cycle + release_wait;
  endfunction
endclass
