// Token-bucket shaper model

class krn_shaper_model;
  // every frame costs its wire bytes, the stream length plus FCS, preamble and gap
  static int unsigned FrameOverhead = 24;
  static int unsigned MaxFrameCost = 9236;

  string name;
  real   rate;
  real   burst;
  real   tokens;
  real   lowest;
  real   allowance;
  longint last_cycle;
  int unsigned frames;
  longint bytes;

  // first start that took the bucket below zero, after which the rate binds
  longint spent_cycle;

  function new(string name, logic [15:0] rate_code, int unsigned burst_bytes, longint cycle,
               real allowance = 0.0);
    this.name = name;
    rate = bytes_per_cycle(rate_code);
    burst = real'(burst_bytes);
    tokens = burst;
    lowest = burst;
    this.allowance = allowance;
    last_cycle = cycle;
    spent_cycle = -1;
  endfunction

  // A new rate written while the bucket runs on. The level carries over, and
  // the burst is looked for again from here.
  function void retune(logic [15:0] rate_code, longint cycle, real allowance);
    advance(cycle);
    rate = bytes_per_cycle(rate_code);
    this.allowance = allowance;
    spent_cycle = -1;
  endfunction

  // Rate field of exponent E (bits 15..12) and mantissa M (bits 11..0), M x 2^E / 2^21 bytes per cycle
  static function real bytes_per_cycle(logic [15:0] rate_code);
    return real'(rate_code[11:0]) * real'(longint'(1) << rate_code[15:12]) / 2097152.0;
  endfunction

  // Closest encoding of a rate in bytes per cycle
  static function logic [15:0] encode(real rate);
    real scaled = rate * 2097152.0;
    int exponent = 0;
    longint mantissa;
    while (exponent < 15 && scaled / real'(longint'(1) << exponent) >= 4096.0) exponent++;
    mantissa = $rtoi(scaled / real'(longint'(1) << exponent) + 0.5);
    if (mantissa >= 4096) begin
      exponent++;
      mantissa = 2048;
    end
    return {4'(exponent), 12'(mantissa)};
  endfunction

  static function real gbps_to_bytes(real gbps);
    return gbps * 3.125 / 8.0;
  endfunction

  static function int unsigned cost(krn_frame frame);
    return frame.length() + FrameOverhead;
  endfunction

  // Refill up to the cycle
  function void advance(longint cycle);
    if (cycle > last_cycle) begin
      tokens += rate * real'(cycle - last_cycle);
      if (tokens > burst) tokens = burst;
      last_cycle = cycle;
    end
  endfunction

  // A frame that the shaper let through started at a cycle. Returns how far the
  // bucket went below the deficit of the frame's own cost that the rule allows, or zero.
  function real start(krn_frame frame, longint cycle);
    real over;
    advance(cycle);
    tokens -= real'(cost(frame));
    frames++;
    bytes += cost(frame);
    if (tokens < lowest) lowest = tokens;
    if (spent_cycle < 0 && tokens < 0.0) spent_cycle = cycle;
    over = -(tokens + real'(cost(frame)) + allowance);
    return (over > 0.0) ? over : 0.0;
  endfunction
endclass

// Rate of one stream of frames measured over a run of consecutive starts
class krn_rate_meter;
  longint starts[$];
  int unsigned costs[$];

  function void add(krn_frame frame, longint cycle);
    starts.push_back(cycle);
    costs.push_back(krn_shaper_model::cost(frame));
  endfunction

  function int unsigned count();
    return starts.size();
  endfunction

  // Bytes of frames first to first+number-1 over the cycles from the first
  // start to the start of the frame after them
  function real rate(int unsigned first, int unsigned number);
    longint total = 0;
    if (first + number >= starts.size()) return -1.0;
    for (int unsigned i = first; i < first + number; i++) total += costs[i];
    return real'(total) / real'(starts[first+number] - starts[first]);
  endfunction

  // Index of the first start later than a cycle
  function int unsigned index_after(longint cycle);
    foreach (starts[i]) if (starts[i] > cycle) return i;
    return starts.size();
  endfunction

  // Bytes of frames started in the cycles [from, to)
  function longint bytes_between(longint from, longint to);
    longint total = 0;
    foreach (starts[i]) if (starts[i] >= from && starts[i] < to) total += costs[i];
    return total;
  endfunction
endclass
