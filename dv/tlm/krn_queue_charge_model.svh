// Timing of queue-depth charges

// A cell of an admitted copy counts in its queue depth from count_after
// cycles after its buffer write. The write follows the receive beat that
// completes the cell by write_min to write_max cycles, except that the first
// cell of a frame waits for the admission decision, which comes at the latest
// at the end of the frame's second cell. The queue-limit check of a frame sees
// the depth of its decision cycle, and WRED sees a depth of a cycle from
// prob_oldest to prob_newest cycles before it. A release counts down from
// release_after to release_after + release_wait cycles after the cell's last
// byte on transmit.
class krn_queue_charge_model;
  bit enabled;
  int write_min;
  int write_max;
  int count_after;
  int prob_oldest;
  int prob_newest;
  int release_after;
  int release_wait;

  function new(int unsigned ports);
    enabled = 0;
    write_min = 2;
    write_max = 6;
    count_after = 3;
    prob_oldest = 16;
    prob_newest = 4;
    release_after = 0;
    release_wait = 5;
  endfunction

  // First and last cycle in which cell c of a frame may first count, from the
  // receive cycles of its cells so far
  function void count_window(longint ends[$], int c, output longint early, output longint late);
    longint wait_end = (c == 0 && ends.size() > 1) ? ends[1] : ends[c];
    early = ends[c] + write_min + count_after;
    late  = wait_end + write_max + count_after;
  endfunction

  // First and last cycle in which a release seen on transmit at cycle may count
  function void release_window(longint cycle, output longint early, output longint late);
    early = cycle + release_after;
    late  = cycle + release_after + release_wait;
  endfunction
endclass
