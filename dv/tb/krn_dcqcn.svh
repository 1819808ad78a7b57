// DCQCN host models

// Settings of the reaction and notification points, times in core cycles
class krn_dcqcn_params;
  real    line_gbps;
  real    min_gbps;
  real    g;
  real    rate_ai_gbps;
  real    rate_hai_gbps;
  int     fast_steps;
  longint increase_timer;
  longint alpha_timer;
  longint byte_counter;
  longint cnp_interval;

  // The receiver's CNP interval must cover the loop from a mark to the
  // sender's cut, or one burst of marks cuts a sender several times before
  // the first cut reaches the queue. It is set to four link delays (three
  // crossings and the queueing), and the timers keep the 55 to 50 ratio of
  // the usual NIC settings, so alpha does not decay between the CNPs of a
  // flow that stays congested.
  function new(real line_gbps, longint link_delay);
    this.line_gbps = line_gbps;
    min_gbps = 0.1;
    g = 1.0 / 256.0;
    rate_ai_gbps = 0.4;
    rate_hai_gbps = 4.0;
    fast_steps = 5;
    cnp_interval = 4 * link_delay;
    increase_timer = cnp_interval * 11 / 10;
    alpha_timer = increase_timer;
    byte_counter = 1000000;
  endfunction
endclass

// Reaction point, the sending NIC's rate limiter
class krn_dcqcn_sender;
  krn_dcqcn_params params;
  int              flow;
  int              port;

  real             rate_gbps;
  real             target_gbps;
  real             alpha;
  int              timer_events;
  int              byte_events;
  longint          next_increase;
  longint          next_alpha;
  longint          bytes_since;
  bit              cnp_in_period;
  real             next_send;

  int unsigned     cnps;
  int unsigned     cuts;
  longint          bytes_sent;
  real             rate_sum;
  longint          rate_samples;

  function new(krn_dcqcn_params params, int flow, int port);
    this.params = params;
    this.flow = flow;
    this.port = port;
    rate_gbps = params.line_gbps;
    target_gbps = params.line_gbps;
    alpha = 1.0;
  endfunction

  function void start(longint now);
    next_increase = now + params.increase_timer;
    next_alpha = now + params.alpha_timer;
    next_send = now;
  endfunction

  // Cut the rate by alpha / 2 and raise alpha
  function void cnp(longint now);
    cnps++;
    cuts++;
    target_gbps = rate_gbps;
    rate_gbps = rate_gbps * (1.0 - alpha / 2.0);
    if (rate_gbps < params.min_gbps) rate_gbps = params.min_gbps;
    alpha = (1.0 - params.g) * alpha + params.g;
    timer_events = 0;
    byte_events = 0;
    bytes_since = 0;
    cnp_in_period = 1;
    next_increase = now + params.increase_timer;
  endfunction

  // Fast recovery, then additive, then hyper increase
  function void increase();
    int low = (timer_events < byte_events) ? timer_events : byte_events;
    int high = (timer_events > byte_events) ? timer_events : byte_events;
    if (high < params.fast_steps) begin
    end else if (low > params.fast_steps)
      target_gbps += (low - params.fast_steps) * params.rate_hai_gbps;
    else target_gbps += params.rate_ai_gbps;
    if (target_gbps > params.line_gbps) target_gbps = params.line_gbps;
    rate_gbps = (rate_gbps + target_gbps) / 2.0;
  endfunction

  // Timers of one cycle
  function void tick(longint now);
    if (now >= next_alpha) begin
      if (!cnp_in_period) alpha = (1.0 - params.g) * alpha;
      cnp_in_period = 0;
      next_alpha = now + params.alpha_timer;
    end
    if (now >= next_increase) begin
      timer_events++;
      increase();
      next_increase = now + params.increase_timer;
    end
    rate_sum += rate_gbps;
    rate_samples++;
  endfunction

  // A frame may leave now. The pacer waits while the NIC's transmit queue
  // holds a frame, so a PFC pause stops the sender instead of building a
  // backlog that would leave at line rate after the pause.
  function bit may_send(longint now, bit link_free);
    return link_free && real'(now) >= next_send;
  endfunction

  function void sent(int unsigned wire_bytes, longint now);
    real cycles = real'(wire_bytes) * 8.0 / (rate_gbps * 3.125);
    if (next_send < real'(now) - cycles) next_send = real'(now);
    next_send += cycles;
    bytes_sent += wire_bytes;
    bytes_since += wire_bytes;
    if (bytes_since >= params.byte_counter) begin
      bytes_since -= params.byte_counter;
      byte_events++;
      increase();
    end
  endfunction

  function real mean_rate();
    real mean = (rate_samples == 0) ? 0.0 : rate_sum / real'(rate_samples);
    rate_sum = 0.0;
    rate_samples = 0;
    return mean;
  endfunction
endclass

// Notification point at the receiving NIC, at most one CNP per flow per interval
class krn_dcqcn_receiver;
  krn_dcqcn_params params;
  longint          last_cnp     [int];
  int unsigned     ce_frames;
  int unsigned     frames;
  int unsigned     cnps;

  function new(krn_dcqcn_params params);
    this.params = params;
  endfunction

  function bit frame_arrived(int flow, bit ce, longint now);
    frames++;
    if (!ce) return 0;
    ce_frames++;
    if (last_cnp.exists(flow) && now - last_cnp[flow] < params.cnp_interval) return 0;
    last_cnp[flow] = now;
    cnps++;
    return 1;
  endfunction
endclass
