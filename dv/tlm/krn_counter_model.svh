// Byte, per-queue and watchdog counters of the model

class krn_counter_model;
  int unsigned num_ports;

  // per port
  longint      rx_bytes        [krn_pkg::MaxCopies];
  longint      wd_drop         [krn_pkg::MaxCopies];
  longint      wd_drop_maybe   [krn_pkg::MaxCopies];

  // per (egress port, queue), low and high ends of the range the model allows
  longint      q_tx_frames     [krn_pkg::MaxCopies] [krn_pkg::NumQueues];
  longint      q_tx_bytes      [krn_pkg::MaxCopies] [krn_pkg::NumQueues];
  longint      q_pfc_drop      [krn_pkg::MaxCopies] [krn_pkg::NumQueues];
  longint      q_pfc_drop_maybe[krn_pkg::MaxCopies] [krn_pkg::NumQueues];
  longint      q_wd_drop       [krn_pkg::MaxCopies] [krn_pkg::NumQueues];
  longint      q_wd_drop_maybe [krn_pkg::MaxCopies] [krn_pkg::NumQueues];

  // watchdog events per (port, priority), as a range
  longint      wd_fire_low     [krn_pkg::MaxCopies] [krn_pkg::NumPrios];
  longint      wd_fire_high    [krn_pkg::MaxCopies] [krn_pkg::NumPrios];
  longint      wd_storm_low    [krn_pkg::MaxCopies] [krn_pkg::NumPrios];
  longint      wd_storm_high   [krn_pkg::MaxCopies] [krn_pkg::NumPrios];

  // largest stream length that RX_BYTES adds for one frame
  int unsigned rx_bytes_cap;

  function new(int unsigned ports);
    num_ports = ports;
    rx_bytes_cap = 16383;
    clear();
  endfunction

  function void clear();
    foreach (rx_bytes[p]) begin
      rx_bytes[p]  = 0;
      wd_drop[p]   = 0;
      wd_drop_maybe[p] = 0;
    end
    foreach (q_tx_frames[p, q]) begin
      q_tx_frames[p][q] = 0;
      q_tx_bytes[p][q] = 0;
      q_pfc_drop[p][q] = 0;
      q_pfc_drop_maybe[p][q] = 0;
      q_wd_drop[p][q] = 0;
      q_wd_drop_maybe[p][q] = 0;
    end
    foreach (wd_fire_low[p, r]) begin
      wd_fire_low[p][r]   = 0;
      wd_fire_high[p][r]  = 0;
      wd_storm_low[p][r]  = 0;
      wd_storm_high[p][r] = 0;
    end
  endfunction

  // Last beat of any frame that began with a start-of-frame beat
  function void rx_end(int port, int unsigned stream_bytes);
    rx_bytes[port] += (stream_bytes > rx_bytes_cap) ? rx_bytes_cap : stream_bytes;
  endfunction

  // Lossless copies dropped with full headroom, counted per destination queue
  function void frame_start(krn_frame frame, krn_drop_e reason, bit maybe);
    if (frame.kind != FrameGood || !frame.lossless) return;
    for (int e = 0; e < num_ports; e++)
    if (frame.dest[e]) begin
      if (maybe) q_pfc_drop_maybe[e][frame.queue]++;
      else if (reason == DropPfc) q_pfc_drop[e][frame.queue]++;
    end
  endfunction

  // Data frame that left on a port
  function void tx_end(int port, krn_frame frame, byte unsigned data[$]);
    if (frame == null || data.size() < 14 || {data[12], data[13]} == 16'h8808) return;
    q_tx_frames[port][frame.queue]++;
    q_tx_bytes[port][frame.queue] += data.size();
  endfunction

  // Copy drained by the watchdog
  function void drained(int port, krn_frame frame);
    wd_drop[port]++;
    q_wd_drop[port][frame.queue]++;
  endfunction

  // A copy that the block may drain or send
  function void drained_maybe(int port, krn_frame frame);
    wd_drop_maybe[port]++;
    q_wd_drop_maybe[port][frame.queue]++;
  endfunction
endclass
