// Transmit MAC

class krn_mac_tx;
  int                          port;
  krn_vif_t                    vif;
  krn_env                      env;

  real                         gbps;
  real                         credit;
  int unsigned                 stall_percent;

  // frame being received from the block
  bit                          in_frame;
  byte unsigned                bytes           [$];
  krn_frame                    frame;
  longint                      start_cycle;
  longint                      last_data_start;
  longint                      last_data_end;
  bit                          reset_seen;

  // last cycle, for the stability check
  bit                          last_valid;
  bit                          last_ready;
  logic         [DataBits-1:0] last_data;
  logic         [KeepBits-1:0] last_keep;
  bit                          last_last;

  // statistics
  int unsigned                 frames;
  int unsigned                 aborted;
  int unsigned                 gaps;
  longint                      ready_idle;
  longint                      data_bytes;
  longint                      wire_bytes;

  function new(int port, krn_vif_t vif, krn_env env);
    this.port = port;
    this.vif = vif;
    this.env = env;
    gbps = 25.0;
    credit = 0.0;
    stall_percent = 0;
  endfunction

  function real bytes_per_cycle();
    return gbps * 3.125 / 8.0;
  endfunction

  function void drive(longint cycle);
    int unsigned width = DataBits / 8;
    credit += bytes_per_cycle();
    if (credit > width + bytes_per_cycle()) credit = width + bytes_per_cycle();
    vif.tx_tready[port] = credit > 0 && !(stall_percent != 0 && $urandom % 100 < stall_percent);
  endfunction

  function void sample (longint cycle);
    logic valid = vif.tx_tvalid[port];
    logic ready = vif.tx_tready[port];
    logic [DataBits-1:0] data = vif.tx_tdata[port];
    logic [KeepBits-1:0] keep = vif.tx_tkeep[port];
    logic last = vif.tx_tlast[port];
    logic sof = vif.tx_tuser[port];
    int unsigned count = 0;
    bit contiguous = 1;

    // a beat offered and not taken must stay as it was
    if (last_valid && !last_ready && !reset_seen &&
        (!valid || data != last_data || keep != last_keep || last != last_last))
      env.error($sformatf("tx %0d: beat changed while tready was low", port));
    last_valid = valid;
    last_ready = ready;
    last_data  = data;
    last_keep  = keep;
    last_last  = last;

    if (in_frame && !valid && ready && !reset_seen) begin
      gaps++;
      env.error($sformatf("tx %0d: gap inside a frame at cycle %0d", port, cycle));
    end
    if (ready && !valid) ready_idle++;
    if (!(valid && ready)) return;

    // start bit and framing
    if (sof && in_frame) begin
      aborted++;
      if (!reset_seen) env.error($sformatf("tx %0d: start-of-frame inside an open frame", port));
      in_frame = 0;
      frame = null;
    end
    if (!sof && !in_frame) begin
      env.error($sformatf("tx %0d: beat without start-of-frame at cycle %0d", port, cycle));
      return;
    end
    for (int i = 0; i < KeepBits; i++) begin
      if (keep[i] && !contiguous) env.error($sformatf("tx %0d: tkeep not contiguous", port));
      if (keep[i]) count++;
      else contiguous = 0;
    end
    if (count == 0) env.error($sformatf("tx %0d: beat with no byte", port));
    if (!last && count != KeepBits) env.error($sformatf("tx %0d: partial beat before tlast", port));
    credit -= count;
    data_bytes += count;
    wire_bytes += count;

    if (sof) begin
      in_frame   = 1;
      reset_seen = 0;
      bytes.delete();
      start_cycle = cycle;
    end
    for (int i = 0; i < count; i++) bytes.push_back(data[8*i+:8]);
    if (sof) frame = env.tx_first_beat(this, bytes, cycle);
    if (frame != null && (bytes.size() % 64 == 0 || last))
      env.tx_cell_done(this, frame, (bytes.size() - 1) / 64);
    if (last) begin
      credit -= 24;
      frames++;
      wire_bytes += 24;
      in_frame = 0;
      if (frame != null) begin
        last_data_start = start_cycle;
        last_data_end   = cycle;
      end
      env.tx_frame_end(this, frame, bytes, start_cycle, cycle);
      frame = null;
    end
  endfunction

  function void block_reset();
    if (in_frame) reset_seen = 1;
    last_valid = 0;
  endfunction
endclass
