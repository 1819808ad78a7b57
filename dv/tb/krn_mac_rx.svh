// Receive MAC and link peer

typedef class krn_env;

typedef struct {
  longint      apply_cycle;
  logic [7:0]  enables;
  int unsigned times[8];
} krn_peer_pause_t;

class krn_mac_rx;
  int                  port;
  krn_vif_t            vif;
  krn_env              env;
  mailbox #(krn_frame) frames;

  // peer queues, control frames first, then one queue per priority
  krn_frame            control_q       [$];
  krn_frame            prio_q          [8] [$];
  krn_frame            current;
  int unsigned         offset;
  bit                  cut;
  int unsigned         held;

  // line pacing in stream bytes
  real                 gbps;
  real                 credit;
  bit                  honour_pfc;
  int unsigned         stall_percent;

  // tdata bytes outside tkeep are zero unless a frame gives them or filler is asked for
  bit                  fill_beyond;

  // pause applied by the peer after the link delay
  krn_peer_pause_t     pending_pause   [$];
  real                 peer_pause_until[8];
  bit                  peer_pause_held [8];

  // statistics
  int unsigned         frames_sent;
  longint              bytes_sent;

  function new(int port, krn_vif_t vif, krn_env env);
    this.port = port;
    this.vif = vif;
    this.env = env;
    frames = new();
    gbps = 25.0;
    credit = 0.0;
    honour_pfc = 1;
    stall_percent = 0;
    fill_beyond = $test$plusargs("RX_FILL");
  endfunction

  function real bytes_per_cycle();
    return gbps * 3.125 / 8.0;
  endfunction

  function bit idle();
    if (current != null || control_q.size() != 0 || frames.num() != 0) return 0;
    foreach (prio_q[r]) if (prio_q[r].size() != 0) return 0;
    return 1;
  endfunction

  function int unsigned backlog();
    int unsigned count = control_q.size() + frames.num();
    foreach (prio_q[r]) count += prio_q[r].size();
    return count;
  endfunction

  // Peer reaction to a PFC frame that the block sent
  function void peer_pfc(logic [7:0] enables, int unsigned times[8], longint apply_cycle);
    krn_peer_pause_t pause;
    pause.apply_cycle = apply_cycle;
    pause.enables = enables;
    pause.times = times;
    pending_pause.push_back(pause);
  endfunction

  // Frames the peer may send now, those of paused priorities left out
  function int unsigned ready_backlog(longint cycle);
    int unsigned count = control_q.size() + frames.num();
    foreach (prio_q[r]) if (!peer_paused(r, cycle)) count += prio_q[r].size();
    return count;
  endfunction

  // Wire bytes of the frames to one egress port held back by a pause
  function longint paused_bytes(int egress, longint cycle);
    longint bytes = 0;
    foreach (prio_q[r])
    if (peer_paused(r, cycle))
      foreach (prio_q[r][i]) if (prio_q[r][i].dest[egress]) bytes += prio_q[r][i].length() + 24;
    return bytes;
  endfunction

  // Byte on tdata past the end of the current frame. The filler is a hash of the frame id and
  // the byte index rather than a $urandom draw, so that it leaves the random sequence of
  // every test unchanged.
  function byte unsigned beyond_byte(int unsigned index);
    int unsigned past = index - current.length();
    int unsigned mix;
    if (past < current.beyond.size()) return current.beyond[past];
    if (!fill_beyond) return 8'h00;
    mix = current.id * 32'h9E37_79B1 ^ index * 32'h85EB_CA6B;
    mix = mix ^ (mix >> 15);
    return byte'(mix >> 7);
  endfunction

  function bit peer_paused(int prio, longint cycle);
    return honour_pfc && cycle < peer_pause_until[prio];
  endfunction

  // Pick the next frame, control first, then the oldest unpaused priority
  function krn_frame next_frame(longint cycle);
    krn_frame frame;
    krn_frame best;
    int best_prio = -1;
    while (frames.try_get(
        frame
    )) begin
      if (frame.kind == FrameControl) control_q.push_back(frame);
      else prio_q[frame.prio].push_back(frame);
    end
    if (control_q.size() != 0) return control_q.pop_front();
    for (int r = 0; r < 8; r++)
    if (prio_q[r].size() != 0 && !peer_paused(r, cycle))
      if (best == null || prio_q[r][0].id < best.id) begin
        best = prio_q[r][0];
        best_prio = r;
      end
    if (best != null) void'(prio_q[best_prio].pop_front());
    return best;
  endfunction

  function void drive(longint cycle);
    int unsigned width = DataBits / 8;
    logic [DataBits-1:0] data = '0;
    logic [KeepBits-1:0] keep = '0;
    rx_user_t user = '0;

    // apply peer pauses that have crossed the link
    while (pending_pause.size() != 0 && pending_pause[0].apply_cycle <= cycle) begin
      krn_peer_pause_t pause = pending_pause.pop_front();
      for (int r = 0; r < 8; r++)
      if (pause.enables[r]) begin
        peer_pause_until[r] = cycle + pause.times[r] * 512.0 / (gbps * 3.125);
        peer_pause_held[r]  = pause.times[r] != 0;
      end
    end

    // a pause that runs out at the peer while the block still holds XOFF lets the peer
    // send into headroom, so the refresh was too late
    for (int r = 0; r < 8; r++)
    if (peer_pause_held[r] && cycle >= peer_pause_until[r]) begin
      int g = env.model.port_cfg[port].live.prio_group[r];
      peer_pause_held[r] = 0;
      if (g < krn_pkg::NumLossless && env.model.xoff_at(port, g, cycle - env.link_delay - 64))
        env.error(
            $sformatf(
            "rx %0d: pause of priority %0d ran out at the peer while group %0d is XOFF", port, r, g
            ));
    end

    credit += bytes_per_cycle();
    if (credit > width + bytes_per_cycle()) credit = width + bytes_per_cycle();
    if (current == null && credit > 0) begin
      current = next_frame(cycle);
      offset = 0;
      cut = 0;
      held = 0;
    end

    // hold the frame before one of its beats when the test asks for it
    if (current != null && current.hold_cycles != 0 && offset == current.hold_offset &&
        held < current.hold_cycles) begin
      held++;
      vif.rx_tvalid[port] = 1'b0;
      vif.rx_tdata[port]  = '0;
      vif.rx_tkeep[port]  = '0;
      vif.rx_tlast[port]  = 1'b0;
      vif.rx_tuser[port]  = '0;
      return;
    end
    if (current == null || credit <= 0 || (stall_percent != 0 && $urandom % 100 < stall_percent)) begin
      vif.rx_tvalid[port] = 1'b0;
      vif.rx_tdata[port]  = '0;
      vif.rx_tkeep[port]  = '0;
      vif.rx_tlast[port]  = 1'b0;
      vif.rx_tuser[port]  = '0;
      return;
    end
    for (int i = 0; i < width; i++)
    if (offset + i < current.length()) begin
      data[8*i+:8] = current.data[offset+i];
      keep[i] = 1'b1;
    end else data[8*i+:8] = beyond_byte(offset + i);
    user.sof = (offset == 0);
    user.tc = current.tc;
    user.dest = NumPorts'(current.dest);
    user.bad = current.bad && (offset + width >= current.length());
    vif.rx_tvalid[port] = 1'b1;
    vif.rx_tdata[port] = data;
    vif.rx_tkeep[port] = keep;
    vif.rx_tlast[port] = (offset + width >= current.length()) && current.open_bytes == 0;
    vif.rx_tuser[port] = user;
  endfunction

  function void sample (longint cycle);
    int unsigned width = DataBits / 8;
    int unsigned bytes;
    if (!(vif.rx_tvalid[port] && vif.rx_tready[port])) return;
    if (offset == 0) env.rx_first_beat(this, current, cycle);
    bytes = (current.length() - offset < width) ? current.length() - offset : width;
    credit -= bytes;
    offset += bytes;
    if ((offset % 64 == 0 || offset >= current.length()) && !cut)
      env.rx_cell(current, cycle, offset <= 64);
    if (!cut && offset - bytes < current.decision_bytes() && offset >= current.decision_bytes())
      env.rx_decision_beat(current, cycle);

    // a frame left open is ended by the start-of-frame beat of the next one
    if (current.open_bytes != 0 && offset >= current.open_bytes) begin
      if (!cut) env.model.frame_cut(current, offset);
      current = null;
      return;
    end
    if (offset >= current.length()) begin
      credit -= 24;
      frames_sent++;
      bytes_sent += current.length() + 24;
      if (!cut) env.rx_last_beat(this, current, cycle);
      current = null;
    end
  endfunction

  // A block reset cuts the frame in progress, so its remaining beats go out
  // without a start bit and must be discarded.
  function void block_reset();
    if (current != null && offset != 0) cut = 1;
    foreach (peer_pause_held[r]) peer_pause_held[r] = 0;
  endfunction
endclass
