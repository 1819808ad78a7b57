// Top-level ECN, WRED and CNP tests

`include "krn_dcqcn.svh"

typedef class krn_tests_sched;

// One point of a marking curve, held on one egress queue
class krn_curve_point;
  string       curve;
  int          egress;
  int          queue;
  int          depth;
  int unsigned samples;
  int unsigned wanted;
  krn_frame    sent          [$];
  krn_frame    in_flight     [$];
  bit          counting;
  bit          filled;
  longint      depth_sum;
  longint      depth_count;
  int          depth_low;
  int          depth_high;

  // QUEUE_DEPTH read during sampling, less the model depth around the read
  int          read_low;
  int          read_high;
  int unsigned reads;

  function new(string curve, int queue, int depth, int unsigned wanted);
    this.curve = curve;
    this.queue = queue;
    this.depth = depth;
    this.wanted = wanted;
    depth_low = 1 << 30;
    depth_high = -1;
    read_low = 1 << 30;
    read_high = -(1 << 30);
  endfunction
endclass

class krn_tests_ecn;
  krn_tests   tests;
  krn_env     env;
  krn_model   model;
  krn_traffic traffic;
  string      name;
  bit         reading;

  function new(krn_tests tests);
    this.tests = tests;
    env = tests.env;
    model = tests.model;
    traffic = tests.traffic;
    name = tests.name;
  endfunction

  task run();
    void'($value$plusargs("WRED_BEFORE=%d", model.wred.window_before));
    void'($value$plusargs("WRED_AFTER=%d", model.wred.window_after));
    case (name)
      "wred_curve": wred_curve();
      "ecn_edit": ecn_edit();
      "cnp_paused": cnp_paused();
      "wred_drop": wred_drop();
      "large_dcqcn", "dcqcn": dcqcn();
      default: begin
        krn_tests_sched next = new(tests);
        next.run();
      end
    endcase
  endtask

  // Registers of WRED, which the shared register list does not write
  task write_wred(int port);
    krn_port_regs_t cfg = model.port_cfg[port];
    env.write_reg(krn_regs::port_setting(port, 'h1C0), {19'd0, cfg.live.wred_en});
    for (int q = 0; q < krn_pkg::NumQueues; q++) begin
      env.write_reg(krn_regs::port_setting(port, 'h200 + 4 * q), {12'd0, cfg.wred_min[q]});
      env.write_reg(krn_regs::port_setting(port, 'h240 + 4 * q), {12'd0, cfg.wred_max[q]});
      env.write_reg(krn_regs::port_setting(port, 'h280 + 4 * q), {
                    11'd0, cfg.wred_shift[q], cfg.wred_mantissa[q]});
    end
  endtask

  // Commit with no frame in admission, so that the reloaded LFSRs match the model
  task commit_wred();
    for (int p = 0; p < NumPorts; p++) write_wred(p);
    env.commit();
    model.wred.reload(model.port_cfg);
    env.wait_cycles(64);
  endtask

  // Mantissa and shift of a curve rising by pmax between min and max.
  // Returns 0 when the slope cannot be held in 16 bits of mantissa.
  function bit set_curve(int port, int q, int min_depth, int max_depth, real pmax);
    int unsigned mantissa;
    int unsigned shift;
    bit fits = krn_wred_model::slope_for(pmax, max_depth - min_depth, mantissa, shift);
    model.port_cfg[port].live.wred_en[q] = 1'b1;
    model.port_cfg[port].wred_min[q] = 20'(min_depth);
    model.port_cfg[port].wred_max[q] = 20'(max_depth);
    model.port_cfg[port].wred_mantissa[q] = 16'(mantissa);
    model.port_cfg[port].wred_shift[q] = 5'(shift);
    return fits;
  endfunction

  // An ECN-capable RoCEv2 frame of one cell on traffic class tc
  function krn_frame sample_frame(int ingress, int egress, int tc, int ecn = 1);
    int tags = $urandom % 3;
    krn_frame frame = krn_frame_builder::build(64 + 2 * tags, tags, 0, 4, $urandom % 64, ecn, 1, 0);
    frame.dest = 16'(1 << egress);
    frame.tc = 3'(tc);
    return frame;
  endfunction

  // Count ECN-field values of the copies that left, by the model's outcome
  function void count_marks(krn_frame frames[$], int egress, output int unsigned arrived,
                            output int unsigned marked, output int unsigned model_yes,
                            output int unsigned model_either);
    arrived = 0;
    marked = 0;
    model_yes = 0;
    model_either = 0;
    foreach (frames[i]) begin
      int unsigned id = frames[i].id;
      if (!model.wred.sent_ce.exists(id)) continue;
      arrived++;
      if (model.wred.sent_ce[id][egress]) marked++;
      if (model.wred.mark_of.exists(id) && model.wred.mark_of[id].exists(egress)) begin
        if (model.wred.mark_of[id][egress] == WredYes) model_yes++;
        if (model.wred.mark_of[id][egress] == WredEither) model_either++;
      end
    end
  endfunction

  // Marked fraction at held queue depths on two curves
  //
  // Each point holds one queue of an egress port at a depth. The egress MAC is
  // held (tready low) while the queue fills, then the port sends at its line
  // rate and the testbench hands a one-cell sample to a receive port whenever
  // the model depth plus the samples still on the way is below the point, so
  // the queue is served at the arrival rate. Three points run at a time on
  // ports 1 to 3, fed from every other port.
  task wred_curve();
    krn_curve_point points[$];
    krn_curve_point round_points[$];
    int order[10] = '{4, 5, 6, 3, 7, 0, 2, 8, 1, 9};
    int depths_a[5] = '{200, 1400, 2400, 3400, 4600};
    int depths_b[5] = '{100, 450, 700, 950, 1300};
    int unsigned wanted = 20000;
    int unsigned failures = 0;
    void'($value$plusargs("SAMPLES=%d", wanted));
    tests.start(25.0, 0);

    // Let the run reach its figures when samples fail their checks. 200,000
    // samples are checked, and the fractions are the target of the test.
    env.max_errors = 200;
    void'($value$plusargs("MAX_ERRORS=%d", env.max_errors));
    env.max_cycles = 6000000;

    // curve A on queue 1 (10% at the maximum), curve B on queue 2 (100%)
    for (int p = 0; p < NumPorts; p++) begin
      if (!set_curve(p, 1, 400, 4400, 0.10))
        env.error("curve A (10% over 4,000 cells) does not fit the slope registers");
      if (!set_curve(p, 2, 200, 1200, 1.00)) begin
        if (p == 0)
          env.error({"curve B (100% over 1,000 cells) does not fit the slope registers, ",
                     "so its points are measured against the steepest curve that fits"});
      end
    end
    env.configure();
    commit_wred();
    for (int p = 0; p < NumPorts; p++) begin
      krn_port_regs_t cfg = model.port_cfg[p];
      if (p == 1)
        env.note($sformatf(
                 "curve A: min %0d max %0d mantissa %0d shift %0d; curve B: min %0d max %0d mantissa %0d shift %0d",
                 cfg.wred_min[1],
                 cfg.wred_max[1],
                 cfg.wred_mantissa[1],
                 cfg.wred_shift[1],
                 cfg.wred_min[2],
                 cfg.wred_max[2],
                 cfg.wred_mantissa[2],
                 cfg.wred_shift[2]
                 ));
    end
    foreach (depths_a[i]) begin
      krn_curve_point point = new("A", 1, depths_a[i], wanted);
      points.push_back(point);
    end
    foreach (depths_b[i]) begin
      krn_curve_point point = new("B", 2, depths_b[i], wanted);
      points.push_back(point);
    end

    // three points per round, on ports 1, 2 and 3
    for (int start = 0; start < 10; start += 3) begin
      round_points.delete();
      for (int k = 0; k < 3 && start + k < 10; k++) begin
        krn_curve_point point = points[order[start+k]];
        point.egress = 1 + k;
        round_points.push_back(point);
      end
      hold_points(round_points);
    end

    // compare each point with the configured curve
    foreach (points[i]) begin
      int unsigned arrived;
      int unsigned marked;
      int unsigned model_yes;
      int unsigned model_either;
      real configured;
      real measured;
      real mean_depth;
      krn_port_regs_t cfg = model.port_cfg[points[i].egress];
      count_marks(points[i].sent, points[i].egress, arrived, marked, model_yes, model_either);
      configured = real'(krn_wred_model::probability(cfg, points[i].queue, points[i].depth)) /
          65536.0;
      measured = (arrived == 0) ? 0.0 : real'(marked) / real'(arrived);
      mean_depth = (points[i].depth_count == 0) ? 0.0 :
          real'(points[i].depth_sum) / real'(points[i].depth_count);
      $display(
          "target: top-%s curve %s depth %0d: configured %0.2f%%, measured %0.2f%% over %0d frames (model %0d marked, %0d either; model depth %0.1f, %0d to %0d)",
          name, points[i].curve, points[i].depth, 100.0 * configured, 100.0 * measured, arrived,
          model_yes, model_either, mean_depth, points[i].depth_low, points[i].depth_high);
      $display(
          "measure: top-%s curve %s depth %0d: QUEUE_DEPTH less the model depth %0d to %0d cells over %0d reads",
          name, points[i].curve, points[i].depth, points[i].read_low, points[i].read_high,
          points[i].reads);
      if (arrived < wanted) begin
        env.error($sformatf("curve %s depth %0d: %0d of %0d samples left", points[i].curve,
                            points[i].depth, arrived, wanted));
        failures++;
      end else if (measured > configured + 0.01 || measured < configured - 0.01) begin
        env.error($sformatf("curve %s depth %0d: measured %0.2f%% is more than 1 point from %0.2f%%",
                            points[i].curve, points[i].depth, 100.0 * measured,
                            100.0 * configured));
        failures++;
      end
    end
    $display("target: top-%s %0d of 10 points within 1 point of the curve", name, 10 - failures);
    $display("measure: top-%s %0d decisions resolved, %0d within the depth band", name,
             model.wred.decided, model.wred.either);
    tests.finish_traffic(600000);
    check_wred_counters();
  endtask

  // Fill, then hold the points of one round until each has its samples
  task hold_points(krn_curve_point points[$]);
    int next_ingress[NumPorts];
    bit busy = 1;
    longint started = env.cycle;
    reading = 1;
    fork
      read_depths(points);
    join_none
    foreach (points[i]) begin
      env.tx[points[i].egress].stall_percent = 100;
      env.note($sformatf("filling queue %0d of port %0d to %0d cells (curve %s)", points[i].queue,
                         points[i].egress, points[i].depth, points[i].curve));
    end
    while (busy) begin
      busy = 0;
      foreach (points[i]) begin
        krn_curve_point point = points[i];
        int e = point.egress;
        int q = point.queue;
        int depth = model.queue_use[e][q];
        int coming = 0;
        while (point.in_flight.size() != 0 && point.in_flight[0].rx_end_cycle != 0)
          void'(point.in_flight.pop_front());
        foreach (point.in_flight[k]) coming += point.in_flight[k].cells();
        if (point.counting) begin
          point.depth_sum += depth;
          point.depth_count++;
          if (depth < point.depth_low) point.depth_low = depth;
          if (depth > point.depth_high) point.depth_high = depth;
        end

        // let the port send once the queue reaches its point
        if (!point.filled && depth >= point.depth) begin
          point.filled = 1;
          point.counting = 1;
          env.tx[e].stall_percent = 0;
          env.note($sformatf("port %0d queue %0d held at %0d cells, sampling", e, q, depth));
        end
        if (point.samples < point.wanted) busy = 1;
        if (point.samples >= point.wanted || depth + coming >= point.depth) continue;

        // hand a frame to the next receive port with nothing waiting
        for (int k = 0; k < NumPorts; k++) begin
          int ingress = (next_ingress[e] + k) % NumPorts;
          krn_frame frame;
          if (ingress == e || env.rx[ingress].backlog() != 0) continue;
          if (!point.filled && point.depth - depth - coming > 40) begin
            frame = krn_frame_builder::build(1518, 0, 0, 4, 0, 2, 1, 0);
            frame.dest = 16'(1 << e);
            frame.tc = 3'(q);
          end else begin
            frame = sample_frame(ingress, e, q, 1 + $urandom % 2);
            if (point.counting) begin
              point.sent.push_back(frame);
              point.samples++;
            end
          end
          point.in_flight.push_back(frame);
          env.send(ingress, frame);
          next_ingress[e] = (ingress + 1) % NumPorts;
          break;
        end
      end
      env.wait_cycles(1);
      if ((env.cycle - started) % 50000 == 0)
        foreach (points[i])
          env.note($sformatf("curve %s depth %0d: %0d samples", points[i].curve, points[i].depth,
                             points[i].samples));
    end
    reading = 0;
    foreach (points[i]) env.tx[points[i].egress].stall_percent = 0;
    env.drain(400000);
  endtask

  // Read QUEUE_DEPTH of every sampling point now and then, against the model
  // depth just before and just after the read
  task read_depths(krn_curve_point points[$]);
    while (reading) begin
      env.wait_cycles(997);
      foreach (points[i]) begin
        krn_curve_point point = points[i];
        logic [31:0] value;
        int model_before;
        int model_after;
        if (!point.counting || point.samples >= point.wanted) continue;
        model_before = model.queue_use[point.egress][point.queue];
        env.read_reg(krn_regs::port_status(point.egress, krn_regs::QueueDepth + 4 * point.queue),
                     value);
        model_after = model.queue_use[point.egress][point.queue];
        if (int'(value) - model_before < point.read_low) point.read_low = int'(value) - model_before;
        if (int'(value) - model_after < point.read_low) point.read_low = int'(value) - model_after;
        if (int'(value) - model_before > point.read_high) point.read_high = int'(value) - model_before;
        if (int'(value) - model_after > point.read_high) point.read_high = int'(value) - model_after;
        point.reads++;
      end
    end
  endtask

  // DROP_WRED and ECN_MARK of every port against the model's sure and possible counts
  task check_wred_counters();
    for (int p = 0; p < NumPorts; p++) begin
      model.wred.settle(model.port_cfg, model.queue_use, env.cycle + 100000);
      env.expect_counter(p, 11, "DROP_WRED", model.count_drop[p][DropWred],
                         model.count_drop[p][DropWred] + model.count_drop_maybe[p][DropWred]);
      env.expect_counter(p, 14, "ECN_MARK", model.wred.marks_sure[p],
                         model.wred.marks_sure[p] + model.wred.marks_maybe[p]);
    end
  endtask

  // Per-queue ECN_MARK and WRED_DROP of every egress queue
  task check_queue_counters();
    for (int e = 0; e < NumPorts; e++)
      for (int q = 0; q < krn_pkg::NumQueues; q++) begin
        longint value;
        logic [31:0] low;
        logic [31:0] high;
        env.read_reg(krn_regs::port_status(e, 'h800 + 8 * q), low);
        env.read_reg(krn_regs::port_status(e, 'h800 + 8 * q + 4), high);
        value = {high[7:0], low};
        if (value < model.wred.queue_marks_sure[e][q] ||
            value > model.wred.queue_marks_sure[e][q] + model.wred.queue_marks_maybe[e][q])
          env.error($sformatf("port %0d Q_ECN_MARK[%0d] is %0d, model %0d..%0d", e, q, value,
                              model.wred.queue_marks_sure[e][q],
                              model.wred.queue_marks_sure[e][q] + model.wred.queue_marks_maybe[e][q]));
        env.read_reg(krn_regs::port_status(e, 'h880 + 8 * q), low);
        env.read_reg(krn_regs::port_status(e, 'h880 + 8 * q + 4), high);
        value = {high[7:0], low};
        if (value < model.wred.queue_drops_sure[e][q] ||
            value > model.wred.queue_drops_sure[e][q] + model.wred.queue_drops_maybe[e][q])
          env.error($sformatf("port %0d Q_WRED_DROP[%0d] is %0d, model %0d..%0d", e, q, value,
                              model.wred.queue_drops_sure[e][q],
                              model.wred.queue_drops_sure[e][q] + model.wred.queue_drops_maybe[e][q]));
      end
  endtask

  // IPv4 header of a built frame with its identification chosen so that the
  // header sums to a value before or after marking
  function void force_sum(krn_frame frame, int unsigned target, bit after_mark,
                          bit checksum_ffff = 0);
    int version;
    int offset = krn_wred_model::ecn_offset(frame, version);
    int unsigned l3 = offset - 1;
    int unsigned rest;
    int unsigned id;
    int unsigned sum;
    if (offset < 0 || version != 4) return;
    frame.data[l3+4]  = 0;
    frame.data[l3+5]  = 0;
    frame.data[l3+10] = 0;
    frame.data[l3+11] = 0;
    rest = krn_wred_model::ipv4_sum(frame.data, l3);

    // the marked header gains new - old in its first word
    if (after_mark) begin
      int unsigned old_word = {frame.data[l3], frame.data[l3+1]};
      int unsigned new_word = {frame.data[l3], frame.data[l3+1] | 8'h03};
      target = target + old_word + (~new_word & 16'hFFFF);
      while (target >> 16) target = (target & 16'hFFFF) + (target >> 16);
    end
    id = target + (~rest & 16'hFFFF);
    while (id >> 16) id = (id & 16'hFFFF) + (id >> 16);
    frame.data[l3+4] = byte'(id >> 8);
    frame.data[l3+5] = byte'(id);
    sum = krn_wred_model::ipv4_sum(frame.data, l3);
    sum = checksum_ffff ? 16'hFFFF : (~sum & 16'hFFFF);
    frame.data[l3+10] = byte'(sum >> 8);
    frame.data[l3+11] = byte'(sum);
  endfunction

  // CE marking of IPv4 and IPv6 behind zero, one and two tags
  //
  // Queue 1 of port 1 marks every ECN-capable frame (WRED_MAX of zero), queue 2
  // has WRED off. Priority 5 is lossless, so its non-ECT frames pass queue 1
  // unmarked, and lossy non-ECT frames go to queue 2 only.
  task ecn_edit();
    int unsigned sent_ce_frames = 0;
    int unsigned total = 0;
    int tag_kinds[4] = '{0, 1, 2, 3};
    tests.start(25.0, 0);
    env.max_cycles = 1500000;
    for (int p = 0; p < NumPorts; p++) begin
      void'(set_curve(p, 1, 0, 0, 1.0));
      model.port_cfg[p].live.prio_group[5] = 3'd0;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.headroom[0] = 20'd800;
      model.port_cfg[p].live.shared_limit[0] = 20'd2000;
    end
    env.configure();
    commit_wred();
    env.note("IPv4 and IPv6 frames, ECT(0), ECT(1) and CE, behind 0, 1 and 2 tags");
    for (int round = 0; round < 12; round++)
      foreach (tag_kinds[t])
        for (int version = 4; version <= 6; version += 2)
          for (int ecn = 0; ecn < 4; ecn++) begin
            int ingress = (round % 3 == 0) ? 0 : ((round % 3 == 1) ? 2 : 3);
            int tags = (tag_kinds[t] == 3) ? 1 : tag_kinds[t];
            int pcp = (ecn == 0 && tags != 0) ? 5 : 1;
            int wire_len = (round < 2) ? 110 + 8 * tags : 64 + $urandom % 1400;
            krn_frame frame = krn_frame_builder::build(wire_len, tags, pcp, version, $urandom % 64,
                                                       ecn, round % 2, 0);
            int tc = (krn_wred_model::ecn_capable(frame) || pcp == 5) ? 1 : 2;
            if (tag_kinds[t] == 3) begin
              frame.data[12] = 8'h88;
              frame.data[13] = 8'hA8;
            end
            if (version == 4 && ecn != 0 && round >= 4 && round < 8)
              force_sum(frame, 16'hFFFF, round >= 6, round == 5);
            frame.dest = 16'h0002;
            frame.tc = 3'(tc);
            if (tc == 1 && krn_wred_model::ecn_capable(frame)) sent_ce_frames++;
            total++;
            env.send(ingress, frame);
          end
    tests.finish_traffic(600000);
    env.note($sformatf("%0d frames sent, %0d of them ECN-capable to the marking queue", total,
                       sent_ce_frames));
    if (env.scoreboard.matched != total)
      env.error($sformatf("%0d frames matched, %0d sent", env.scoreboard.matched, total));
    check_wred_counters();
  endtask

  // A CNP frame over UDP 4791, IPv4 or IPv6, on a lossy priority
  function krn_frame cnp_frame(int ingress, int egress, int ecn);
    int tags = $urandom % 3;
    int version = ($urandom % 2) ? 4 : 6;
    krn_frame frame = krn_frame_builder::build(90 + $urandom % 60, tags, 6, version, 46, ecn, 1, 1);
    frame.dest = 16'(1 << egress);
    frame.tc = 3'(6);
    return frame;
  endfunction

  // CNPs leave a port whose every data priority is paused
  //
  // Port 1 is paused on all eight priorities by its peer, refreshed, while
  // data frames pile up in its queues. Every queue, the CNP queue included, has
  // WRED on with WRED_MAX of zero, so a CNP that were decided like data would
  // be marked (ECT) or dropped (non-ECT). A CNP must start within the bound
  // after its last beat on receive.
  task cnp_paused();
    krn_frame cnps[$];
    int unsigned bound = 200;
    longint worst = 0;
    int unsigned late = 0;
    int senders[3] = '{0, 2, 3};
    tests.start(25.0, 0);
    env.max_cycles = 1500000;
    for (int p = 0; p < NumPorts; p++) begin
      for (int q = 0; q < krn_pkg::NumQueues; q++) void'(set_curve(p, q, 0, 0, 1.0));
      model.port_cfg[p].live.prio_group[3] = 3'd0;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.headroom[0] = 20'd800;
      model.port_cfg[p].live.shared_limit[0] = 20'd3000;
    end
    env.configure();
    commit_wred();

    env.note("port 1 paused on every priority by its peer");
    tests.pfc_to_block(1, 8'hFF, 16'hFFFF);
    env.wait_cycles(400);
    for (int n = 0; n < 60; n++)
      foreach (senders[k]) begin
        int prio = (n + k) % 8;
        krn_frame frame = krn_frame_builder::build(200 + $urandom % 1300, 1, prio, 4, 0,
                                                   1 + $urandom % 2, 1, 0);
        frame.dest = 16'h0002;
        frame.tc = 3'(prio);
        env.send(senders[k], frame);
      end
    env.wait_cycles(20000);

    // CNPs among the paused data, refreshing the pause half way
    env.note("CNPs to the paused port");
    for (int n = 0; n < 90; n++) begin
      krn_frame frame = cnp_frame(senders[n%3], 1, n % 3);
      cnps.push_back(frame);
      env.send(senders[n%3], frame);
      env.wait_cycles(150 + $urandom % 200);
      if (n == 45) tests.pfc_to_block(1, 8'hFF, 16'hFFFF);
    end
    env.wait_cycles(2000);
    foreach (cnps[i]) begin
      longint latency;
      if (cnps[i].tx_start_cycle == 0) begin
        env.error($sformatf("CNP %s has not left the paused port", cnps[i].describe()));
        continue;
      end
      latency = cnps[i].tx_start_cycle - cnps[i].rx_end_cycle;
      if (latency > worst) worst = latency;
      if (latency > bound) late++;
    end
    $display("target: top-%s %0d CNPs left paused port 1, worst %0d cycles from last beat in to first beat out (bound %0d)",
             name, cnps.size(), worst, bound);
    if (late != 0) env.error($sformatf("%0d CNPs took longer than %0d cycles", late, bound));

    env.note("releasing the pause");
    tests.pfc_to_block(1, 8'hFF, 0);
    tests.finish_traffic(800000);
    check_wred_counters();
  endtask

  // Random traffic with WRED on, including a lossy non-ECT flow into a WRED queue
  //
  // Queues 0 and 3 and multicast queue 9 mark from 20 cells, the others are off.
  // The model checks every drop and mark, within the band of depths a decision
  // may see when the queue changed near it.
  task wred_drop();
    int unsigned drops_seen;
    tests.start(25.0, 0);
    env.max_cycles = 2500000;
    for (int p = 0; p < NumPorts; p++) begin
      if (!set_curve(p, 0, 20, 400, 0.005) || !set_curve(p, 3, 20, 120, 0.001) ||
          !set_curve(p, 9, 10, 60, 0.0005))
        env.error("a curve does not fit the slope registers");
      model.port_cfg[p].live.prio_group[6] = 3'd0;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.headroom[0] = 20'd800;
      model.port_cfg[p].live.shared_limit[0] = 20'd1500;
    end
    env.configure();
    commit_wred();

    // a held queue with a lossy non-ECT flow from three ports into queue 3 of port 1
    env.note("lossy non-ECT and ECT frames into queue 3 of port 1, port 1 paused");
    tests.pfc_to_block(1, 8'h08, 16'hFFFF);
    env.wait_cycles(300);
    for (int n = 0; n < 150; n++)
      for (int p = 0; p < NumPorts; p++)
        if (p != 1) begin
          krn_frame frame = krn_frame_builder::build(64 + $urandom % 200, 1, 3, 4, 0,
                                                     (n % 4 == 0) ? 1 : 0, 1, 0);
          frame.dest = 16'h0002;
          frame.tc = 3'd3;
          env.send(p, frame);
        end
    env.wait_cycles(15000);
    tests.pfc_to_block(1, 8'h08, 0);
    env.drain(200000);

    // random unicast and multicast with every ECN value
    env.note("random traffic with WRED on queues 0, 3 and 9");
    traffic.multicast_percent = 0;
    for (int n = 0; n < 120; n++)
      for (int p = 0; p < NumPorts; p++) begin
        logic [15:0] dest = (n % 5 == 0) ? 16'(4'hF & ~(1 << p)) : traffic.other_port(p);
        int prio = (n % 3 == 0) ? 6 : (n % 2 ? 3 : 0);
        krn_frame frame = traffic.make(p, dest, -1, prio, (n % 7 == 0) ? 1 : ((n % 2) ? 3 : 0));
        env.send(p, frame);
      end
    tests.finish_traffic(900000);
    drops_seen = 0;
    for (int p = 0; p < NumPorts; p++) drops_seen += model.count_drop[p][DropWred];
    $display("measure: top-%s %0d frames WRED-dropped in the model (sure), %0d decisions within the depth band",
             name, drops_seen, model.wred.either);
    if (drops_seen == 0) env.error("no WRED drop was sure in the model, so the drop path was not tested");
    check_wred_counters();
    check_queue_counters();
  endtask

  // Eight DCQCN senders into one port of the large build
  //
  // Senders on ports 1 to 8 send RoCEv2 frames on lossless priority 3 to port
  // 0. The receiver behind port 0 sends one CNP per flow per interval while
  // marked frames arrive, on lossy priority 6 back through the block. A sender
  // hands a frame to its receive MAC only while that MAC holds no other, so a
  // PFC pause from the block holds the sender. The MAC takes the pause one
  // link delay after the block sends it. A CNP reaches the block one link
  // delay after the marked frame left, and acts at its sender two link delays
  // after it leaves the block, which also stands for the crossing of the
  // sender's frames, so the loop has three link delays as on a real fabric.
  task dcqcn();
    int unsigned flows = (NumPorts > 8) ? 8 : NumPorts - 1;
    real gbps = (NumPorts > 4) ? 100.0 : 25.0;
    int unsigned wire_len = 1100;
    longint run_cycles = 400000;
    longint report_every = 20000;
    int kmin = 40;
    int kmax = 3200;
    longint depth_above = 0;
    krn_dcqcn_params params = new(gbps, env.link_delay);
    krn_dcqcn_sender senders[$];
    krn_dcqcn_receiver receiver = new(params);
    krn_frame cnp_going[$];
    longint cnp_at[$];
    int react_flow[$];
    longint react_at[$];
    int cnp_flow[int unsigned];
    int flow_of[int unsigned];
    int unsigned headroom = tests.budget_headroom(gbps);
    longint t0;
    longint depth_in = 0;
    longint depth_samples = 0;
    longint depth_sum = 0;
    longint tx_bytes_start = 0;
    longint tx_bytes_end = 0;
    real half_rate[$];
    void'($value$plusargs("DCQCN_CYCLES=%d", run_cycles));
    tests.start(gbps, 0);
    env.max_cycles = run_cycles + 3000000;
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[3] = 3'd0;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.shared_limit[0] = 20'd1000;
      model.port_cfg[p].live.headroom[0] = 20'(headroom);
      model.port_cfg[p].live.hysteresis[0] = 20'd32;
      model.port_cfg[p].live.refresh = 16'h1000;
      model.port_cfg[p].live.quanta_inc = model.quanta_inc_value(gbps);
      void'(set_curve(p, 3, kmin, kmax, 0.10));
    end
    env.configure();
    commit_wred();
    model.wred.record_tx = 1;
    env.note($sformatf(
             "%0d DCQCN senders at %0.0fG into port 0, WRED %0d to %0d cells at 10%%, headroom %0d",
             flows, gbps, kmin, kmax, headroom));
    env.note($sformatf("CNP interval %0d cycles, increase and alpha timers %0d cycles",
                       params.cnp_interval, params.increase_timer));
    for (int f = 0; f < flows; f++) begin
      krn_dcqcn_sender sender = new(params, f, f + 1);
      sender.start(env.cycle);
      senders.push_back(sender);
    end

    t0 = env.cycle;
    while (env.cycle - t0 < run_cycles || cnp_going.size() != 0) begin
      longint now = env.cycle;
      bit sending = now - t0 < run_cycles;

      // release frames at the senders' rates while their links are free
      foreach (senders[f]) begin
        senders[f].tick(now);
        if (sending && senders[f].may_send(now, env.rx[senders[f].port].backlog() == 0)) begin
          krn_frame frame = krn_frame_builder::build(wire_len, 1, 3, 4, 26, 2, 1, 0);
          frame.dest = 16'h0001;
          frame.tc = 3'd3;
          flow_of[frame.id] = f;
          senders[f].sent(wire_len, now);
          env.send(senders[f].port, frame);
        end
      end

      // frames leaving the block, data at the receiver and CNPs back at their senders
      while (model.wred.tx_events.size() != 0) begin
        krn_tx_event_t item = model.wred.tx_events.pop_front();
        if (item.egress == 0 && flow_of.exists(item.frame.id)) begin
          int f = flow_of[item.frame.id];
          if (receiver.frame_arrived(f, item.ce, item.cycle)) begin
            krn_frame cnp = krn_frame_builder::build(64, 1, 6, 4, 46, 0, 1, 1);
            cnp.dest = 16'(1 << senders[f].port);
            cnp.tc = 3'd6;
            cnp_flow[cnp.id] = f;
            cnp_going.push_back(cnp);
            cnp_at.push_back(item.cycle + env.link_delay);
          end
        end else if (cnp_flow.exists(item.frame.id)) begin
          react_flow.push_back(cnp_flow[item.frame.id]);
          react_at.push_back(item.cycle + 2 * env.link_delay);
        end
      end
      while (react_at.size() != 0 && react_at[0] <= now) begin
        void'(react_at.pop_front());
        senders[react_flow.pop_front()].cnp(now);
      end
      while (cnp_going.size() != 0 && cnp_at[0] <= now) begin
        void'(cnp_at.pop_front());
        env.send(0, cnp_going.pop_front());
      end

      // depth of the congested queue and the rates over time
      if ((now - t0) % 64 == 0 && now - t0 >= run_cycles / 2 && sending) begin
        depth_samples++;
        depth_sum += model.queue_use[0][3];
        if (model.queue_use[0][3] >= kmin && model.queue_use[0][3] <= kmax) depth_in++;
        if (model.queue_use[0][3] > kmax) depth_above++;
      end
      if ((now - t0) == run_cycles / 2) tx_bytes_start = env.tx[0].wire_bytes;
      if ((now - t0) == run_cycles - 1) tx_bytes_end = env.tx[0].wire_bytes;
      if ((now - t0) % report_every == report_every - 1 && sending) begin
        string text = "";
        foreach (senders[f]) begin
          real mean = senders[f].mean_rate();
          text = {text, $sformatf(" %0.1f", mean)};
          if (now - t0 >= run_cycles / 2) begin
            if (half_rate.size() <= f) half_rate.push_back(0.0);
            half_rate[f] += mean;
          end
        end
        env.note($sformatf(
                 "rates (Gb/s):%s; depth %0d cells; marked %0d of %0d; CNPs %0d; PFC frames to senders %0d",
                 text, model.queue_use[0][3], receiver.ce_frames, receiver.frames, receiver.cnps,
                 pfc_frames(flows)));
      end
      env.wait_cycles(1);
    end
    model.wred.record_tx = 0;
    tests.finish_traffic(2000000);
    check_wred_counters();

    // zero drops, convergence and the depth band
    begin
      longint drops = 0;
      real fair = gbps / real'(flows);
      real reports = real'((run_cycles / 2) / report_every);
      real goodput = real'(tx_bytes_end - tx_bytes_start) * 8.0 / (real'(run_cycles / 2) * 3.125);
      int unsigned off_share = 0;
      for (int p = 0; p < NumPorts; p++)
        for (int n = 8; n <= 13; n++) begin
          longint value;
          env.read_counter(p, n, value);
          drops += value;
        end
      $display("target: top-%s drops %0d (goal 0), PFC frames sent to senders %0d, CNPs %0d, marked %0d of %0d",
               name, drops, pfc_frames(flows), receiver.cnps, receiver.ce_frames, receiver.frames);
      if (drops != 0) env.error($sformatf("%0d frames dropped", drops));
      foreach (half_rate[f]) begin
        real mean = half_rate[f] / reports;
        $display("target: top-%s sender %0d mean rate %0.2f Gb/s over the second half, fair share %0.2f",
                 name, f, mean, fair);
        if (mean < 0.5 * fair || mean > 1.5 * fair) off_share++;
      end
      if (off_share != 0)
        env.error($sformatf("%0d senders outside 50%% to 150%% of the fair share", off_share));
      $display("target: top-%s port 0 carried %0.1f Gb/s over the second half", name, goodput);
      $display("target: top-%s queue depth mean %0.0f cells, %0.1f%% of samples between %0d and %0d, %0.1f%% above",
               name, depth_samples ? real'(depth_sum) / depth_samples : 0.0,
               depth_samples ? 100.0 * depth_in / depth_samples : 0.0, kmin, kmax,
               depth_samples ? 100.0 * depth_above / depth_samples : 0.0);
      if (depth_samples == 0 || 100 * depth_in < 60 * depth_samples)
        env.error("the queue was between the thresholds in less than 60% of the second half");
      if (100 * depth_above > 10 * depth_samples)
        env.error("the queue was above the upper threshold in more than 10% of the second half");
    end
  endtask

  function int unsigned pfc_frames(int unsigned flows);
    int unsigned count = 0;
    for (int p = 0; p <= flows && p < NumPorts; p++) if (p != 0) count += env.scoreboard.pfc_seen[p];
    return count;
  endfunction
endclass

`include "krn_tests_sched.svh"
