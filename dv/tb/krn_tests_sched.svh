// Top-level tests of shapers, the PFC watchdog and counters

typedef class krn_tests_review;
typedef class krn_tests_record;

// Frames of one (ingress, egress, priority) kept waiting at the egress queue
class krn_feed;
  int          ingress;
  int          egress;
  int          prio;
  int unsigned min_wire;
  int unsigned max_wire;
  int unsigned depth_cells;
  bit          active;

  // a paced stream sends one frame every interval cycles whatever the depth
  int unsigned interval;
  longint      last_sent;
  krn_frame    pending[$];
  krn_frame    frames [$];

  function new(int ingress, int egress, int prio, int unsigned min_wire, int unsigned max_wire,
               int unsigned depth_cells);
    this.ingress = ingress;
    this.egress = egress;
    this.prio = prio;
    this.min_wire = min_wire;
    this.max_wire = max_wire;
    this.depth_cells = depth_cells;
    active = 1;
  endfunction
endclass

class krn_tests_sched;
  krn_tests                    tests;
  krn_env                      env;
  krn_model                    model;
  krn_traffic                  traffic;
  string                       name;

  // port settings
  static int unsigned          ShaperRate = 'h300;
  static int unsigned          ShaperBurst = 'h340;
  static int unsigned          PortShaper = 'h380;
  static int unsigned          PortShaperBurst = 'h384;
  static int unsigned          WredEn = 'h1C0;
  static int unsigned          WredMin = 'h200;
  static int unsigned          WredMax = 'h240;
  static int unsigned          WdCtrl = 'h390;
  static int unsigned          WdDetect = 'h394;
  static int unsigned          WdRestore = 'h398;
  static int unsigned          WdStorm = 'h39C;

  // port status
  static int unsigned          WdState = 'h404;
  static int unsigned          WdEvents = 'h408;
  static int unsigned          CntDropWred = 11;
  static int unsigned          CntDropRepl = 12;
  static int unsigned          CntEcnMark = 14;
  static int unsigned          CntWdDrop = 20;
  static int unsigned          CntRxBytes = 21;
  static int unsigned          CntWdFire = 48;
  static int unsigned          CntWdStorm = 56;
  static int unsigned          QueueCounters = 'h800;
  static int unsigned          QCntEcnMark = 0;
  static int unsigned          QCntWredDrop = 1;
  static int unsigned          QCntPfcDrop = 2;
  static int unsigned          QCntTxFrames = 3;
  static int unsigned          QCntTxBytes = 4;
  static int unsigned          QCntWdDrop = 5;

  // shaped rate target, a share of the setting
  static real                  RateTolerance = 0.001;

  // interrupt bits
  static int unsigned          IrqWdFire = 2;
  static int unsigned          IrqWdStorm = 3;

  // streams kept queued, and frames seen leaving
  krn_feed                     feeds        [$];
  bit                          feeding;
  bit                          watching;
  krn_rate_meter               meters       [int];
  krn_shaper_model             shapers      [int];

  // watchdog models and the frames they take as drained
  krn_wd_model                 wd_models    [$];
  bit                          wd_watching;
  longint                      last_pause_rx[krn_pkg::MaxCopies] [krn_pkg::NumPrios];

  // cycles in which the model took cells as possibly freed ahead of the wire
  longint                      early_cycles;
  int                          early_peak;

  function new(krn_tests tests);
    this.tests = tests;
    env = tests.env;
    model = tests.model;
    traffic = tests.traffic;
    name = tests.name;
  endfunction

  task run();
    case (name)
      "shaper_rates": shaper_rates();
      "shaper_port": shaper_port();
      "shaper_dwrr": shaper_dwrr();
      "shaper_pause": shaper_pause();
      "port_shaper_line", "large_port_shaper_line": port_shaper_line();
      "wd_deadlock": wd_deadlock();
      "wd_storm": wd_storm();
      "wd_headroom": wd_headroom();
      "mc_paused_port": mc_paused_port();
      "wd_drain_lossless": wd_drain_lossless();
      "release_congest": release_congest();
      "release_congest_one_pair": release_congest(1, 5);
      "release_record_lossless": release_record_lossless(3);
      "release_record_lossless_all": release_record_lossless(4);
      "release_record_full": begin
        krn_tests_record record = new(tests);
        record.release_record_full();
      end
      "large_release_record": begin
        krn_tests_record record = new(tests);
        record.large_release_record();
      end
      "counters": counters();
      default: begin
        krn_tests_review next = new(tests);
        next.run();
      end
    endcase
  endtask

  // Registers
  static function int unsigned queue_counter(int port, int unsigned kind, int queue);
    return krn_regs::port_status(port, QueueCounters + 'h80 * kind + 8 * queue);
  endfunction

  task read_counter_at(int unsigned addr, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    env.read_reg(addr, low);
    env.read_reg(addr + 4, high);
    value = {high[7:0], low};
  endtask

  task set_queue_shaper(int port, int queue, logic [15:0] rate, int unsigned burst, bit enable = 1);
    model.port_cfg[port].live.shaper_en[queue] = enable;
    model.port_cfg[port].live.shaper_rate[queue] = rate;
    model.port_cfg[port].live.shaper_burst[queue] = 20'(burst);
    env.write_reg(krn_regs::port_setting(port, ShaperBurst + 4 * queue), 32'(burst));
    env.write_reg(krn_regs::port_setting(port, ShaperRate + 4 * queue), {enable, 15'd0, rate});
  endtask

  task set_port_shaper(int port, logic [15:0] rate, int unsigned burst, bit enable = 1);
    model.port_cfg[port].live.port_shaper_en = enable;
    model.port_cfg[port].live.port_shaper_rate = rate;
    model.port_cfg[port].live.port_shaper_burst = 20'(burst);
    env.write_reg(krn_regs::port_setting(port, PortShaperBurst), 32'(burst));
    env.write_reg(krn_regs::port_setting(port, PortShaper), {enable, 15'd0, rate});
  endtask

  // Watchdog times in units of 256 cycles, storm share in 1/256 of the window
  task set_watchdog(int port, bit enable, int unsigned detect, int unsigned restore,
                    int unsigned window = 0, int unsigned share = 0);
    model.port_cfg[port].live.wd_en = enable;
    model.port_cfg[port].live.wd_detect = 24'(detect);
    model.port_cfg[port].live.wd_restore = 24'(restore);
    model.port_cfg[port].live.wd_storm_window = 24'(window);
    model.port_cfg[port].live.wd_storm_share = 8'(share);
    env.write_reg(krn_regs::port_setting(port, WdDetect), 32'(detect));
    env.write_reg(krn_regs::port_setting(port, WdRestore), 32'(restore));
    env.write_reg(krn_regs::port_setting(port, WdCtrl), {31'd0, enable});
    env.write_reg(krn_regs::port_setting(port, WdStorm), {8'(share), 24'(window)});
  endtask

  task enable_watchdog(int port, bit enable);
    model.port_cfg[port].live.wd_en = enable;
    env.write_reg(krn_regs::port_setting(port, WdCtrl), {31'd0, enable});
  endtask

  // Streams kept at a depth
  function krn_feed add_feed(int ingress, int egress, int prio, int unsigned min_wire,
                             int unsigned max_wire, int unsigned depth_cells = 64);
    krn_feed feed = new(ingress, egress, prio, min_wire, max_wire, depth_cells);
    feeds.push_back(feed);
    return feed;
  endfunction

  task run_feeds();
    feeding = 1;
    while (feeding) begin
      foreach (feeds[i]) begin
        krn_feed feed = feeds[i];
        int unsigned cells = 0;
        while (feed.pending.size() != 0 && feed.pending[0].rx_end_cycle != 0)
          void'(feed.pending.pop_front());
        foreach (feed.pending[k]) cells += feed.pending[k].cells();
        if (feed.active && (feed.interval != 0 ? env.cycle - feed.last_sent >= feed.interval :
            feed.pending.size() < 2 &&
            model.queue_use[feed.egress][feed.prio] + cells < feed.depth_cells)) begin
          int unsigned wire_len = feed.min_wire + $urandom % (feed.max_wire - feed.min_wire + 1);
          krn_frame frame = tests.frame_of(feed.ingress, feed.egress, feed.prio, wire_len);
          feed.pending.push_back(frame);
          feed.frames.push_back(frame);
          feed.last_sent = env.cycle;
          env.send(feed.ingress, frame);
        end
      end
      env.wait_cycles(4);
    end
  endtask

  // Meters and shaper models keyed by port and queue, queue 15 for the whole port
  static function int key(int port, int queue);
    return port * 16 + queue;
  endfunction

  function void add_meter(int port, int queue);
    krn_rate_meter meter = new();
    meters[key(port, queue)] = meter;
  endfunction

  // Bucket deficit allowed beyond one frame: the pop runs ahead of the start
  function void add_shaper(int port, int queue, logic [15:0] rate, int unsigned burst,
                           int unsigned ahead_cycles = 3000);
    string label = (queue == 15) ? $sformatf("port %0d shaper", port) :
        $sformatf("port %0d queue %0d shaper", port, queue);
    real allowance = krn_shaper_model::bytes_per_cycle(rate) * ahead_cycles +
        krn_shaper_model::MaxFrameCost;
    krn_shaper_model shaper = new(label, rate, burst, env.cycle, allowance);
    shapers[key(port, queue)] = shaper;
  endfunction

  // A rate written while the shaper runs, after the frames already started are charged
  function void retune_shaper(int port, int queue, logic [15:0] rate,
                              int unsigned ahead_cycles = 3000);
    charge_started();
    shapers[key(port, queue)].retune(rate, env.cycle,
                                     krn_shaper_model::bytes_per_cycle(rate) * ahead_cycles +
                                     krn_shaper_model::MaxFrameCost);
  endfunction

  // Feed the meters and shaper models with every data frame that left
  function void charge_started();
    for (int p = 0; p < NumPorts; p++)
    while (env.tx_log[p].size() != 0) begin
      krn_frame frame = env.tx_log[p].pop_front();
      int keys[2] = '{key(p, frame.queue), key(p, 15)};
      foreach (keys[k]) begin
        if (meters.exists(keys[k])) meters[keys[k]].add(frame, frame.tx_start_cycle);
        if (shapers.exists(keys[k])) begin
          real over = shapers[keys[k]].start(frame, frame.tx_start_cycle);
          if (over > 0.0)
            env.error($sformatf(
                      "%s: %s started %0.0f bytes beyond the bucket and one frame",
                      shapers[keys[k]].name,
                      frame.describe(),
                      over
                      ));
        end
      end
    end
  endfunction

  task watch_starts();
    watching = 1;
    env.keep_tx_log = 1;
    while (watching) begin
      charge_started();
      env.wait_cycles(16);
    end
  endtask

  task wait_meter(int port, int queue, int unsigned frames, longint limit);
    longint start = env.cycle;
    while (meters[key(port, queue)].count() < frames) begin
      env.wait_cycles(1000);
      if (env.cycle - start > limit) begin
        env.error($sformatf(
                  "port %0d queue %0d: %0d frames of %0d left within %0d cycles",
                  port,
                  queue,
                  meters[key(port, queue)].count(),
                  frames,
                  limit
                  ));
        return;
      end
    end
  endtask

  // Rate of a meter against the expected rate, both in bytes per cycle
  task check_rate(string label, int port, int queue, int unsigned first, int unsigned frames,
                  real expected, real tolerance);
    real measured = meters[key(port, queue)].rate(first, frames);
    real error = (measured - expected) / expected;
    $display(
        "measure: top-%s %s %0.5f bytes per cycle (%0.3f Gb/s) over %0d frames, expected %0.5f, error %0.3f%%",
        name, label, measured, measured * 8.0 / 3.125, frames, expected, error * 100.0);
    if (measured < 0.0) env.error($sformatf("%s: fewer than %0d frames measured", label, frames));
    else if (error > tolerance || error < -tolerance)
      env.error($sformatf(
                "%s: rate %0.5f bytes per cycle is %0.3f%% from %0.5f (limit %0.2f%%)",
                label,
                measured,
                error * 100.0,
                expected,
                tolerance * 100.0
                ));
  endtask

  // Measure a meter from the second start after the binding shaper of the
  // model first went below zero, so that no burst falls into the window
  task check_bound_rate(string label, int port, int queue, int bound_queue, int unsigned frames,
                        real expected, real tolerance, longint limit);
    krn_shaper_model shaper = shapers[key(port, bound_queue)];
    longint start = env.cycle;
    int unsigned first;
    while (shaper.spent_cycle < 0) begin
      env.wait_cycles(1000);
      if (env.cycle - start > limit) begin
        env.error($sformatf("%s: the model's bucket never spent its burst", shaper.name));
        return;
      end
    end
    first = meters[key(port, queue)].index_after(shaper.spent_cycle) + 1;
    env.note($sformatf("%s: burst spent at cycle %0d, window from frame %0d", label,
                       shaper.spent_cycle, first));
    wait_meter(port, queue, first + frames + 1, limit);
    check_rate(label, port, queue, first, frames, expected, tolerance);
  endtask

  task stop_streams();
    feeding  = 0;
    watching = 0;
    env.wait_cycles(20);
  endtask

  // Three queue shapers, at 40% of a 10G port, at 1% of a 25G port and at 10 Gb/s
  task shaper_rates();
    logic [15:0] rates[4];
    real expected[4];
    int unsigned frames = 1000;
    if ($value$plusargs("FRAMES=%d", frames));
    tests.start(25.0, 0);
    env.set_speed(1, 10.0);
    rates[1] = krn_shaper_model::encode(krn_shaper_model::gbps_to_bytes(4.0));
    rates[2] = krn_shaper_model::encode(krn_shaper_model::gbps_to_bytes(0.25));
    rates[3] = krn_shaper_model::encode(krn_shaper_model::gbps_to_bytes(10.0));
    for (int p = 1; p < 4; p++) begin
      expected[p] = krn_shaper_model::bytes_per_cycle(rates[p]);
      set_queue_shaper(p, p, rates[p], 10000);
      add_meter(p, p);
      add_shaper(p, p, rates[p], 10000);
      env.note($sformatf(
               "queue %0d of port %0d shaped with code %h, %0.5f bytes per cycle",
               p,
               p,
               rates[p],
               expected[p]
               ));
    end
    env.max_cycles = 3000000;
    void'(add_feed(0, 1, 1, 64, 1518));
    void'(add_feed(0, 2, 2, 64, 64, 16));
    void'(add_feed(0, 3, 3, 64, 1518));
    fork
      run_feeds();
      watch_starts();
      begin
        for (int p = 3; p >= 1; p--) begin
          check_bound_rate($sformatf("port %0d queue %0d", p, p), p, p, p, frames, expected[p],
                           RateTolerance, 2500000);
          feeds[p-1].active = 0;
        end
        stop_streams();
      end
    join
    finish();
  endtask

  // A port shaper below the sum of two queue shapers, then a queue shaper below the port shaper
  task shaper_port();
    logic [15:0] port_rate = krn_shaper_model::encode(krn_shaper_model::gbps_to_bytes(12.5));
    logic [15:0] queue_rate = krn_shaper_model::encode(krn_shaper_model::gbps_to_bytes(10.0));
    logic [15:0] slow_rate = krn_shaper_model::encode(krn_shaper_model::gbps_to_bytes(5.0));
    logic [15:0] wide_rate = krn_shaper_model::encode(krn_shaper_model::gbps_to_bytes(20.0));
    real port_expected = krn_shaper_model::bytes_per_cycle(port_rate);
    tests.start(25.0, 0);
    env.max_cycles = 2000000;
    env.note("queues 0 and 1 of port 1 shaped at 10 Gb/s under a port shaper of 12.5 Gb/s");
    set_queue_shaper(1, 0, queue_rate, 10000);
    set_queue_shaper(1, 1, queue_rate, 10000);
    set_port_shaper(1, port_rate, 20000);
    add_meter(1, 0);
    add_meter(1, 1);
    add_meter(1, 15);
    add_shaper(1, 0, queue_rate, 10000);
    add_shaper(1, 1, queue_rate, 10000);
    add_shaper(1, 15, port_rate, 20000);
    void'(add_feed(0, 1, 0, 512, 512));
    void'(add_feed(2, 1, 1, 512, 512));
    fork
      run_feeds();
      watch_starts();
      begin
        check_bound_rate("port 1 under its port shaper", 1, 15, 15, 1000, port_expected,
                         RateTolerance, 1500000);
        check_bound_rate("port 1 queue 0 sharing the port shaper", 1, 0, 15, 400,
                         port_expected / 2.0, 0.02, 1500000);
        check_bound_rate("port 1 queue 1 sharing the port shaper", 1, 1, 15, 400,
                         port_expected / 2.0, 0.02, 1500000);

        // the queue shaper binds below a wider port shaper
        env.note("queue 0 at 5 Gb/s, queue 1 unshaped, port shaper at 20 Gb/s");
        set_queue_shaper(1, 1, queue_rate, 10000, 0);
        shapers.delete(key(1, 1));
        set_queue_shaper(1, 0, slow_rate, 10000);
        retune_shaper(1, 0, slow_rate);
        set_port_shaper(1, wide_rate, 20000);
        retune_shaper(1, 15, wide_rate);
        check_bound_rate("port 1 queue 0 under a wider port shaper", 1, 0, 0, 400,
                         krn_shaper_model::bytes_per_cycle(slow_rate), RateTolerance, 1500000);
        check_bound_rate("port 1 at its wider port shaper", 1, 15, 15, 1000,
                         krn_shaper_model::bytes_per_cycle(wide_rate), RateTolerance, 1500000);
        stop_streams();
      end
    join
    finish();
  endtask

  // A shaped DWRR queue beside an unshaped one that takes the rest of the line
  task shaper_dwrr();
    logic [15:0] rate = krn_shaper_model::encode(krn_shaper_model::gbps_to_bytes(5.0));
    real line = krn_shaper_model::gbps_to_bytes(25.0);
    real shaped = krn_shaper_model::bytes_per_cycle(rate);
    tests.start(25.0, 0);
    env.max_cycles = 2000000;
    set_queue_shaper(1, 0, rate, 10000);
    add_meter(1, 0);
    add_meter(1, 1);
    add_meter(1, 15);
    add_shaper(1, 0, rate, 10000);
    void'(add_feed(0, 1, 0, 64, 1518));
    void'(add_feed(2, 1, 1, 64, 1518));
    fork
      run_feeds();
      watch_starts();
      begin
        check_bound_rate("port 1 shaped queue 0", 1, 0, 0, 1000, shaped, RateTolerance, 1500000);
        check_bound_rate("port 1 unshaped queue 1", 1, 1, 0, 1000, line - shaped, 0.02, 1500000);
        stop_streams();
      end
    join
    finish();
  endtask

  // A shaped queue paused and released: no start while paused, the burst that
  // built up during the pause, then the rate again
  task shaper_pause();
    logic [15:0] rate = krn_shaper_model::encode(krn_shaper_model::gbps_to_bytes(5.0));
    real expected = krn_shaper_model::bytes_per_cycle(rate);
    int unsigned burst = 20000;
    int unsigned frame_cost = 1024 + 20;
    longint resumed;
    longint window = 3000;
    longint bytes;
    real low;
    real high;
    int unsigned first;
    tests.start(25.0, 0);
    env.max_cycles = 2000000;
    set_queue_shaper(1, 2, rate, burst);
    add_meter(1, 2);
    add_shaper(1, 2, rate, burst, 200);
    void'(add_feed(0, 1, 2, 1024, 1024, 96));
    fork
      run_feeds();
      watch_starts();
      begin
        wait_meter(1, 2, 120, 500000);
        check_rate("port 1 queue 2 before the pause", 1, 2, 40, 79, expected, 0.01);

        // pause long enough to fill the bucket, with the queue backlogged
        tests.pfc_to_block(1, 8'h04, 16'hFFFF);
        env.wait_cycles(30000);
        tests.pfc_to_block(1, 8'h04, 0);
        while (model.pause_rx_cycle[1][2] == 0 || model.paused_at(1, 2, env.cycle))
          env.wait_cycles(1);
        resumed = env.cycle;
        env.wait_cycles(int'(window) + 4000);
        bytes = meters[key(1, 2)].bytes_between(resumed, resumed + window);
        low = real'(burst) + expected * window - 3.0 * frame_cost;
        high = real'(burst) + expected * window + krn_shaper_model::MaxFrameCost + frame_cost;
        $display(
            "measure: top-%s %0d bytes started in the %0d cycles after the pause, bounds %0.0f to %0.0f",
            name, bytes, window, low, high);
        if (bytes < low || bytes > high)
          env.error($sformatf(
                    "%0d bytes in the %0d cycles after the pause, outside %0.0f to %0.0f",
                    bytes,
                    window,
                    low,
                    high
                    ));
        first = meters[key(1, 2)].count();
        wait_meter(1, 2, first + 301, 500000);
        check_rate("port 1 queue 2 after the pause", 1, 2, first, 300, expected, 0.01);
        stop_streams();
      end
    join
    finish();
  endtask

  // Keep each feed's egress queue near its depth with frames of its own length
  //
  // The loop runs every cycle and keeps up to three frames at the peer, so a peer
  // never idles at 100G, where a 60 B frame takes 2.15 cycles.
  task run_line_feeds(krn_feed line_feeds[$]);
    feeding = 1;
    while (feeding) begin
      foreach (line_feeds[i]) begin
        krn_feed feed = line_feeds[i];
        int unsigned cells = 0;
        while (feed.pending.size() != 0 && feed.pending[0].rx_end_cycle != 0)
          void'(feed.pending.pop_front());
        foreach (feed.pending[k]) cells += feed.pending[k].cells();
        if (feed.pending.size() < 3 &&
            model.queue_use[feed.egress][feed.prio] + cells < feed.depth_cells) begin
          krn_frame frame = tests.frame_of(feed.ingress, feed.egress, feed.prio, feed.min_wire);
          feed.pending.push_back(frame);
          env.send(feed.ingress, frame);
        end
      end
      env.wait_cycles(1);
    end
  endtask

  // Token bucket of the port shaper charged at each pop of the port
  //
  // Every frame of the port costs the same, so the pop count gives the charge.
  // The bucket may hold two cycles of tokens above the burst and tests the level
  // of the previous cycle, so four cycles of tokens are allowed beyond one frame.
  real         pop_level;
  real         pop_lowest;
  longint      pop_spent_cycle;
  longint      pop_last_cycle;
  int unsigned pop_close_pairs;
  int unsigned pop_two_apart;
  int unsigned pop_deep;
  bit          pop_following;
  longint      pop_cycles[$];

  task follow_port_pops(int port, logic [15:0] rate_code, int unsigned burst, int unsigned cost);
    real rate = krn_shaper_model::bytes_per_cycle(rate_code);
    real debt_limit = -(real'(cost) + 4.0 * rate);
    longint pops = idle_probe[port].pops;
    pop_level = real'(burst);
    pop_lowest = pop_level;
    pop_spent_cycle = -1;
    pop_last_cycle = -1;
    pop_close_pairs = 0;
    pop_two_apart = 0;
    pop_deep = 0;
    pop_cycles.delete();
    pop_following = 1;
    while (pop_following) begin
      env.wait_cycles(1);
      pop_level += rate;
      if (pop_level > real'(burst)) pop_level = real'(burst);
      if (idle_probe[port].pops == pops) continue;

      // charge the pop and check the spacing and the debt
      if (idle_probe[port].pops != pops + 1)
        env.error($sformatf("port %0d: %0d pops in one cycle", port, idle_probe[port].pops - pops));
      pops = idle_probe[port].pops;
      pop_cycles.push_back(env.cycle);
      pop_level -= real'(cost);
      if (pop_level < pop_lowest) pop_lowest = pop_level;
      if (pop_spent_cycle < 0 && pop_level < 0.0) pop_spent_cycle = env.cycle;
      if (pop_last_cycle >= 0 && env.cycle - pop_last_cycle == 1) begin
        pop_close_pairs++;
        if (pop_close_pairs <= 5)
          env.error($sformatf("port %0d shaper: pops in cycles %0d and %0d", port,
                              pop_last_cycle, env.cycle));
      end
      if (pop_last_cycle >= 0 && env.cycle - pop_last_cycle == 2) pop_two_apart++;
      pop_last_cycle = env.cycle;
      if (pop_level < debt_limit) pop_deep++;
      if (pop_level < debt_limit && pop_deep <= 5)
        env.error($sformatf(
                  "port %0d shaper: bucket at %0.1f bytes after the pop at cycle %0d, below %0.1f",
                  port,
                  pop_level,
                  env.cycle,
                  debt_limit
                  ));
    end
  endtask

  // A port shaper at the port speed carries 60 B frames at line rate
  //
  // Ports 1 and 2 are each fed by two peers at line rate, port 1 with its
  // shaper at the port speed and port 2 without. Both are measured over the same
  // cycles once the shaper's bucket, charged at the pops, has spent its burst.
  // The pops of port 1 are measured as well, because the frames popped ahead
  // on the burst can hide a shortfall of the shaper from the egress rate for
  // far longer than the window.
  task port_shaper_line();
    real gbps = (NumPorts > 4) ? 100.0 : 25.0;
    logic [15:0] table_code = (NumPorts > 4) ? 16'hF9C4 : 16'hD9C4;
    logic [15:0] code = krn_shaper_model::encode(krn_shaper_model::gbps_to_bytes(gbps));
    real line = krn_shaper_model::bytes_per_cycle(table_code);
    int unsigned wire_len = 64;
    int unsigned cost = wire_len - 4 + krn_shaper_model::FrameOverhead;
    int unsigned burst = 512;
    int unsigned depth = 48;
    int shaped = 1;
    int plain = 2;
    int sources[2][2] = '{'{0, 2}, '{1, 3}};
    int prio = 1;
    longint spend_limit = 20000;
    longint settle = 2000;
    longint window = 40000;
    longint traffic_start;
    longint from;
    longint to;
    real share[2];
    real pop_share;
    int unsigned popped = 0;
    real frames_per_cycle[2];
    krn_feed line_feeds[$];
    if ($value$plusargs("WINDOW=%d", window));
    tests.start(gbps, 0);
    env.max_cycles = env.cycle + spend_limit + settle + window + 100000;

    // set the shaper to the port speed from the rate table
    if (code != table_code)
      env.error($sformatf("model encodes %0.0f Gb/s as %h, the rate table gives %h", gbps, code,
                          table_code));
    env.note($sformatf(
             "port %0d shaper at %0.0f Gb/s (code %h, %0.4f bytes per cycle), burst %0d B; port %0d unshaped",
             shaped,
             gbps,
             table_code,
             line,
             burst,
             plain
             ));
    // Take a burst below the 16 frames the scheduler may pop ahead, so that the
    // bucket is spent while the window still has room and the rate binds.
    set_port_shaper(shaped, table_code, burst);
    env.wait_cycles(16);
    add_meter(shaped, 15);
    add_meter(plain, 15);
    for (int s = 0; s < 2; s++) begin
      krn_feed to_shaped = new(sources[0][s], shaped, prio, wire_len, wire_len, depth);
      krn_feed to_plain = new(sources[1][s], plain, prio, wire_len, wire_len, depth);
      line_feeds.push_back(to_shaped);
      line_feeds.push_back(to_plain);
    end

    fork
      follow_port_pops(shaped, table_code, burst, cost);
      run_line_feeds(line_feeds);
      watch_starts();
      begin
        // wait for the burst to be spent
        traffic_start = env.cycle;
        while (pop_spent_cycle < 0 && env.cycle - traffic_start < spend_limit) env.wait_cycles(100);
        if (pop_spent_cycle < 0) begin
          env.error($sformatf(
                    "port %0d shaper: bucket still above zero %0d cycles after traffic began, the pops never outran the rate",
                    shaped,
                    spend_limit
                    ));
          from = env.cycle + settle;
        end else begin
          env.note($sformatf("port %0d shaper spent its burst at cycle %0d", shaped,
                             pop_spent_cycle));
          from = pop_spent_cycle + settle;
        end
        to = from + window;

        // measure both ports over the same cycles
        while (env.cycle < to + 200) begin
          env.wait_cycles(int'((to + 200 - env.cycle < 10000) ? to + 200 - env.cycle : 10000));
          if (env.cycle > from + 16) begin
            longint now = ((env.cycle < to) ? env.cycle : to) - 16;
            env.note($sformatf(
                     "measured %0d of %0d cycles, shaped port at %0.2f%%, unshaped at %0.2f%% of line rate",
                     now - from,
                     window,
                     100.0 * meters[key(shaped, 15)].bytes_between(from, now) / (real'(now - from) * line),
                     100.0 * meters[key(plain, 15)].bytes_between(from, now) / (real'(now - from) * line)
                     ));
          end
        end
        charge_started();
        foreach (share[i]) begin
          int port = (i == 0) ? shaped : plain;
          string label = "unshaped";
          longint bytes = meters[key(port, 15)].bytes_between(from, to);
          if (i == 0) label = "port shaper at the port speed";
          share[i] = real'(bytes) / (real'(window) * line);
          frames_per_cycle[i] = real'(bytes) / real'(cost) / real'(window);
          $display(
              "measure: top-%s port %0d (%s) %0.5f frames per cycle, %0.3f Gb/s, %0.3f%% of line rate over cycles %0d to %0d",
              name, port, label,
              frames_per_cycle[i], real'(bytes) * 8.0 / 3.125 / real'(window), share[i] * 100.0,
              from, to);
        end
        foreach (pop_cycles[i]) if (pop_cycles[i] >= from && pop_cycles[i] < to) popped++;
        pop_share = real'(popped) * real'(cost) / (real'(window) * line);
        $display(
            "measure: top-%s port %0d pops %0.5f frames per cycle, %0.3f%% of line rate over the same cycles",
            name, shaped, real'(popped) / real'(window), pop_share * 100.0);
        $display(
            "measure: top-%s line rate %0.5f frames per cycle of %0d B, shaped port %0.3f points and its pops %0.3f points from the unshaped port (limit 0.1)",
            name, line / real'(cost), cost, (share[0] - share[1]) * 100.0,
            (pop_share - share[1]) * 100.0);
        $display(
            "measure: top-%s shaper bucket lowest %0.1f bytes at the pops, %0d pops two cycles apart, %0d in adjacent cycles, %0d below the debt limit",
            name, pop_lowest, pop_two_apart, pop_close_pairs, pop_deep);
        if (share[1] < 0.99)
          env.error($sformatf(
                    "unshaped port %0d at %0.3f%% of line rate, below 99%%, so the comparison is not made at line rate",
                    plain,
                    share[1] * 100.0
                    ));
        if (share[0] - share[1] > 0.001 || share[1] - share[0] > 0.001)
          env.error($sformatf(
                    "shaped port %0d at %0.3f%% of line rate, unshaped port %0d at %0.3f%%, more than 0.1 points apart",
                    shaped,
                    share[0] * 100.0,
                    plain,
                    share[1] * 100.0
                    ));
        if (pop_share - share[1] > 0.001 || share[1] - pop_share > 0.001)
          env.error($sformatf(
                    "pops of shaped port %0d at %0.3f%% of line rate, unshaped port %0d at %0.3f%%, more than 0.1 points apart",
                    shaped,
                    pop_share * 100.0,
                    plain,
                    share[1] * 100.0
                    ));
        pop_following = 0;
        stop_streams();
      end
    join
    finish();
  endtask

  // Watchdog models, one per watched (port, priority), run every cycle
  function krn_wd_model add_wd_model(int port, int prio);
    krn_wd_model wd = new(model, env.counters, port, prio);
    wd_models.push_back(wd);
    return wd;
  endfunction

  // A frame of the priority's queues waits at the port and was not drained
  function bit frame_waits(int port, int prio);
    for (int q = 0; q < krn_pkg::NumQueues; q++) begin
      if (!model.port_cfg[port].live.queue_prios[q][prio]) continue;
      for (int i = 0; i < NumPorts; i++)
      foreach (model.expect_q[port][i][q][k]) begin
        krn_frame frame = model.expect_q[port][i][q][k];
        if (frame.rx_end_cycle != 0 && frame.rx_end_cycle + 4 < env.cycle &&
            !frame.sent_ports[port] && !model.copy_drained(frame, port))
          return 1;
      end
    end
    return 0;
  endfunction

  task watch_watchdogs();
    wd_watching = 1;
    while (wd_watching) begin
      @(negedge env.vif.clk);
      #2;
      foreach (wd_models[i]) begin
        krn_wd_model wd = wd_models[i];
        int p = wd.port;
        int r = wd.prio;
        bit started = 0;
        bit xoff = 0;
        if (env.tx[p].frame != null) begin
          krn_frame frame = env.tx[p].frame;
          if (env.tx[p].start_cycle == env.cycle && model.port_cfg[p].live.queue_prios[frame.queue][r])
            started = 1;
        end
        if (model.pause_rx_cycle[p][r] != last_pause_rx[p][r]) begin
          last_pause_rx[p][r] = model.pause_rx_cycle[p][r];
          xoff = model.pause_until[p][r] > model.pause_rx_cycle[p][r];
        end
        wd.tick(env.cycle, frame_waits(p, r), started, xoff);
        wd.collect(env.cycle);
        wd.drain_step(env.cycle, env.tx[p].in_frame);
      end
      read_ahead_frees();
    end
  endtask

  // A drained frame may be next at the start gate of a port
  function bit lead_possible(int port);
    foreach (wd_models[i]) begin
      krn_wd_model wd = wd_models[i];
      if (wd.port != port) continue;
      if (wd.drain_q.size() != 0) return 1;
      foreach (wd.open_late[k]) if (wd.open_late[k] + longint'(wd.slack) >= env.cycle) return 1;
      if (wd.may_drain(env.cycle) && frame_waits(port, wd.prio)) return 1;
    end
    return 0;
  endfunction

  // Cells of the frame on the wire that the port may have read into its lead
  // buffer ahead of a drained frame, and so freed before their last byte
  // leaves. Up to 1,024 bytes of lead buffer and 3 beats around it wait for
  // the wire (67 beats in the small build, 19 in the large build). The model
  // takes these cells as freed or not, so only a group within their reach of
  // a threshold may be in either XOFF state.
  function void read_ahead_frees();
    int unsigned beat = DataBits / 8;
    int unsigned lead_beats = 1024 / beat + 3;
    int early[krn_pkg::MaxCopies][krn_pkg::NumGroups];
    bit changed = 0;
    bit any = 0;
    foreach (early[p, g]) early[p][g] = 0;
    for (int p = 0; p < NumPorts; p++) begin
      krn_frame frame = env.tx[p].frame;
      int unsigned sent;
      if (!env.tx[p].in_frame || frame == null || !lead_possible(p)) continue;
      if (!frame.admitted || !frame.copy_ports[p] || !model.cell_copies_left.exists(frame.id))
        continue;
      sent = env.tx[p].bytes.size();
      for (int c = sent / 64; c < int'(frame.cells()); c++) begin
        int unsigned last_byte = (64 * (c + 1) < frame.length()) ? 64 * (c + 1) : frame.length();
        int unsigned ahead = (last_byte + beat - 1) / beat - (sent + beat - 1) / beat;
        if (ahead > lead_beats + 1) break;
        if (c < model.cell_copies_left[frame.id].size() && model.cell_copies_left[frame.id][c] == 1)
          early[frame.ingress][frame.group]++;
      end
    end
    foreach (early[p, g]) begin
      if (early[p][g] != model.early_free[p][g]) changed = 1;
      if (early[p][g] != 0) any = 1;
      if (early[p][g] > early_peak) early_peak = early[p][g];
      model.early_free[p][g] = early[p][g];
    end
    if (any) early_cycles++;
    if (changed || any) for (int p = 0; p < NumPorts; p++) model.update_xoff(p);
  endfunction

  // Take a copy as drained: it leaves the expectations and counts in WD_DROP
  function bit expect_drained(krn_frame frame, int port);
    if (!model.drain_copy(frame, port)) return 0;
    env.counters.drained(port, frame);
    return 1;
  endfunction

  // Frames of a stream that a drain must have taken, none of them sent
  task settle_drained(krn_frame frames[$], int port, string label);
    int unsigned count = 0;
    int unsigned settled = 0;
    foreach (frames[i]) begin
      if (frames[i].sent_ports[port])
        env.error($sformatf("%s: %s was sent although it waited through a drain", label,
                            frames[i].describe()));
      else if (model.copy_drained(frames[i], port)) count++;
      else if (frames[i].admitted && frames[i].expect_ports[port] && frames[i].maybe_ports[port])
      begin
        void'(expect_drained(frames[i], port));
        settled++;
      end
    end
    env.note($sformatf("%s: %0d frames drained in the model's time, %0d settled at the end", label,
                       count, settled));
  endtask

  // Read WD_STATE of a port
  task wd_state(int port, output logic [15:0] state);
    logic [31:0] value;
    env.read_reg(krn_regs::port_status(port, WdState), value);
    state = value[15:0];
  endtask

  task wait_drain_state(int port, int prio, bit draining, longint limit, string label);
    longint start = env.cycle;
    logic [15:0] state;
    wd_state(port, state);
    while (state[prio] != draining) begin
      env.wait_cycles(64);
      wd_state(port, state);
      if (env.cycle - start > limit) begin
        env.error($sformatf(
                  "%s: WD_STATE of port %0d shows draining %0d for priority %0d after %0d cycles",
                  label,
                  port,
                  state[prio],
                  prio,
                  limit
                  ));
        return;
      end
    end
    env.note($sformatf("%s: priority %0d of port %0d %s at cycle %0d", label, prio, port,
                       draining ? "drains" : "restored", env.cycle));
  endtask

  // A peer that keeps sending XOFF for one priority until told to stop
  bit storm_running;

  task stuck_peer(int port, int prio, int unsigned quanta, int unsigned interval);
    storm_running = 1;
    while (storm_running) begin
      tests.pfc_to_block(port, 8'(1 << prio), quanta);
      env.wait_cycles(interval);
    end
  endtask

  // Every counter of every port against the model
  task check_all_counters();
    env.check_counters();
    for (int p = 0; p < NumPorts; p++) begin
      longint sum = 0;
      longint value;
      env.expect_counter(p, CntRxBytes, "RX_BYTES", env.counters.rx_bytes[p]);
      env.expect_counter(p, CntEcnMark, "ECN_MARK", model.wred.marks_sure[p],
                         model.wred.marks_sure[p] + model.wred.marks_maybe[p]);
      env.expect_counter(p, CntDropWred, "DROP_WRED", model.count_drop[p][DropWred],
                         model.count_drop[p][DropWred] + model.count_drop_maybe[p][DropWred]);
      env.expect_counter(p, CntDropRepl, "DROP_REPL", model.count_drop[p][DropRepl],
                         model.count_drop[p][DropRepl] + model.count_drop_maybe[p][DropRepl]);
      env.expect_counter(p, CntWdDrop, "WD_DROP", env.counters.wd_drop[p],
                         env.counters.wd_drop[p] + env.counters.wd_drop_maybe[p]);
      for (int r = 0; r < 8; r++) begin
        env.expect_counter(p, CntWdFire + r, $sformatf("WD_FIRE[%0d]", r),
                           env.counters.wd_fire_low[p][r], env.counters.wd_fire_high[p][r]);
        env.expect_counter(p, CntWdStorm + r, $sformatf("WD_STORM[%0d]", r),
                           env.counters.wd_storm_low[p][r], env.counters.wd_storm_high[p][r]);
      end
      for (int q = 0; q < krn_pkg::NumQueues; q++) begin
        expect_queue_counter(p, QCntTxFrames, q, "Q_TX_FRAMES", env.counters.q_tx_frames[p][q]);
        expect_queue_counter(p, QCntTxBytes, q, "Q_TX_BYTES", env.counters.q_tx_bytes[p][q]);
        expect_queue_counter(p, QCntEcnMark, q, "Q_ECN_MARK", model.wred.queue_marks_sure[p][q],
                             model.wred.queue_marks_sure[p][q] + model.wred.queue_marks_maybe[p][q]);
        expect_queue_counter(p, QCntWredDrop, q, "Q_WRED_DROP", model.wred.queue_drops_sure[p][q],
                             model.wred.queue_drops_sure[p][q] + model.wred.queue_drops_maybe[p][q]);
        expect_queue_counter(p, QCntPfcDrop, q, "Q_PFC_DROP", env.counters.q_pfc_drop[p][q],
                             env.counters.q_pfc_drop[p][q] + env.counters.q_pfc_drop_maybe[p][q]);
        expect_queue_counter(p, QCntWdDrop, q, "Q_WD_DROP", env.counters.q_wd_drop[p][q],
                             env.counters.q_wd_drop[p][q] + env.counters.q_wd_drop_maybe[p][q]);
        read_counter_at(queue_counter(p, QCntTxFrames, q), value);
        sum += value;
      end
      env.read_counter(p, krn_regs::CntTxFrames, value);
      if (sum != value)
        env.error($sformatf("port %0d: Q_TX_FRAMES add up to %0d, TX_FRAMES is %0d", p, sum, value));
    end
  endtask

  task expect_queue_counter(int port, int unsigned kind, int queue, string label, longint low,
                            longint high = -1);
    longint value;
    if (high < 0) high = low;
    read_counter_at(queue_counter(port, kind, queue), value);
    if (value < low || value > high)
      env.error($sformatf(
                "port %0d %s[%0d] is %0d, model %0d..%0d", port, label, queue, value, low, high));
  endtask

  task finish(longint limit = 200000);
    foreach (wd_models[i])
      env.note($sformatf(
               "port %0d priority %0d: %0d fires, %0d copies drained in the model's time, %0d left uncertain",
               wd_models[i].port,
               wd_models[i].prio,
               wd_models[i].fires,
               wd_models[i].drained_sure,
               wd_models[i].drained_maybe
               ));
    env.drain(limit);
    check_all_counters();
    env.check_empty();
  endtask

  // Lossless priority 3 in group 0 on every port
  function void lossless_prio3(int unsigned shared_limit, int unsigned headroom);
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[3] = 3'd0;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.shared_limit[0] = 20'(shared_limit);
      model.port_cfg[p].live.headroom[0] = 20'(headroom);
      model.port_cfg[p].live.hysteresis[0] = 20'd16;
      model.port_cfg[p].live.quanta_inc = model.quanta_inc_value(25.0);
    end
  endfunction

  // Ports that make no progress on the loop for a number of cycles
  task loop_progress(krn_loop_link loop, longint cycles, output int unsigned moved);
    int unsigned count_before = loop.forwarded + loop.finished;
    env.wait_cycles(int'(cycles));
    moved = loop.forwarded + loop.finished - count_before;
  endtask

  // Cyclic buffer dependency through four looped links: held without the
  // watchdog, broken by it, then new traffic around the loop
  task wd_deadlock();
    int loop_ports[$];
    krn_loop_link loop;
    int unsigned moved;
    int unsigned drained[krn_pkg::MaxCopies];
    int unsigned settled[krn_pkg::MaxCopies];
    longint drops;
    logic [31:0] value;
    int unsigned first;
    for (int p = 0; p < NumPorts; p++) loop_ports.push_back(p);
    tests.start(25.0, 0);
    env.max_cycles = 1500000;
    lossless_prio3(40, tests.budget_headroom(25.0));
    env.configure();
    for (int p = 0; p < NumPorts; p++) begin
      set_watchdog(p, 0, 8, 40);
      void'(add_wd_model(p, 3));
    end
    env.keep_tx_log = 1;
    loop = new(env, loop_ports, 3);
    fork
      loop.run();
      watch_watchdogs();
    join_none

    // fill the loop until every hop holds
    env.note("40 frames of 1,024 B into every port, 50 hops each, watchdog off");
    for (int n = 0; n < 40; n++)
      for (int p = 0; p < NumPorts; p++)
        void'(loop.make(tests.frame_of(p, (p + 1) % NumPorts, 3, 1024), p, 50));
    env.wait_cycles(40000);
    loop_progress(loop, 20000, moved);
    env.note($sformatf("loop moved %0d frames in 20,000 cycles, %0d in flight", moved,
                       loop.in_flight()));
    if (moved != 0) env.error($sformatf("the loop did not hold: %0d frames moved", moved));
    for (int p = 0; p < NumPorts; p++) begin
      env.read_reg(krn_regs::port_status(p, krn_regs::PfcState), value);
      env.note($sformatf("port %0d PFC_STATE %h, model XOFF %0d", p, value, model.xoff[p][0]));
      if (!value[3]) env.error($sformatf("port %0d: priority 3 not paused in the held loop", p));
      env.read_counter(p, krn_regs::CntDropPfc, drops);
      if (drops != 0) env.error($sformatf("port %0d: %0d PFC drops in the held loop", p, drops));
    end

    // the watchdog breaks the loop, and the watchdog models drain the frames
    // waiting at each port from the fire on
    env.note("watchdog on for every port");
    for (int p = 0; p < NumPorts; p++) enable_watchdog(p, 1);
    for (int p = 0; p < NumPorts; p++) wait_drain_state(p, 3, 1, 20000, "deadlock");
    for (int p = 0; p < NumPorts; p++) wait_drain_state(p, 3, 0, 200000, "deadlock");
    env.wait_cycles(5000);

    // copies whose drain the model left open near the restore are settled by
    // whether they left
    foreach (drained[p]) begin
      drained[p] = 0;
      settled[p] = 0;
    end
    foreach (loop.all_frames[i]) begin
      krn_frame frame = loop.all_frames[i];
      int e = 0;
      while (e < NumPorts - 1 && !frame.dest[e]) e++;
      if (model.copy_drained(frame, e)) drained[e]++;
      else if (frame.rx_end_cycle != 0 && frame.admitted && !frame.sent_ports[e] &&
               frame.maybe_ports[e]) begin
        void'(expect_drained(frame, e));
        settled[e]++;
      end
    end
    for (int p = 0; p < NumPorts; p++)
      env.note($sformatf("port %0d: %0d loop frames drained, %0d uncertain ones settled as drained",
                         p, drained[p], settled[p]));

    // traffic resumes around the loop in order
    env.note("3 frames into every port, 6 hops each, watchdog on");
    first = loop.all_frames.size();
    for (int n = 0; n < 3; n++)
      for (int p = 0; p < NumPorts; p++)
        void'(loop.make(tests.frame_of(p, (p + 1) % NumPorts, 3, 64 + $urandom % 600), p, 6));
    while (loop.in_flight(first) != 0 && env.cycle < env.max_cycles - 100000) env.wait_cycles(500);
    loop.running = 0;
    wd_watching = 0;
    finish(200000);
    for (int p = 0; p < NumPorts; p++) begin
      env.read_counter(p, krn_regs::CntDropPfc, drops);
      if (drops != 0) env.error($sformatf("port %0d: %0d PFC drops in the loop", p, drops));
      env.read_counter(p, CntWdFire + 3, drops);
      env.note($sformatf("port %0d: WD_FIRE[3] %0d, model %0d..%0d", p, drops,
                         env.counters.wd_fire_low[p][3], env.counters.wd_fire_high[p][3]));
      if (drops == 0) env.error($sformatf("port %0d: the watchdog never fired", p));
    end
  endtask

  // A peer stuck sending XOFF for priority 3 of port 1: storm, drain, restore,
  // while priority 0 keeps the line
  task wd_storm();
    krn_feed stuck;
    krn_feed other;
    krn_wd_model wd;
    logic [31:0] value;
    logic [15:0] state;
    longint start_bytes;
    longint start_cycle;
    real alone;
    real share;
    real bound;
    longint drained_beats;
    real line = krn_shaper_model::gbps_to_bytes(25.0);
    tests.start(25.0, 0);
    env.max_cycles = 1500000;
    env.write_reg(krn_regs::IrqEnable, 32'hC);

    // measure priority 0 alone first, so that the share during the drain is
    // compared with what the stream can fill
    other = add_feed(2, 1, 0, 64, 1518, 96);
    fork
      run_feeds();
    join_none
    env.wait_cycles(3000);
    start_bytes = env.tx[1].wire_bytes;
    start_cycle = env.cycle;
    env.wait_cycles(20000);
    alone = real'(env.tx[1].wire_bytes - start_bytes) / real'(env.cycle - start_cycle) / line;
    $display("measure: top-%s port 1 line share of priority 0 alone %0.2f%%", name, alone * 100.0);
    if (alone < 0.98) env.error("priority 0 alone fills less than 98% of the line");

    set_watchdog(1, 1, 4, 40, 16, 128);
    wd = add_wd_model(1, 3);
    wd.start_storm_windows(env.cycle);
    fork
      stuck_peer(1, 3, 2000, 4000);
      watch_watchdogs();
    join_none
    env.wait_cycles(500);

    // priority 3 trickles in behind the stuck pause beside priority 0
    stuck = add_feed(0, 1, 3, 200, 1200, 0);
    stuck.interval = 300;
    env.wait_cycles(2000);
    wait_drain_state(1, 3, 1, 20000, "storm");
    env.wait_cycles(5000);
    start_bytes = env.tx[1].wire_bytes;
    start_cycle = env.cycle;
    env.wait_cycles(30000);
    share = real'(env.tx[1].wire_bytes - start_bytes) / real'(env.cycle - start_cycle) / line;

    // hold priority 0 to 99% of its rate alone while drained frames arrive
    drained_beats = 0;
    foreach (stuck.frames[i])
    if (model.copy_drained(stuck.frames[i], 1) && stuck.frames[i].rx_end_cycle >= start_cycle &&
        stuck.frames[i].rx_end_cycle < env.cycle)
      drained_beats += (stuck.frames[i].length() + DataBits / 8 - 1) / (DataBits / 8);
    bound = 0.99 * alone;
    $display(
        "target: top-%s port 1 line share of priority 0 while priority 3 drains %0.2f%%, %0d beats drained in %0d cycles (goal %0.2f%%, 99%% of %0.2f%% alone)",
        name, share * 100.0, drained_beats, env.cycle - start_cycle, bound * 100.0, alone * 100.0);
    if (drained_beats == 0) env.error("nothing of priority 3 drained while the share was measured");
    if (share < bound)
      env.error($sformatf("priority 0 got %0.2f%% of the line during the drain, below %0.2f%%",
                          share * 100.0, bound * 100.0));

    // state, events and the interrupt during the storm
    wd_state(1, state);
    if (state != 16'h0808) env.error($sformatf("WD_STATE of port 1 is %h during the storm", state));
    env.read_reg(krn_regs::port_status(1, WdEvents), value);
    if (value[15:0] != 16'h0808) env.error($sformatf("WD_EVENTS of port 1 is %h during the storm", value[15:0]));
    env.read_reg(krn_regs::IrqStatus, value);
    if (value[3:2] != 2'b11 || !env.vif.irq)
      env.error($sformatf("IRQ_STATUS %h and irq %0d during the storm", value, env.vif.irq));

    // the peer goes quiet, the pause runs out, the priority is restored
    stuck.active = 0;
    env.wait_cycles(3000);
    storm_running = 0;
    wait_drain_state(1, 3, 0, 60000, "storm");

    // the pause outlasts the restore, and the storm ends with the first quiet window
    env.wait_cycles(16 * 256 * 3 + 4000);
    settle_drained(stuck.frames, 1, "priority 3 behind the stuck peer");
    wd_state(1, state);
    if (state != 0) env.error($sformatf("WD_STATE of port 1 is %h after the storm", state));
    env.write_reg(krn_regs::port_status(1, WdEvents), 32'hFFFF);
    env.read_reg(krn_regs::port_status(1, WdEvents), value);
    if (value[15:0] != 0) env.error($sformatf("WD_EVENTS of port 1 is %h after a clearing write", value));
    env.write_reg(krn_regs::IrqStatus, 32'hC);
    env.read_reg(krn_regs::IrqStatus, value);
    if (value[3:2] != 0 || env.vif.irq)
      env.error($sformatf("IRQ_STATUS %h and irq %0d after clearing", value, env.vif.irq));

    // priority 3 flows again
    env.note("priority 3 after the restore");
    repeat (20) env.send(0, tests.frame_of(0, 1, 3, 64 + $urandom % 1400));
    other.active = 0;
    env.wait_cycles(20000);
    feeding = 0;
    wd_watching = 0;
    finish();
  endtask

  // The watchdog fires while the ingress group fills its headroom: the drain
  // frees the cells, the group leaves XOFF, no lossless frame is dropped
  task wd_headroom();
    logic [31:0] value;
    longint drops;
    int unsigned headroom = tests.budget_headroom(25.0);
    tests.start(25.0, 0);
    env.max_cycles = 1000000;
    lossless_prio3(80, headroom);
    env.configure();
    set_watchdog(1, 1, 40, 40);
    void'(add_wd_model(1, 3));
    fork
      stuck_peer(1, 3, 16'hFFFF, 20000);
      watch_watchdogs();
    join_none
    env.wait_cycles(500);

    // port 0 sends at line rate into the paused priority until the peer stops
    for (int n = 0; n < 120; n++) env.send(0, tests.frame_of(0, 1, 3, 1024));
    while (model.head_use[0][0] == 0 && env.cycle < 20000) env.wait_cycles(100);
    env.wait_cycles(3000);
    env.read_reg(krn_regs::port_status(0, krn_regs::HeadroomUse), value);
    env.note($sformatf("before the fire: HEADROOM_USE[0] of port 0 %0d cells, model %0d, XOFF %0d",
                       value, model.head_use[0][0], model.xoff[0][0]));
    if (value == 0) env.error("headroom of port 0 group 0 is empty before the fire");
    wait_drain_state(1, 3, 1, 20000, "headroom");
    env.wait_cycles(6000);
    env.read_reg(krn_regs::port_status(0, krn_regs::HeadroomUse), value);
    env.note($sformatf("during the drain: HEADROOM_USE[0] of port 0 %0d cells, model XOFF %0d",
                       value, model.xoff[0][0]));
    if (value != 0) env.error("headroom of port 0 group 0 not released by the drain");
    env.read_reg(krn_regs::port_status(0, krn_regs::PfcState), value);
    if (value[8]) env.error("group 0 of port 0 still XOFF during the drain");
    storm_running = 0;
    tests.pfc_to_block(1, 8'h08, 0);
    wait_drain_state(1, 3, 0, 40 * 256 + 30000, "headroom");
    while (!env.senders_idle()) env.wait_cycles(100);
    env.wait_cycles(3000);
    wd_watching = 0;
    settle_drained_all(1, 3);
    finish();
    env.read_counter(0, krn_regs::CntDropPfc, drops);
    if (drops != 0) env.error($sformatf("%0d lossless frames dropped", drops));
  endtask

  // Every copy for a port and queue that has not left and whose drain the
  // model left open is taken as drained
  task settle_drained_all(int port, int queue);
    int unsigned count = 0;
    for (int i = 0; i < NumPorts; i++)
    for (int k = model.expect_q[port][i][queue].size() - 1; k >= 0; k--) begin
      krn_frame frame = model.expect_q[port][i][queue][k];
      if (frame.maybe_ports[port] && !frame.sent_ports[port]) begin
        void'(expect_drained(frame, port));
        count++;
      end
    end
    env.note($sformatf("port %0d queue %0d: %0d uncertain frames settled as drained", port, queue,
                       count));
  endtask

  // Lossless priority 0 of ports 0 and 3 shares egress port 1 with priority
  // 3, which a stuck peer pauses. The static limit of each group is below two
  // long frames, so both groups cross XOFF and XON many times, first with
  // priority 3 empty and then while its frames are drained beside them.
  task wd_drain_lossless();
    int lossless_ports[2] = '{0, 3};
    int unsigned headroom = tests.budget_headroom(25.0);
    int unsigned quiet_phase = 30000;
    int unsigned phase = 60000;
    int unsigned least_turns = 10;
    int unsigned interval = 3000;
    logic [15:0] state;
    krn_feed drained;
    krn_feed senders[2];
    longint drops;
    if ($value$plusargs("QUIET=%d", quiet_phase));
    if ($value$plusargs("CYCLES=%d", phase));
    if ($value$plusargs("INTERVAL=%d", interval));
    tests.start(25.0, 0);
    env.max_cycles = 120000 + 2 * (quiet_phase + phase);
    env.scoreboard.pfc_exact = 1;
    foreach (lossless_ports[i]) begin
      int p = lossless_ports[i];
      model.port_cfg[p].live.prio_group[0] = 3'd0;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.shared_limit[0] = 20'd40;
      model.port_cfg[p].live.headroom[0] = 20'(headroom);
      model.port_cfg[p].live.hysteresis[0] = 20'd8;
      model.port_cfg[p].live.refresh = 16'h1000;
    end
    env.configure();
    set_watchdog(1, 1, 4, 40);
    void'(add_wd_model(1, 3));
    fork
      stuck_peer(1, 3, 2000, 4000);
      watch_watchdogs();
      run_feeds();
    join_none
    env.wait_cycles(500);

    // keep both lossless senders backlogged at their peers
    env.note($sformatf("lossless priority 0 from ports 0 and 3 to port 1, shared limit 40 cells, hysteresis 8, %0d cycles with priority 3 paused and empty",
                       quiet_phase));
    foreach (lossless_ports[i]) senders[i] = add_feed(lossless_ports[i], 1, 0, 256, 1518, 1 << 30);
    env.wait_cycles(quiet_phase);

    // With priority 3 empty no drain can be pending, so no cell counts as
    // read ahead and only the band of the charge and free times is left.
    report_turns(lossless_ports, "with priority 3 empty", least_turns);
    if (early_cycles != 0)
      env.error($sformatf("cells counted as read ahead of the wire in %0d cycles with priority 3 empty",
                          early_cycles));
    wd_state(1, state);
    if (state != 0) env.error($sformatf("WD_STATE of port 1 is %04h with priority 3 empty", state));

    // start the drain with frames of priority 3 behind the stuck pause
    env.note($sformatf("priority 3 from port 2 to port 1 every %0d cycles behind a stuck peer",
                       interval));
    drained = add_feed(2, 1, 3, 64, 700, 0);
    drained.interval = interval;
    wait_drain_state(1, 3, 1, 20000, "lossless");
    env.note($sformatf("lossless priority 0 beside the drain for %0d cycles", phase));
    env.wait_cycles(phase);
    foreach (senders[i]) senders[i].active = 0;
    drained.active = 0;
    while (!env.senders_idle()) env.wait_cycles(100);
    env.wait_cycles(3000);
    $display("measure: top-%s cells possibly freed ahead of the wire in %0d cycles, at most %0d at once",
             name, early_cycles, early_peak);
    if (early_cycles == 0)
      env.error("no cell of a lossless group was read ahead of the wire beside a drain");
    report_turns(lossless_ports, "beside the drain", least_turns);

    // the peer goes quiet and the priority is restored
    storm_running = 0;
    wait_drain_state(1, 3, 0, 40 * 256 + 30000, "lossless");
    env.wait_cycles(2000);
    settle_drained(drained.frames, 1, "priority 3 beside the lossless groups");
    feeding = 0;
    wd_watching = 0;
    finish();
    foreach (lossless_ports[i]) begin
      env.read_counter(lossless_ports[i], krn_regs::CntDropPfc, drops);
      if (drops != 0)
        env.error($sformatf("port %0d: %0d lossless frames dropped", lossless_ports[i], drops));
    end
  endtask

  // PFC transitions of group 0 since the previous report, those whose state
  // the model held itself and those it accepted only inside a band
  int unsigned turns_sure_seen [krn_pkg::MaxCopies];
  int unsigned turns_open_seen [krn_pkg::MaxCopies];
  int unsigned turns_early_seen[krn_pkg::MaxCopies];
  int unsigned xoff_steps_seen [krn_pkg::MaxCopies];

  function void report_turns(int ports[2], string label, int unsigned least_turns);
    foreach (ports[i]) begin
      int p = ports[i];
      int unsigned sure = model.pfc_turns_sure[p][0] - turns_sure_seen[p];
      int unsigned open = model.pfc_turns_open[p][0] - turns_open_seen[p];
      int unsigned early = model.pfc_turns_early[p][0] - turns_early_seen[p];
      int unsigned steps = model.xoff_log[p][0].size() - xoff_steps_seen[p];
      $display("measure: top-%s port %0d group 0 %s: %0d PFC transitions, %0d certain, %0d accepted either way (%0d of them with cells read ahead of the wire), %0d model XOFF changes",
               name, p, label, sure + open, sure, open, early, steps);
      if (sure + open < least_turns)
        env.error($sformatf("port %0d: group 0 crossed its thresholds %0d times %s, fewer than %0d",
                            p, sure + open, label, least_turns));
      turns_sure_seen[p] = model.pfc_turns_sure[p][0];
      turns_open_seen[p] = model.pfc_turns_open[p][0];
      turns_early_seen[p] = model.pfc_turns_early[p][0];
      xoff_steps_seen[p] = model.xoff_log[p][0].size();
    end
  endfunction

  // Jumbo frames held at four paused ports are drained on all four at once
  // while every ingress port streams bad jumbo frames, which it discards at
  // their ends. Port p is offered banks (p + t) mod 8 and (p + t + 4) mod 8
  // in cycle t, and at one beat a cycle the writer puts every cell after the
  // second in a cycle 4 apart from the last. The start cycle of each port's
  // frames therefore picks one bank pair for them. Ingress ports 0 and 1
  // share one pair, ports 2 and 3 another, so that each pair holds the cells
  // of two drains and takes the discards of two ingress ports.
  task release_congest(int unsigned pairs = 2, int unsigned frames = 8);
    int unsigned count = frames;
    int unsigned bad_count = 6;
    int unsigned wire_len = 9216;
    int unsigned restore = 120;
    int unsigned cells;
    krn_feed stream;
    krn_frame held[NumPorts][$];
    krn_frame bad[NumPorts][$];
    longint under_start[NumPorts];
    longint under_mid[NumPorts];
    longint under_end[NumPorts];
    longint pair_waits[2];
    int unsigned frames_start[NumPorts];
    longint start_bytes;
    longint start_cycle;
    real alone;
    real after;
    real line = krn_shaper_model::gbps_to_bytes(25.0);
    longint waits = 0;
    logic [31:0] value;
    if ($value$plusargs("FRAMES=%d", count));
    if ($value$plusargs("BAD=%d", bad_count));
    pair_count = pairs;
    if ($value$plusargs("PAIRS=%d", pair_count));
    tests.start(25.0, 0);
    env.max_cycles = 600000;
    cells = (wire_len - 4 + 63) / 64;
    bank_phase = -1;
    start_delay = -1;

    // measure priority 0 alone on port 1
    stream = add_feed(3, 1, 0, 64, 1518, 96);
    fork
      run_feeds();
    join_none
    env.wait_cycles(3000);
    start_bytes = env.tx[1].wire_bytes;
    start_cycle = env.cycle;
    env.wait_cycles(20000);
    alone = real'(env.tx[1].wire_bytes - start_bytes) / real'(env.cycle - start_cycle) / line;
    $display("measure: top-%s port 1 line share of priority 0 before the congestion %0.2f%%", name,
             alone * 100.0);
    stream.active = 0;
    while (!env.senders_idle()) env.wait_cycles(100);
    env.wait_cycles(2000);

    // hold the jumbo frames at four paused ports with the watchdog off
    for (int p = 0; p < NumPorts; p++) begin
      set_watchdog(p, 0, 1, restore);
      void'(add_wd_model(p, 3));
    end
    for (int p = 0; p < NumPorts; p++)
      fork
        automatic int port = p;
        stuck_peer(port, 3, 16'hFFFF, 8000);
      join_none
    fork
      watch_watchdogs();
    join_none
    env.wait_cycles(500);

    // write the held frames one port at a time, one beat a cycle
    env.note($sformatf("%0d frames of %0d B on priority 3 into every paused port, one port at a time",
                       count, wire_len));
    for (int p = 0; p < NumPorts; p++) env.rx[p].gbps = 100.0;
    for (int p = 0; p < NumPorts; p++) begin
      int egress = (p + 1) % NumPorts;
      repeat (count) held[egress].push_back(tests.frame_of(p, egress, 3, wire_len));
      send_in_phase(p, held[egress]);
      while (held[egress][count-1].rx_end_cycle == 0) env.wait_cycles(10);
    end
    env.wait_cycles(2000);
    for (int p = 0; p < NumPorts; p++) begin
      env.read_reg(krn_regs::port_status(p, krn_regs::QueueDepth + 4 * 3), value);
      if (value != count * cells)
        env.error($sformatf("port %0d: QUEUE_DEPTH[3] is %0d with the frames held, expected %0d",
                            p, value, count * cells));
    end
    read_underruns(under_start);
    foreach (under_start[p])
      if (under_start[p] != 0)
        env.error($sformatf("port %0d: UNDERRUN is %0d before the congestion", p, under_start[p]));

    // stream bad frames into every port, then let every port drain
    env.note($sformatf("%0d bad multicast frames of %0d B back to back into every port, then the watchdog on every port",
                       bad_count, wire_len));
    for (int p = 0; p < NumPorts; p++) frames_start[p] = env.tx[p].frames;
    for (int p = 0; p < NumPorts; p++) begin
      repeat (bad_count) begin
        krn_frame frame = traffic.make(p, 16'((1 << ((p + 2) % NumPorts)) | (1 << ((p + 3) % NumPorts))),
                                       wire_len, 0, 0);
        frame.bad = 1;
        bad[p].push_back(frame);
      end
      send_in_phase(p, bad[p]);
    end
    env.wait_cycles(300);
    start_cycle = env.cycle;
    for (int p = 0; p < NumPorts; p++) enable_watchdog(p, 1);
    fork
      watch_free_cells(256);
    join_none
    wait_wd_drops(count, 100000);
    while (!env.senders_idle()) env.wait_cycles(100);
    free_watching = 0;
    $display("measure: top-%s cells freed per cycle while the frames drained: at most %0.2f over %0d cycles, %0.2f on average over %0d cycles",
             name, free_peak, 256, real'(free_total) / real'(env.cycle - start_cycle),
             env.cycle - start_cycle);
    check_cell_phases(held, "held");
    check_cell_phases(bad, "bad");
    for (int p = 0; p < NumPorts; p++) env.rx[p].gbps = 25.0;
    env.wait_cycles(1000);

    // no frame was sent, so every rise is a wait for release room
    read_underruns(under_mid);
    foreach (pair_waits[i]) pair_waits[i] = 0;
    for (int p = 0; p < NumPorts; p++) begin
      longint rise = under_mid[p] - under_start[p];
      int ingress = (p + NumPorts - 1) % NumPorts;
      if (env.tx[p].frames != frames_start[p])
        env.error($sformatf("port %0d: %0d frames sent while the frames drained", p,
                            env.tx[p].frames - frames_start[p]));
      waits += rise;
      pair_waits[bank_pair(ingress)] += rise;
      $display("measure: top-%s port %0d UNDERRUN rose by %0d while the frames drained, bound %0d (drained frames after the first)",
               name, p, rise, count - 1);
      if (rise > count - 1)
        env.error($sformatf("port %0d: UNDERRUN rose by %0d, more than the %0d drained frames after the first",
                            p, rise, count - 1));
      env.underrun_most[p] = under_start[p] + count - 1;
    end
    for (int i = 0; i < pair_count; i++) begin
      $display("measure: top-%s bank pair %0d: %0d waits for release room (at least 1)", name, i,
               pair_waits[i]);
      if (pair_waits[i] < 1)
        env.error($sformatf("no port draining from bank pair %0d waited for release room", i));
    end
    $display("target: top-%s %0d waits for release room counted in UNDERRUN while the frames drained, at least 1 per bank pair and at most %0d",
             name, waits, NumPorts * (count - 1));

    // the peers go quiet, the priority is restored and the line recovers
    storm_running = 0;
    for (int p = 0; p < NumPorts; p++) tests.pfc_to_block(p, 8'h08, 0);
    for (int p = 0; p < NumPorts; p++)
      wait_drain_state(p, 3, 0, restore * 256 + 30000, "congestion");
    for (int p = 0; p < NumPorts; p++) settle_drained(held[p], p, $sformatf("frames held at port %0d", p));
    stream.active = 1;
    env.wait_cycles(3000);
    start_bytes = env.tx[1].wire_bytes;
    start_cycle = env.cycle;
    env.wait_cycles(20000);
    after = real'(env.tx[1].wire_bytes - start_bytes) / real'(env.cycle - start_cycle) / line;
    $display("measure: top-%s port 1 line share of priority 0 after the congestion %0.2f%% (goal %0.2f%%, 99%% of %0.2f%% before)",
             name, after * 100.0, 99.0 * alone, alone * 100.0);
    if (after < 0.99 * alone)
      env.error($sformatf("port 1 carries %0.2f%% of the line after the congestion, below %0.2f%%",
                          after * 100.0, 99.0 * alone));

    // frames of priority 3 leave again
    env.note("priority 3 after the restore");
    for (int p = 0; p < NumPorts; p++)
      repeat (5) env.send(p, tests.frame_of(p, (p + 1) % NumPorts, 3, 64 + $urandom % 1400));
    stream.active = 0;
    env.wait_cycles(10000);
    read_underruns(under_end);
    foreach (under_end[p])
      if (under_end[p] != under_mid[p])
        env.error($sformatf("port %0d: UNDERRUN rose from %0d to %0d after the congestion", p,
                            under_mid[p], under_end[p]));
    feeding = 0;
    wd_watching = 0;
    finish();
  endtask

  // The first ingress ports stream bad jumbo frames into one bank pair and
  // then good lossless jumbo frames, while four drains read their cells from
  // the same pair, so the discards wait behind the drains' releases in the two
  // release units of the pair. No good frame may be cut, because cells are
  // free all along. Three discarding ports is the bound of the specification
  // in the small build, and all four go past it.
  task release_record_lossless(int unsigned senders);
    int unsigned count = 5;
    int unsigned bad_count = 6;
    int unsigned good_count = 2;
    int unsigned wire_len = 9216;
    int unsigned restore = 120;
    int unsigned headroom = tests.budget_headroom(25.0);
    krn_frame held[NumPorts][$];
    krn_frame burst[NumPorts][$];
    krn_frame good[NumPorts][$];
    logic [31:0] value;
    longint discards;
    longint lost = 0;
    longint under_start[NumPorts];
    int peak = 0;
    int waiting = 0;
    longint held_back = 0;
    if ($value$plusargs("FRAMES=%d", count));
    if ($value$plusargs("BAD=%d", bad_count));
    if ($value$plusargs("GOOD=%d", good_count));
    pair_count = 1;
    tests.start(25.0, 0);
    env.max_cycles = 600000;
    bank_phase = -1;
    start_delay = -1;

    // make priority 0 lossless with room for every good frame
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[0] = 3'd0;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.shared_limit[0] = 20'd2000;
      model.port_cfg[p].live.headroom[0] = 20'(headroom);
      model.port_cfg[p].live.hysteresis[0] = 20'd16;
      model.port_cfg[p].live.quanta_inc = model.quanta_inc_value(25.0);
    end
    env.configure();

    // hold the jumbo frames at four paused ports with the watchdog off
    for (int p = 0; p < NumPorts; p++) begin
      set_watchdog(p, 0, 1, restore);
      void'(add_wd_model(p, 3));
    end
    for (int p = 0; p < NumPorts; p++)
      fork
        automatic int port = p;
        stuck_peer(port, 3, 16'hFFFF, 8000);
      join_none
    fork
      watch_watchdogs();
    join_none
    env.wait_cycles(500);

    // write the held frames one port at a time, one beat a cycle
    env.note($sformatf("%0d frames of %0d B on priority 3 into every paused port, all in bank pair 0",
                       count, wire_len));
    for (int p = 0; p < NumPorts; p++) env.rx[p].gbps = 100.0;
    for (int p = 0; p < NumPorts; p++) begin
      int egress = (p + 1) % NumPorts;
      repeat (count) held[egress].push_back(tests.frame_of(p, egress, 3, wire_len));
      send_in_phase(p, held[egress]);
      while (held[egress][count-1].rx_end_cycle == 0) env.wait_cycles(10);
    end
    env.wait_cycles(2000);
    read_underruns(under_start);

    // stream bad frames and then good lossless frames into the first ports, and drain
    env.note($sformatf("%0d bad and then %0d good lossless frames of %0d B back to back into ports 0 to %0d, then the watchdog on every port",
                       bad_count, good_count, wire_len, senders - 1));
    krn_tb_pkg::probe_clear = 1;
    for (int p = 0; p < int'(senders); p++) begin
      repeat (bad_count) begin
        krn_frame frame = traffic.make(p, 16'((1 << ((p + 2) % NumPorts)) | (1 << ((p + 3) % NumPorts))),
                                       wire_len, 0, 0);
        frame.bad = 1;
        burst[p].push_back(frame);
      end
      repeat (good_count) begin
        krn_frame frame = tests.frame_of(p, (p + 2) % NumPorts, 0, wire_len);
        burst[p].push_back(frame);
        good[p].push_back(frame);
      end
      send_in_phase(p, burst[p]);
    end
    env.wait_cycles(300);
    for (int p = 0; p < NumPorts; p++) enable_watchdog(p, 1);
    wait_wd_drops(count, 100000);
    while (!env.senders_idle()) env.wait_cycles(100);
    env.wait_cycles(1000);
    check_cell_phases(held, "held");
    check_cell_phases(burst, "streamed");

    // report the record stores and the release units of the pair
    for (int p = 0; p < NumPorts; p++) begin
      $display("measure: top-%s port %0d record store peak %0d of 256 cells, %0d cycles full",
               name, p, krn_tb_pkg::record_probe[p].peak, krn_tb_pkg::record_probe[p].full_cycles);
      if (krn_tb_pkg::record_probe[p].peak > peak) peak = krn_tb_pkg::record_probe[p].peak;
    end
    for (int b = 0; b < krn_pkg::KrnCfgBuild.num_banks; b++) begin
      $display("measure: top-%s bank %0d: %0d writes, %0d discard releases, %0d other releases, %0d cycles with a discard held back, at most %0d ports' discards waiting at once",
               name, b, krn_tb_pkg::bank_probe[b].writes, krn_tb_pkg::bank_probe[b].discards,
               krn_tb_pkg::bank_probe[b].releases, krn_tb_pkg::bank_probe[b].held,
               krn_tb_pkg::bank_probe[b].most_waiting);
      if (krn_tb_pkg::bank_probe[b].most_waiting > waiting)
        waiting = krn_tb_pkg::bank_probe[b].most_waiting;
      held_back += krn_tb_pkg::bank_probe[b].held;
    end
    $display("target: top-%s highest record store level %0d of 256 cells, at most %0d ports' discards waiting at one bank, %0d ports discarding",
             name, peak, waiting, senders);
    if (waiting < 2 || held_back == 0)
      env.error($sformatf("the discards did not contend: at most %0d ports' discards at one bank, held back in %0d cycles",
                          waiting, held_back));

    // every bad frame is counted as bad and no frame is cut for room
    for (int p = 0; p < NumPorts; p++) begin
      int unsigned expected = (p < int'(senders)) ? bad_count : 0;
      env.read_counter(p, krn_regs::CntDiscBad, discards);
      if (discards != expected)
        env.error($sformatf("port %0d: DISC_BAD is %0d, expected %0d", p, discards, expected));
      env.read_counter(p, krn_regs::CntDiscAlloc, discards);
      lost += discards;
      if (discards != 0)
        env.error($sformatf("port %0d: %0d frames lost to DISC_ALLOC while cells were free", p,
                            discards));
    end
    env.read_reg(krn_regs::FreeCells, value);
    env.note($sformatf("%0d frames lost to DISC_ALLOC, FREE_CELLS %0d after the drains", lost, value));

    // A port may wait for release room once before every frame it starts after the first,
    // which the model does not predict
    for (int p = 0; p < NumPorts; p++)
      env.underrun_most[p] = under_start[p] + count - 1 + good_count;

    // the peers go quiet, the priority is restored and the good frames are checked at the end
    storm_running = 0;
    for (int p = 0; p < NumPorts; p++) tests.pfc_to_block(p, 8'h08, 0);
    for (int p = 0; p < NumPorts; p++)
      wait_drain_state(p, 3, 0, restore * 256 + 30000, "record");
    for (int p = 0; p < NumPorts; p++) settle_drained(held[p], p, $sformatf("frames held at port %0d", p));
    feeding = 0;
    wd_watching = 0;
    finish();
  endtask

  // Phase (first beat plus ingress port, modulo 4) of bank pair 0, the
  // cycles from a send to the first beat, and the pairs in use (+PAIRS=1
  // aims every port at pair 0)
  int bank_phase;
  int start_delay;
  int pair_count;

  function int bank_pair(int ingress);
    return (pair_count == 1 || ingress < NumPorts / 2) ? 0 : 1;
  endfunction

  // Phase of an ingress port's bank pair, which lies 2 from pair 0
  function int pair_phase(int ingress);
    return (bank_phase + 2 * bank_pair(ingress)) % 4;
  endfunction

  // Send frames back to back from an idle port, the first in its pair's phase
  task send_in_phase(int port, krn_frame frames[$]);
    longint sent;
    while (!env.rx[port].idle()) env.wait_cycles(1);
    if (start_delay >= 0)
      while ((env.cycle + start_delay + port) % 4 != pair_phase(port)) env.wait_cycles(1);
    sent = env.cycle;
    foreach (frames[i]) env.send(port, frames[i]);
    if (start_delay >= 0) return;

    // take the delay and the phase of pair 0 from the first frame
    while (frames[0].rx_start_cycle == 0) env.wait_cycles(1);
    start_delay = int'(frames[0].rx_start_cycle - sent);
    bank_phase = int'((frames[0].rx_start_cycle + port) % 4);
    env.note($sformatf("frames start %0d cycles after they are sent, bank pair 0 in phase %0d",
                       start_delay, bank_phase));
  endtask

  // Every cell after the second must complete 5 cycles before a write in its pair's phase
  function void check_cell_phases(krn_frame frames[NumPorts][$], string label);
    int unsigned aimed = 0;
    int unsigned missed = 0;
    foreach (frames[e, i]) begin
      krn_frame frame = frames[e][i];
      for (int k = 2; k < frame.rx_cell_cycles.size(); k++)
        if ((frame.rx_cell_cycles[k] + 5 + frame.ingress) % 4 == pair_phase(frame.ingress)) aimed++;
        else missed++;
    end
    $display("measure: top-%s %0d cells of the %s frames aimed at their bank pair, %0d missed", name,
             aimed, label, missed);
    if (missed != 0 || aimed == 0)
      env.error($sformatf("%0d cells of the %s frames completed outside their bank pair's phase",
                          missed, label));
  endfunction

  // Cells the buffer frees, sampled from FREE_CELLS
  bit     free_watching;
  real    free_peak;
  longint free_total;

  task watch_free_cells(int unsigned interval);
    logic [31:0] last_free;
    logic [31:0] value;
    longint start;
    free_watching = 1;
    free_peak = 0.0;
    free_total = 0;
    env.read_reg(krn_regs::FreeCells, last_free);
    start = env.cycle;
    while (free_watching) begin
      real rate;
      env.wait_cycles(int'(interval));
      env.read_reg(krn_regs::FreeCells, value);
      rate = real'(longint'(value) - longint'(last_free)) / real'(env.cycle - start);
      if (rate > free_peak) free_peak = rate;
      if (value > last_free) free_total += longint'(value) - longint'(last_free);
      last_free = value;
      start = env.cycle;
    end
  endtask

  task read_underruns(output longint values[NumPorts]);
    for (int p = 0; p < NumPorts; p++) env.read_counter(p, krn_regs::CntUnderrun, values[p]);
  endtask

  // Wait until WD_DROP of every port holds every held frame
  task wait_wd_drops(int unsigned count, longint limit);
    longint start = env.cycle;
    for (int p = 0; p < NumPorts; p++) begin
      longint drops = 0;
      while (drops < count) begin
        env.read_counter(p, CntWdDrop, drops);
        if (env.cycle - start > limit) begin
          env.error($sformatf("port %0d: WD_DROP is %0d of %0d after %0d cycles", p, drops, count,
                              limit));
          return;
        end
        if (drops < count) env.wait_cycles(64);
      end
    end
    env.note($sformatf("every held copy drained after %0d cycles", env.cycle - start));
  endtask

  // Multicast copies to a paused port hold their cells until sent or drained
  task mc_paused_port();
    krn_frame frames[$];
    logic [31:0] value;
    int unsigned cells = 0;
    tests.start(25.0, 0);
    for (int round = 0; round < 2; round++) begin
      bit drain = round == 1;
      frames.delete();
      cells = 0;
      env.note(drain ? "round 2: the paused copies are drained" :
                       "round 1: the paused copies leave after the pause");
      if (drain) begin
        set_watchdog(3, 1, 16, 16);
        void'(add_wd_model(3, 0));
        fork
          watch_watchdogs();
        join_none
      end
      tests.pfc_to_block(3, 8'h01, 16'hFFFF);
      env.wait_cycles(300);
      for (int n = 0; n < 12; n++) begin
        krn_frame frame = traffic.make(0, 16'b1110, 128 + 97 * n, 0, 0);
        frames.push_back(frame);
        env.send(0, frame);
        cells += (frame.length() + 63) / 64;
      end
      while (frames[11].rx_start_cycle == 0 || !(frames[11].sent_ports[1] && frames[11].sent_ports[2]))
        env.wait_cycles(100);
      env.wait_cycles(500);
      if (!drain) begin
        env.read_reg(krn_regs::FreeCells, value);
        env.note($sformatf("FREE_CELLS %0d with copies held for port 3, %0d cells expected held",
                           value, cells));
        if (value != Cfg.num_cells - cells)
          env.error($sformatf("FREE_CELLS is %0d while port 3 holds copies, expected %0d", value,
                              Cfg.num_cells - cells));
        env.read_reg(krn_regs::port_status(3, krn_regs::QueueDepth + 4 * 8), value);
        if (value != cells) env.error($sformatf("QUEUE_DEPTH[8] of port 3 is %0d, expected %0d",
                                                value, cells));
        tests.pfc_to_block(3, 8'h01, 0);
      end else begin
        wait_drain_state(3, 0, 1, 16 * 256 + 20000, "multicast");
        env.wait_cycles(2000);
        foreach (frames[i]) if (!frames[i].sent_ports[3]) void'(expect_drained(frames[i], 3));
        tests.pfc_to_block(3, 8'h01, 0);
        wait_drain_state(3, 0, 0, 16 * 256 + 20000, "multicast");
        wd_watching = 0;
      end
      env.drain(100000);
      env.read_reg(krn_regs::FreeCells, value);
      if (value != Cfg.num_cells)
        env.error($sformatf("FREE_CELLS is %0d after round %0d, expected %0d", value, round + 1,
                            Cfg.num_cells));
    end
    finish();
  endtask

  // Frames into one queue of one port from every other port, started in one cycle
  task synchronized(int egress, int prio, int rounds, int unsigned wire_len, bit ect, int tags,
                    ref krn_frame frames[$]);
    for (int n = 0; n < rounds; n++) begin
      while (!env.senders_idle()) env.wait_cycles(1);
      for (int p = 0; p < NumPorts; p++) begin
        krn_frame frame;
        if (p == egress) continue;
        frame = krn_frame_builder::build(wire_len, tags, prio, 4, 0, ect ? 2 : 0, 0, 0);
        frame.dest = 16'(1 << egress);
        frame.tc = 3'(prio);
        frames.push_back(frame);
        env.send(p, frame);
      end
    end
  endtask

  // Every counter, with events on one counter from several ports in one cycle
  task counters();
    krn_frame marked[$];
    krn_frame dropped[$];
    krn_frame lossless[$];
    krn_feed stuck;
    int unsigned headroom = 24;
    tests.start(25.0, 0);
    env.max_cycles = 1500000;
    lossless_prio3(16, headroom);
    env.configure();

    // WRED with both thresholds at zero on queue 5 of port 1 and multicast queue 10 of ports 1 and 2
    for (int p = 1; p <= 2; p++) begin
      int queues[$] = (p == 1) ? '{5, 10} : '{10};
      foreach (queues[i]) begin
        model.port_cfg[p].live.wred_en[queues[i]] = 1'b1;
        model.port_cfg[p].wred_min[queues[i]] = '0;
        model.port_cfg[p].wred_max[queues[i]] = '0;
        env.write_reg(krn_regs::port_setting(p, WredMin + 4 * queues[i]), 0);
        env.write_reg(krn_regs::port_setting(p, WredMax + 4 * queues[i]), 0);
      end
      env.write_reg(krn_regs::port_setting(p, WredEn), {19'd0, model.port_cfg[p].live.wred_en});
    end
    env.commit();
    model.wred.reload(model.port_cfg);

    // random traffic over every unicast queue, the CNP queue and multicast
    env.note("random unicast, CNP and multicast traffic");
    traffic.cnp_percent = 20;
    traffic.tc_set = 8'hD7;
    traffic.pcp_set = 8'hD7;
    traffic.unicast(15);
    traffic.cnp_percent = 0;
    for (int n = 0; n < 8; n++) env.send(n % NumPorts, traffic.make(n % NumPorts,
                                          16'hF & ~16'(1 << (n % NumPorts)), -1, n % 2, n % 2));
    env.drain(100000);

    // ECN-capable frames marked from three ports in the same cycles, then non-ECT frames dropped
    env.note("ECT frames into queue 5 of port 1 from three ports at once");
    synchronized(1, 5, 10, 200, 1, 1, marked);
    env.note("non-ECT frames into queue 5 of port 1 from three ports at once");
    synchronized(1, 5, 10, 200, 0, 1, dropped);
    begin
      krn_frame mc[$];
      for (int n = 0; n < 6; n++) begin
        krn_frame frame = krn_frame_builder::build(300, 1, 5, 4, 0, 1, 0, 0);
        frame.dest = 16'b0110;
        frame.tc = 3'd5;
        mc.push_back(frame);
        env.send(0, frame);
      end
    end
    env.drain(100000);

    // lossless frames dropped with full headroom from three ports at once
    env.note("lossless priority 3 into paused port 1 from peers that ignore PFC");
    tests.pfc_to_block(1, 8'h08, 16'hFFFF);
    env.wait_cycles(300);
    for (int p = 0; p < NumPorts; p++) env.rx[p].honour_pfc = 0;
    synchronized(1, 3, 12, 512, 0, 1, lossless);
    while (!env.senders_idle()) env.wait_cycles(10);
    env.wait_cycles(2000);
    for (int p = 0; p < NumPorts; p++) env.rx[p].honour_pfc = 1;
    tests.pfc_to_block(1, 8'h08, 0);
    env.drain(100000);

    // one watchdog fire and one storm on priority 6 of port 3
    env.note("stuck peer on priority 6 of port 3");
    set_watchdog(3, 1, 4, 24, 8, 128);
    begin
      krn_wd_model wd = add_wd_model(3, 6);
      wd.start_storm_windows(env.cycle);
    end
    fork
      stuck_peer(3, 6, 2000, 3000);
      watch_watchdogs();
      run_feeds();
    join_none
    env.wait_cycles(500);
    stuck = add_feed(0, 3, 6, 100, 900, 0);
    stuck.interval = 400;
    wait_drain_state(3, 6, 1, 20000, "counters");
    env.wait_cycles(8000);
    stuck.active = 0;
    env.wait_cycles(2000);
    storm_running = 0;
    wait_drain_state(3, 6, 0, 60000, "counters");
    env.wait_cycles(8 * 256 * 2 + 1000);
    settle_drained(stuck.frames, 3, "priority 6 behind the stuck peer");
    feeding = 0;
    wd_watching = 0;
    finish();
    require_queue_events();
  endtask

  // The per-queue counters of the test's targets moved in the model, so that
  // the comparison with the block cannot pass on zeros
  function void require_queue_events();
    struct {
      string label;
      int port;
      int queue;
      longint count;
    } events[$];
    events.push_back('{"Q_ECN_MARK", 1, 5, model.wred.queue_marks_sure[1][5]});
    events.push_back('{"Q_ECN_MARK", 1, 10, model.wred.queue_marks_sure[1][10]});
    events.push_back('{"Q_WRED_DROP", 1, 5, model.wred.queue_drops_sure[1][5]});
    events.push_back('{"Q_PFC_DROP", 1, 3, env.counters.q_pfc_drop[1][3]});
    events.push_back('{"Q_WD_DROP", 3, 6, env.counters.q_wd_drop[3][6]});
    events.push_back('{"Q_TX_BYTES", 2, 10, env.counters.q_tx_bytes[2][10]});
    for (int p = 0; p < NumPorts; p++)
      events.push_back('{"Q_TX_FRAMES", p, 12, env.counters.q_tx_frames[p][12]});
    foreach (events[i]) begin
      env.note($sformatf("model %s[%0d] of port %0d: %0d", events[i].label, events[i].queue,
                         events[i].port, events[i].count));
      if (events[i].count == 0)
        env.error($sformatf("%s[%0d] of port %0d never moved in the model", events[i].label,
                            events[i].queue, events[i].port));
    end
  endfunction
endclass

`include "krn_tests_review.svh"
`include "krn_tests_record.svh"
