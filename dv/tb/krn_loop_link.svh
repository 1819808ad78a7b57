// Loop link peers

// The peer of each port in the loop is a switch with a finite buffer. It takes
// every data frame that the block sends on its port and sends it back into the
// same port towards the next port of the loop, until the frame has made its
// hops. It honours the block's PFC frames through the receive MAC, and sends
// XOFF for the loop priority while its buffer holds more than xoff_bytes and
// XON once it falls below xon_bytes.
class krn_loop_link;
  krn_env      env;
  int          ports       [$];
  int          next_port   [krn_pkg::MaxCopies];
  bit          in_loop     [krn_pkg::MaxCopies];
  int          prio;
  int unsigned hops        [int unsigned];
  int unsigned xoff_bytes;
  int unsigned xon_bytes;
  int unsigned pause_quanta;
  int unsigned refresh_cycles;
  bit          send_pfc;
  bit          running;

  // frames started while set may be drained at their egress port
  bit          uncertain;

  // frames the peers hold, not yet started into the block
  krn_frame    held        [krn_pkg::MaxCopies] [$];
  bit          xoff_sent   [krn_pkg::MaxCopies];
  longint      last_pfc    [krn_pkg::MaxCopies];
  int unsigned pfc_sent    [krn_pkg::MaxCopies];
  int unsigned forwarded;
  int unsigned finished;

  // every frame of the loop, for the tests
  krn_frame    all_frames  [$];

  function new(krn_env env, int ports[$], int prio);
    this.env = env;
    this.ports = ports;
    this.prio = prio;
    foreach (ports[i]) begin
      next_port[ports[i]] = ports[(i+1)%ports.size()];
      in_loop[ports[i]] = 1;
    end
    xoff_bytes = 8000;
    xon_bytes = 4000;
    pause_quanta = 2000;
    refresh_cycles = 4000;
    send_pfc = 1;
  endfunction

  // A frame from a peer into port towards the next port of the loop
  function krn_frame make(krn_frame sent_frame, int port, int unsigned hops_left);
    krn_frame frame = new();
    frame.data = sent_frame.data;
    frame.tc = sent_frame.tc;
    frame.dest = 16'(1 << next_port[port]);
    hops[frame.id] = hops_left;
    held[port].push_back(frame);
    all_frames.push_back(frame);
    env.send(port, frame);
    return frame;
  endfunction

  function int unsigned held_bytes(int port);
    int unsigned total = 0;
    foreach (held[port][i]) total += held[port][i].length() + 24;
    return total;
  endfunction

  function void send_peer_pfc(int port, int unsigned quanta);
    int unsigned times[8] = '{default: 0};
    times[prio] = quanta;
    env.send_control(port, krn_frame_builder::control(16'h0101, 8'(1 << prio), times));
    last_pfc[port] = env.cycle;
    pfc_sent[port]++;
  endfunction

  // Peers forward what the block sent and send their own PFC
  task run();
    running = 1;
    while (running) begin
      foreach (ports[i]) begin
        int port = ports[i];
        while (env.tx_log[port].size() != 0) begin
          krn_frame frame = env.tx_log[port].pop_front();
          if (!hops.exists(frame.id)) continue;
          if (hops[frame.id] > 1) begin
            void'(make(frame, port, hops[frame.id] - 1));
            forwarded++;
          end else finished++;
        end
        while (held[port].size() != 0 && held[port][0].rx_start_cycle != 0) begin
          krn_frame frame = held[port].pop_front();
          if (uncertain) frame.maybe_ports |= frame.dest;
        end
        if (send_pfc) begin
          int unsigned bytes = held_bytes(port);
          if (bytes > xoff_bytes && (!xoff_sent[port] || env.cycle - last_pfc[port] >= refresh_cycles)) begin
            send_peer_pfc(port, pause_quanta);
            xoff_sent[port] = 1;
          end else if (bytes < xon_bytes && xoff_sent[port]) begin
            send_peer_pfc(port, 0);
            xoff_sent[port] = 0;
          end
        end
      end
      env.wait_cycles(4);
    end
  endtask

  // Frames of the loop from index first on that have not left yet
  function int unsigned in_flight(int unsigned first = 0);
    int unsigned count = 0;
    for (int unsigned i = first; i < all_frames.size(); i++)
      if (all_frames[i].rx_start_cycle == 0) count++;
      else if (all_frames[i].sent_ports == 0 && !(all_frames[i].rx_end_cycle != 0 &&
               all_frames[i].expect_ports == 0))
        count++;
    return count;
  endfunction
endclass
