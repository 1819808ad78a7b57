// WRED and ECN decision model

`include "krn_queue_charge_model.svh"

// A depth step seen by the model at cycle, counted by the block in a cycle from early to late
typedef struct {
  longint cycle;
  int     delta;
  longint early;
  longint late;
  int unsigned frame_id;
  bit          sure;
} krn_depth_step_t;

// One copy waiting for the depth window of its decision to close
typedef struct {
  krn_frame    frame;
  int          egress;
  longint      cycle;
  int unsigned draw;
} krn_wred_pending_t;

// A data frame seen leaving, for models of the hosts behind the ports
typedef struct {
  krn_frame frame;
  int       egress;
  bit       ce;
  longint   cycle;
} krn_tx_event_t;

// Outcome of one copy: no, yes, or either when the depth band straddles the draw
typedef enum int {
  WredNo,
  WredYes,
  WredEither
} krn_wred_outcome_e;

class krn_wred_model;
  static logic [31:0] LfsrMask = 32'h80200003;

  // The probability is ((depth - min) x mantissa) >> (SlopeBase + shift) out of 65,536
  static int SlopeBase = 0;

  int unsigned num_ports;
  krn_queue_charge_model timing;

  // receive cycles of the cells of each frame, and the cells of copies that
  // the block may have dropped, kept by the owner of the model
  longint cell_times[int unsigned][$];
  int unsure[krn_pkg::MaxCopies][krn_pkg::NumQueues];
  logic [31:0] lfsr[krn_pkg::MaxCopies];
  int unsigned draws[krn_pkg::MaxCopies];

  // Model depth steps per (egress, queue), so that the depth of a past cycle is known
  krn_depth_step_t history[krn_pkg::MaxCopies][krn_pkg::NumQueues][$];
  krn_wred_pending_t pending[$];

  // A decision may see the model depth of any cycle from window_before cycles
  // before the frame's first beat to window_after cycles after it. The model
  // charges a frame at its last beat and releases a cell at its last beat on
  // transmit, while the block enqueues and releases some cycles later and
  // takes a probability computed from a depth 4 to 16 cycles old. The
  // specification bounds neither delay, so the window is wide.
  int window_before;
  int window_after;

  // Cells a queue may gain or lose between a first beat and its decision,
  // used only by the drop decision, which the model needs at the first beat
  int future_slack;

  // Outcomes per frame id and egress port
  krn_wred_outcome_e mark_of[int unsigned][int];
  logic [15:0] drop_sure[int unsigned];
  logic [15:0] drop_maybe[int unsigned];
  int unsigned draw_of[int unsigned][int];

  // Frames seen leaving, with their ECN field as sent
  bit record_tx;
  krn_tx_event_t tx_events[$];
  logic [15:0] sent_ce[int unsigned];
  int unsigned settle_calls;

  // Counts of resolved outcomes
  int unsigned decided;
  int unsigned either;
  int unsigned marks_sure[krn_pkg::MaxCopies];
  int unsigned marks_maybe[krn_pkg::MaxCopies];
  int unsigned queue_marks_sure[krn_pkg::MaxCopies][krn_pkg::NumQueues];
  int unsigned queue_marks_maybe[krn_pkg::MaxCopies][krn_pkg::NumQueues];
  int unsigned queue_drops_sure[krn_pkg::MaxCopies][krn_pkg::NumQueues];
  int unsigned queue_drops_maybe[krn_pkg::MaxCopies][krn_pkg::NumQueues];

  function new(int unsigned ports);
    num_ports = ports;
    window_before = 96;
    window_after = 32;
    future_slack = 4;
  endfunction

  // Galois LFSR, shifting right
  static function logic [31:0] next_state(logic [31:0] state);
    return (state >> 1) ^ (state[0] ? LfsrMask : 32'h0);
  endfunction

  // Load every port's seed, as the block does after reset and at every commit
  function void reload(krn_port_regs_t cfg[krn_pkg::MaxCopies]);
    for (int p = 0; p < krn_pkg::MaxCopies; p++) begin
      lfsr[p]  = (cfg[p].lfsr_seed == 0) ? 32'h1 : cfg[p].lfsr_seed;
      draws[p] = 0;
    end
  endfunction

  function void clear();
    foreach (history[e, q]) history[e][q].delete();
    foreach (unsure[e, q]) unsure[e][q] = 0;
    pending.delete();
    mark_of.delete();
    drop_sure.delete();
    drop_maybe.delete();
    draw_of.delete();
    decided = 0;
    either  = 0;
    tx_events.delete();
    sent_ce.delete();
    foreach (marks_sure[p]) begin
      marks_sure[p]  = 0;
      marks_maybe[p] = 0;
    end
    foreach (queue_marks_sure[e, q]) begin
      queue_marks_sure[e][q]  = 0;
      queue_marks_maybe[e][q] = 0;
      queue_drops_sure[e][q]  = 0;
      queue_drops_maybe[e][q] = 0;
    end
  endfunction

  function int unsigned draw(int port);
    lfsr[port] = next_state(lfsr[port]);
    draws[port]++;
    return lfsr[port][15:0];
  endfunction

  // Marking probability out of 65,536 at a depth, with the egress port's settings
  static function int unsigned probability(krn_port_regs_t cfg, int q, int depth);
    longint product;
    if (depth >= int'(cfg.wred_max[q])) return 65536;
    if (depth < int'(cfg.wred_min[q])) return 0;
    product = longint'(depth - int'(cfg.wred_min[q])) * longint'(cfg.wred_mantissa[q]);
    product = product >> (SlopeBase + cfg.wred_shift[q]);
    return (product > 65535) ? 65535 : int'(product);
  endfunction

  // Largest shift whose mantissa gives pmax over span cells, 0 when none fits
  static function bit slope_for(real pmax, int span, output int unsigned mantissa,
                                output int unsigned shift);
    real per_cell;
    mantissa = 0;
    shift = 0;
    if (span <= 0) return 1;
    per_cell = pmax * 65536.0 / real'(span);
    for (int s = 31; s >= 0; s--) begin
      real value = per_cell * (2.0 ** (SlopeBase + s));
      if (value <= 65535.0) begin
        mantissa = int'(value + 0.5);
        if (mantissa > 65535) mantissa = 65535;
        shift = s;
        return 1;
      end
    end
    mantissa = 65535;
    return 0;
  endfunction

  static function bit eligible(krn_port_regs_t cfg, int q);
    return cfg.live.wred_en[q] && q != krn_pkg::CnpQueue;
  endfunction

  // Depth history
  function void depth_step(int e, int q, int delta, longint cycle, longint early = -1,
                           longint late = -1, int unsigned frame_id = 0, bit sure = 1);
    krn_depth_step_t step;
    step.sure = sure;
    step.cycle = cycle;
    step.delta = delta;
    step.frame_id = frame_id;
    step.early = (early < 0) ? cycle : early;
    step.late  = (late < 0) ? cycle : late;
    history[e][q].push_back(step);
  endfunction

  // Model depth range over a window of cycles, from the depth now
  function void depth_range(int e, int q, int depth_now, longint first, longint last,
                            output int low, output int high);
    int depth = depth_now;
    low  = depth_now;
    high = depth_now;
    for (int i = history[e][q].size() - 1; i >= 0; i--) begin
      if (history[e][q][i].cycle <= first) break;
      if (history[e][q][i].cycle <= last) begin
        if (depth < low) low = depth;
        if (depth > high) high = depth;
      end
      depth -= history[e][q][i].delta;
    end
    if (depth < low) low = depth;
    if (depth > high) high = depth;
  endfunction

  function void trim(longint now);
    longint keep_from = now - 4 * (window_before + window_after);
    foreach (pending[i]) if (pending[i].cycle - window_before < keep_from) keep_from = pending[i].cycle - window_before;
    foreach (history[e, q])
      while (history[e][q].size() > 1 && history[e][q][1].cycle < keep_from)
        void'(history[e][q].pop_front());
  endfunction

  static function krn_wred_outcome_e outcome(int unsigned draw, int unsigned low_p,
                                             int unsigned high_p);
    if (draw < low_p) return WredYes;
    if (draw >= high_p) return WredNo;
    return WredEither;
  endfunction

  // ECN field of an IPv4 or IPv6 frame behind up to two tags, -1 when not IP
  static function int ecn_offset(krn_frame frame, output int version);
    int unsigned offset = 12;
    int unsigned ethertype = frame.word16(12);
    version = 0;
    for (int t = 0; t < 2; t++)
      if (ethertype == 16'h8100 || ethertype == 16'h88A8) begin
        offset += 4;
        ethertype = frame.word16(offset);
      end
    if (ethertype == 16'h0800 && frame.length() >= offset + 22) begin
      version = 4;
      return offset + 3;
    end
    if (ethertype == 16'h86DD && frame.length() >= offset + 42) begin
      version = 6;
      return offset + 3;
    end
    return -1;
  endfunction

  static function int ecn_field(krn_frame frame);
    int version;
    int offset = ecn_offset(frame, version);
    if (offset < 0) return 0;
    if (version == 4) return frame.data[offset] & 2'b11;
    return (frame.data[offset] >> 4) & 2'b11;
  endfunction

  // ECN field of bytes laid out like the frame, as they left
  static function int ecn_of_bytes(krn_frame frame, byte unsigned data[$]);
    int version;
    int offset = ecn_offset(frame, version);
    if (offset < 0 || offset >= data.size()) return 0;
    if (version == 4) return data[offset] & 2'b11;
    return (data[offset] >> 4) & 2'b11;
  endfunction

  static function bit ecn_capable(krn_frame frame);
    return ecn_field(frame) != 0;
  endfunction

  // Bytes of the frame with CE set, the IPv4 checksum updated by RFC 1624 eqn. 3
  static function void marked_bytes(krn_frame frame, ref byte unsigned data[$]);
    int version;
    int offset = ecn_offset(frame, version);
    data = frame.data;
    if (offset < 0) return;
    if (version == 6) begin
      data[offset] = data[offset] | 8'h30;
      return;
    end
    begin
      int unsigned l3 = offset - 1;
      int unsigned old_word = {data[l3], data[l3+1]};
      int unsigned new_word = {data[l3], data[l3+1] | 8'h03};
      int unsigned checksum = {data[l3+10], data[l3+11]};
      int unsigned sum = (~checksum & 16'hFFFF) + (~old_word & 16'hFFFF) + new_word;

      // a frame that arrived with CE leaves as it came, even with a checksum of 0xFFFF
      if (new_word == old_word) return;
      while (sum >> 16) sum = (sum & 16'hFFFF) + (sum >> 16);
      checksum = ~sum & 16'hFFFF;
      data[l3+1]  = byte'(new_word);
      data[l3+10] = byte'(checksum >> 8);
      data[l3+11] = byte'(checksum);
    end
  endfunction

  // Header checksum computed whole, for the independent check of the update
  static function int unsigned ipv4_sum(byte unsigned data[$], int unsigned l3);
    int unsigned sum = 0;
    int unsigned words = (data[l3] & 4'hF) * 2;
    for (int i = 0; i < words && l3 + 2 * i + 1 < data.size(); i++)
      sum += {data[l3+2*i], data[l3+2*i+1]};
    while (sum >> 16) sum = (sum & 16'hFFFF) + (sum >> 16);
    return sum;
  endfunction

  // An IPv4 header that was good on receive must be good on transmit
  static function string checksum_problem(krn_frame frame, byte unsigned data[$]);
    int version;
    int offset = ecn_offset(frame, version);
    if (offset < 0 || version != 4 || data.size() != frame.data.size()) return "";
    if (ipv4_sum(frame.data, offset - 1) != 16'hFFFF) return "";
    if (ipv4_sum(data, offset - 1) != 16'hFFFF)
      return $sformatf("IPv4 header checksum %02x%02x does not verify", data[offset+9], data[offset+10]);
    return "";
  endfunction

  // Take the draws of a frame at admission and decide what is known now
  //
  // The drop of a non-ECT lossy copy is needed at once for the accounting, so
  // it uses the depth up to now widened by future_slack. A mark waits until the
  // window has closed.
  function void frame_start(krn_frame frame, krn_port_regs_t cfg[krn_pkg::MaxCopies],
                            int queue_use[krn_pkg::MaxCopies][krn_pkg::NumQueues], longint now);
    bit capable = ecn_capable(frame);
    drop_sure[frame.id]  = '0;
    drop_maybe[frame.id] = '0;
    if (frame.kind == FrameEmpty || frame.kind == FrameControl) return;
    if ((frame.kind == FrameBad || frame.kind == FrameRunt) && frame.length() <= 64) return;
    for (int e = 0; e < num_ports; e++) begin
      int low;
      int high;
      int unsigned value;
      if (!frame.dest[e] || !eligible(cfg[e], frame.queue)) continue;
      value = draw(frame.ingress);
      draw_of[frame.id][e] = value;
      if (frame.kind != FrameGood) continue;
      if (capable) begin
        krn_wred_pending_t item;
        item.frame = frame;
        item.egress = e;
        item.cycle = now;
        item.draw = value;
        pending.push_back(item);
        continue;
      end
      mark_of[frame.id][e] = WredNo;
      if (frame.lossless) continue;
      depth_range(e, frame.queue, queue_use[e][frame.queue], now - window_before, now, low, high);
      if (history[e][frame.queue].size() != 0 &&
          history[e][frame.queue][$].cycle >= now - window_before - window_after) begin
        low  -= future_slack;
        high += future_slack;
      end
      if (low < 0) low = 0;
      case (outcome(
          value, probability(cfg[e], frame.queue, low), probability(cfg[e], frame.queue, high)
      ))
        WredYes: drop_sure[frame.id][e] = 1'b1;
        WredEither: drop_maybe[frame.id][e] = 1'b1;
        default: ;
      endcase
    end
  endfunction

  // Resolve every mark whose window has closed, or every one when now is far enough
  function void settle(krn_port_regs_t cfg[krn_pkg::MaxCopies],
                       int queue_use[krn_pkg::MaxCopies][krn_pkg::NumQueues], longint now,
                       int unsigned frame_id = 0);
    krn_wred_pending_t keep[$];
    foreach (pending[i]) begin
      krn_wred_pending_t item = pending[i];
      if (item.cycle + window_after < now || item.frame.id == frame_id) resolve(item, cfg, queue_use, now);
      else keep.push_back(item);
    end
    pending = keep;
    settle_calls++;
    if (settle_calls % 64 == 0) trim(now);
  endfunction

  // Depth that the block holds in some cycle from oldest to newest. The lowest
  // counts the charges of sure copies surely counted by oldest and every
  // release that may have counted by newest, and leaves out every cell of a
  // copy the block may have dropped. The highest does the reverse.
  function void depth_band(int e, int q, int depth_now, longint oldest, longint newest,
                           output int low, output int high);
    low  = depth_now;
    high = depth_now;
    for (int i = history[e][q].size() - 1; i >= 0; i--) begin
      krn_depth_step_t step = history[e][q][i];
      if (step.cycle + window_before < oldest) break;
      if (step.delta > 0) begin
        if (step.late > oldest && step.sure) low -= step.delta;
        if (step.early > newest) high -= step.delta;
      end else begin
        if (step.early > newest) low -= step.delta;
        if (step.late > oldest) high -= step.delta;
      end
    end
    low -= unsure[e][q];
    if (low < 0) low = 0;
  endfunction

  // Set the last count cycle of a frame's step that waited for a later cell
  function void settle_step(int e, int q, int unsigned frame_id, longint late);
    for (int i = history[e][q].size() - 1; i >= 0; i--)
      if (history[e][q][i].frame_id == frame_id && history[e][q][i].delta > 0) begin
        history[e][q][i].late = late;
        return;
      end
  endfunction

  // Band of depths behind a decision. With the charge timing set, the
  // decision falls from shortly after the end of the frame's first cell to
  // shortly after the end of its second cell (its first when it has only one),
  // and its probability comes from a depth 4 to 16 cycles before it.
  function void decision_band(krn_frame frame, int e, int q, int depth_now, longint first_beat,
                              longint cell_ends[$], longint now, output int low, output int high);
    longint decided_low;
    longint decided_high;
    if (timing == null || cell_ends.size() == 0) begin
      longint last = first_beat + window_after;
      if (last > now) last = now;
      depth_range(e, q, depth_now, first_beat - window_before, last, low, high);
      return;
    end
    decided_low  = timing.earliest_decision(cell_ends);
    decided_high = timing.latest_decision(cell_ends, frame.cells());
    if (decided_high - timing.prob_newest > now) decided_high = now + timing.prob_newest;
    depth_band(e, q, depth_now, decided_low - timing.prob_oldest, decided_high - timing.prob_newest,
               low, high);
  endfunction

  function void resolve(krn_wred_pending_t item, krn_port_regs_t cfg[krn_pkg::MaxCopies],
                        int queue_use[krn_pkg::MaxCopies][krn_pkg::NumQueues], longint now);
    int low;
    int high;
    int e = item.egress;
    int q = item.frame.queue;
    krn_frame frame = item.frame;
    krn_wred_outcome_e result;
    bit copy_sure;
    longint cell_ends[$];
    if (cell_times.exists(frame.id)) cell_ends = cell_times[frame.id];
    decision_band(frame, e, q, queue_use[e][q], item.cycle, cell_ends, now, low, high);
    result = outcome(item.draw, probability(cfg[e], q, low), probability(cfg[e], q, high));
    mark_of[frame.id][e] = result;
    decided++;
    if (result == WredEither) either++;
    if (result == WredNo) return;

    // ECN_MARK counts an admitted frame once, the queue counters count admitted copies
    if (!(frame.admitted || frame.may_drop) || !(frame.copy_ports[e] || frame.maybe_ports[e]))
      return;
    copy_sure = frame.admitted && !frame.may_drop && !frame.maybe_ports[e] && result == WredYes;
    if (copy_sure) queue_marks_sure[e][q]++;
    else queue_marks_maybe[e][q]++;
    if (!mark_counted(frame, e)) begin
      if (copy_sure) marks_sure[frame.ingress]++;
      else marks_maybe[frame.ingress]++;
    end
  endfunction

  // A copy of the same frame on a lower port already counted the frame's mark
  function bit mark_counted(krn_frame frame, int egress);
    for (int e = 0; e < egress; e++)
      if (mark_of.exists(frame.id) && mark_of[frame.id].exists(e) && mark_of[frame.id][e] != WredNo)
        return 1;
    return 0;
  endfunction

  // Check a copy that left against the model, returning an error text
  function string check_bytes(krn_frame frame, int egress, byte unsigned data[$],
                              krn_port_regs_t cfg[krn_pkg::MaxCopies],
                              int queue_use[krn_pkg::MaxCopies][krn_pkg::NumQueues], longint now);
    byte unsigned marked[$];
    krn_wred_outcome_e result = WredNo;
    bit plain;
    bit edited;
    settle(cfg, queue_use, now, frame.id);
    if (mark_of.exists(frame.id) && mark_of[frame.id].exists(egress))
      result = mark_of[frame.id][egress];
    plain = frame.same_bytes(data);
    if (!sent_ce.exists(frame.id)) sent_ce[frame.id] = '0;
    sent_ce[frame.id][egress] = ecn_of_bytes(frame, data) == 3;
    if (record_tx) begin
      krn_tx_event_t event_item;
      event_item.frame = frame;
      event_item.egress = egress;
      event_item.ce = sent_ce[frame.id][egress];
      event_item.cycle = now;
      tx_events.push_back(event_item);
    end
    marked_bytes(frame, marked);
    edited = (marked.size() == data.size());
    if (edited) foreach (marked[i]) if (marked[i] != data[i]) edited = 0;
    if (result == WredNo && plain) return "";
    if (result == WredYes && edited) return "";
    if (result == WredEither && (plain || edited)) return "";
    if (draw_of.exists(frame.id) && draw_of[frame.id].exists(egress))
      return $sformatf(
          "%s bytes (draw %0d, model %s)",
          plain ? "unmarked" : (edited ? "marked" : "wrong"),
          draw_of[frame.id][egress],
          result.name()
      );
    return plain ? "" : (edited ? "marked although not eligible" : "wrong bytes");
  endfunction

  function string describe_ports();
    string text = "";
    for (int p = 0; p < num_ports; p++)
      text = {text, $sformatf(" port %0d %0d draws;", p, draws[p])};
    return text;
  endfunction
endclass
