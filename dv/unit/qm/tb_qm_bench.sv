// Queue manager bench for one build

module tb_qm_bench
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgSmall,
    parameter string Name = "small",
    parameter int unsigned RandomCycles = 20000
) (
    input  logic start,
    output logic done
);

  timeunit 1ns; timeprecision 100ps;

  `include "krn_params.svh"
  `include "krn_types.svh"

  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned MaxOutstanding = Cfg.window_frames;
  localparam int unsigned MaxLatency = 8;
  localparam int unsigned PopBound = NumPorts * Cfg.window_frames + 3;
  localparam int unsigned PoolReadCycles = 3;
  // An accepted enqueue shows in nonempty within this many cycles, so a pop in a later cycle
  // must see the frame.
  localparam int unsigned EnqueueShow = 2;
  localparam real FrameRate64 = 1.0 / 2.15;

  // Fold the fixed ports of the directed phases onto the ports of the build
  localparam int unsigned LengthsEgress = 2 % NumPorts;
  localparam int unsigned PoolIngress = 2 % NumPorts;
  localparam int unsigned OrderFirst = 1 % NumPorts;
  localparam int unsigned OrderSecond = 2 % NumPorts;
  localparam int unsigned OrderEgress = 0;

  typedef struct {
    desc_t  desc;
    longint stamp;
  } frame_rec_t;

  typedef struct {
    int     queue_id;
    longint cycle;
  } pop_rec_t;

  logic clk;
  logic rst_n;

  // DUT ports
  logic init_done;
  logic [NumPorts-1:0] enq_valid;
  enq_t [NumPorts-1:0] enq;
  logic [NumPorts-1:0] enq_ready;
  logic [NumPorts-1:0] pop_valid;
  pop_req_t [NumPorts-1:0] pop_req;
  logic [NumPorts-1:0] pop_rsp_valid;
  pop_rsp_t [NumPorts-1:0] pop_rsp;
  logic [NumPorts-1:0] pick_len_valid;
  logic [NumPorts-1:0][LenBits-1:0] pick_len;
  logic [NumPorts-1:0][NumQueues-1:0] nonempty;
  logic [NumPorts-1:0][NumQueues-1:0] pop_hold;
  logic [NumPorts-1:0][DescCountBits-1:0] desc_free;

  // Reference queues, indexed [ingress][egress][queue]
  frame_rec_t ref_q[NumPorts][NumPorts][NumQueues][$];
  pop_rec_t pops[NumPorts][$];
  int pick_lens[NumPorts][$];
  longint len_checks;
  int rr_last[NumPorts];
  longint cycle;
  int unsigned tag;

  // Statistics
  longint lat_min;
  longint lat_max;
  longint lat_sum;
  longint lat_count;
  longint lat_over;
  longint lat_worst;
  longint enq_total;
  longint rsp_total;
  longint tie_checks;
  longint age_checks;
  longint wrap_checks;
  longint reset_cycle;
  bit track_rate;
  longint rate_first;
  longint rate_last;
  longint rate_pops;
  longint hold_cycles;

  krn_qm #(
      .Cfg      (Cfg),
      .desc_t   (desc_t),
      .enq_t    (enq_t),
      .pop_req_t(pop_req_t),
      .pop_rsp_t(pop_rsp_t)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .enq_valid    (enq_valid),
      .enq          (enq),
      .enq_ready    (enq_ready),
      .pop_valid    (pop_valid),
      .pop_req      (pop_req),
      .pop_rsp_valid(pop_rsp_valid),
      .pop_rsp      (pop_rsp),
      .pick_len_valid(pick_len_valid),
      .pick_len     (pick_len),
      .nonempty     (nonempty),
      .pop_hold     (pop_hold),
      .desc_free    (desc_free)
  );

  initial begin
    clk = 1'b0;
    forever #2 clk = ~clk;
  end

  // Reference helpers

  function automatic int rank_of(int port, int last);
    return (port - last - 1 + 2 * NumPorts) % NumPorts;
  endfunction

  function automatic int frames_of(int iport);
    int count = 0;
    for (int e = 0; e < NumPorts; e++) begin
      for (int q = 0; q < NumQueues; q++) begin
        count += ref_q[iport][e][q].size();
      end
    end
    return count;
  endfunction

  function automatic int frames_to(int eport, int queue_id);
    int count = 0;
    for (int i = 0; i < NumPorts; i++) begin
      count += ref_q[i][eport][queue_id].size();
    end
    return count;
  endfunction

  function automatic int pops_of(int eport, int queue_id);
    int count = 0;
    foreach (pops[eport][k]) begin
      count += int'(pops[eport][k].queue_id == queue_id);
    end
    return count;
  endfunction

  function automatic int outstanding();
    int count = 0;
    for (int e = 0; e < NumPorts; e++) begin
      count += pops[e].size();
    end
    return count;
  endfunction

  function automatic desc_t random_desc(int queue_id);
    desc_t d;
    d          = desc_t'({$urandom(), $urandom(), $urandom()});
    d.queue_id = QueueBits'(queue_id);
    d.len      = LenBits'(60 + (tag % 9000));
    tag++;
    return d;
  endfunction

  // Check one pop response against the reference
  task automatic check_response(int eport);
    pop_rec_t   pr;
    int         iport;
    int         queue_id;
    frame_rec_t head;
    longint     latency;

    if (pops[eport].size() == 0) begin
      $fatal(1, "%s: egress %0d response with no pop outstanding", Name, eport);
    end
    pr       = pops[eport].pop_front();
    iport    = int'(pop_rsp[eport].iport);
    queue_id = pr.queue_id;

    if (ref_q[iport][eport][queue_id].size() == 0 || ref_q[iport][eport][queue_id][0].stamp > pr.cycle) begin
      $fatal(1, "%s: egress %0d queue %0d popped from empty sub-list of ingress %0d", Name, eport,
             queue_id, iport);
    end
    head = ref_q[iport][eport][queue_id][0];
    if (pop_rsp[eport].desc !== head.desc) begin
      $fatal(1, "%s: egress %0d queue %0d ingress %0d descriptor %h, expected %h", Name, eport,
             queue_id, iport, pop_rsp[eport].desc, head.desc);
    end

    // check the length named the cycle after the pop
    if (pick_lens[eport].size() == 0) begin
      $fatal(1, "%s: egress %0d response with no pick length", Name, eport);
    end
    if (pick_lens[eport].pop_front() != int'(head.desc.len)) begin
      $fatal(1, "%s: egress %0d queue %0d pick length differs from the frame's %0d", Name, eport,
             queue_id, head.desc.len);
    end
    len_checks++;

    // Compare with the head of every other sub-list that showed in nonempty by the pop. Each
    // sub-list is FIFO, so its head is its oldest frame still queued.
    for (int j = 0; j < NumPorts; j++) begin
      if (j != iport && ref_q[j][eport][queue_id].size() != 0 &&
          ref_q[j][eport][queue_id][0].stamp + EnqueueShow <= pr.cycle) begin
        longint other = ref_q[j][eport][queue_id][0].stamp;
        age_checks++;
        if (((head.stamp - reset_cycle) >> StampBits) != ((other - reset_cycle) >> StampBits)) begin
          wrap_checks++;
        end
        if (other < head.stamp) begin
          $fatal(1,
                 "%s: egress %0d queue %0d took ingress %0d stamp %0d over ingress %0d stamp %0d",
                 Name, eport, queue_id, iport, head.stamp, j, other);
        end
        if (other == head.stamp) begin
          tie_checks++;
          if (rank_of(j, rr_last[eport]) < rank_of(iport, rr_last[eport])) begin
            $fatal(1, "%s: egress %0d tie taken by ingress %0d ahead of ingress %0d (last %0d)",
                   Name, eport, iport, j, rr_last[eport]);
          end
        end
      end
    end

    void'(ref_q[iport][eport][queue_id].pop_front());
    rr_last[eport] = iport;
    rsp_total++;

    latency = cycle - pr.cycle;
    lat_min = (latency < lat_min) ? latency : lat_min;
    lat_max = (latency > lat_max) ? latency : lat_max;
    lat_sum += latency;
    lat_count++;
    if (latency > MaxLatency) begin
      lat_over++;
    end
    lat_worst = (latency > lat_worst) ? latency : lat_worst;
    if (latency > PopBound) begin
      $fatal(1, "%s: egress %0d pop took %0d cycles, above the bound of %0d", Name, eport, latency,
             PopBound);
    end

    if (track_rate) begin
      if (rate_pops == 0) begin
        rate_first = pr.cycle;
      end
      rate_last = pr.cycle;
      rate_pops++;
    end
  endtask

  // Check nonempty against the frames not yet popped, and desc_free with nothing in flight
  task automatic check_state();
    for (int e = 0; e < NumPorts; e++) begin
      for (int q = 0; q < NumQueues; q++) begin
        if (nonempty[e][q] !== (frames_to(e, q) > pops_of(e, q))) begin
          $fatal(1, "%s: cycle %0d nonempty[%0d][%0d]=%b with %0d frames queued, %0d popped", Name,
                 cycle, e, q, nonempty[e][q], frames_to(e, q), pops_of(e, q));
        end
        if (nonempty[e][q] && pop_hold[e][q]) begin
          hold_cycles++;
        end
      end
    end
    if (outstanding() == 0) begin
      for (int i = 0; i < NumPorts; i++) begin
        if (int'(desc_free[i]) != int'(Cfg.descs_per_port) - frames_of(i)) begin
          $fatal(1, "%s: cycle %0d desc_free[%0d]=%0d, expected %0d", Name, cycle, i, desc_free[i],
                 int'(Cfg.descs_per_port) - frames_of(i));
        end
      end
    end
  endtask

  // One clock cycle with the inputs as driven
  task automatic step();
    logic [NumPorts-1:0] popped = pop_valid;
    for (int i = 0; i < NumPorts; i++) begin
      if (enq_valid[i] && enq_ready[i]) begin
        ref_q[i][enq[i].eport][enq[i].desc.queue_id].push_back('{desc: enq[i].desc, stamp: cycle
                                                               });
        enq_total++;
      end
    end
    for (int e = 0; e < NumPorts; e++) begin
      if (pop_valid[e]) begin
        if (!nonempty[e][pop_req[e].queue_id]) begin
          $fatal(1, "%s: bench popped empty queue %0d of egress %0d", Name, pop_req[e].queue_id, e);
        end
        if (pop_hold[e][pop_req[e].queue_id]) begin
          $fatal(1, "%s: bench popped held queue %0d of egress %0d", Name, pop_req[e].queue_id, e);
        end
        pops[e].push_back('{queue_id: int'(pop_req[e].queue_id), cycle: cycle});
      end
    end

    @(posedge clk);
    #1;
    cycle++;
    enq_valid = '0;
    pop_valid = '0;

    // collect the length of every pop of the previous cycle
    for (int e = 0; e < NumPorts; e++) begin
      if (pick_len_valid[e] !== popped[e]) begin
        $fatal(1, "%s: egress %0d pick length valid %b at cycle %0d after pop %b", Name, e,
               pick_len_valid[e], cycle, popped[e]);
      end
      if (pick_len_valid[e]) begin
        pick_lens[e].push_back(int'(pick_len[e]));
      end
    end

    for (int e = 0; e < NumPorts; e++) begin
      if (pop_rsp_valid[e]) begin
        check_response(e);
      end
    end
    check_state();
    if (cycle > WatchdogCycles) begin
      $fatal(1, "%s: watchdog at cycle %0d", Name, cycle);
    end
  endtask

  // Stimulus helpers

  task automatic enqueue(int iport, int eport, int queue_id);
    enq_valid[iport] = 1'b1;
    enq[iport].eport = PortBits'(eport);
    enq[iport].desc  = random_desc(queue_id);
  endtask

  task automatic pop(int eport, int queue_id);
    pop_valid[eport]        = 1'b1;
    pop_req[eport].queue_id = QueueBits'(queue_id);
  endtask

  function automatic bit can_pop(int eport, int queue_id);
    return nonempty[eport][queue_id] && !pop_hold[eport][queue_id] &&
        pops[eport].size() < MaxOutstanding;
  endfunction

  task automatic drain();
    int guard = 0;
    while (outstanding() != 0 || nonempty != '0) begin
      for (int e = 0; e < NumPorts; e++) begin
        for (int q = 0; q < NumQueues; q++) begin
          if (!pop_valid[e] && can_pop(e, q)) begin
            pop(e, q);
          end
        end
      end
      step();
      guard++;
      if (guard > 100000) begin
        $fatal(1, "%s: drain did not finish", Name);
      end
    end
    for (int i = 0; i < NumPorts; i++) begin
      if (frames_of(i) != 0) begin
        $fatal(1, "%s: %0d frames of ingress %0d never became poppable", Name, frames_of(i), i);
      end
    end
  endtask

  task automatic idle(int cycles);
    for (int k = 0; k < cycles; k++) begin
      step();
    end
  endtask

  task automatic apply_reset();
    rst_n     = 1'b0;
    enq_valid = '0;
    pop_valid = '0;
    enq       = '0;
    pop_req   = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_cycle = cycle;
    for (int i = 0; i < NumPorts; i++) begin
      for (int e = 0; e < NumPorts; e++) begin
        for (int q = 0; q < NumQueues; q++) begin
          ref_q[i][e][q].delete();
        end
      end
      pops[i].delete();
      pick_lens[i].delete();
      rr_last[i] = NumPorts - 1;
    end
  endtask

  // Test phases

  // Sub-lists of one to five frames, popped back to back
  task automatic phase_lengths();
    $display("%s: sub-list lengths 1 to 5", Name);
    for (int len = 1; len <= 5; len++) begin
      for (int k = 0; k < len; k++) begin
        enqueue(1, LengthsEgress, 3);
        step();
      end
      step();
      for (int k = 0; k < len; k++) begin
        while (!can_pop(
            LengthsEgress, 3
        )) begin
          step();
        end
        pop(LengthsEgress, 3);
        step();
      end
      drain();
    end
  endtask

  // Enqueue into a sub-list in the cycle its pop is picked
  task automatic phase_collide();
    $display("%s: enqueue and pop on one sub-list in one cycle", Name);
    for (int len = 1; len <= 5; len++) begin
      for (int gap = 0; gap <= 2; gap++) begin
        for (int k = 0; k < len; k++) begin
          enqueue(0, 1, 5);
          step();
        end
        step();
        pop(1, 5);
        if (gap == 0) begin
          enqueue(0, 1, 5);
        end
        step();
        enqueue(0, 1, 5);
        if (can_pop(1, 5)) begin
          pop(1, 5);
        end
        step();
        if (gap == 2) begin
          enqueue(0, 1, 5);
          if (can_pop(1, 5)) begin
            pop(1, 5);
          end
          step();
        end
        drain();
      end
    end
  endtask

  // A sub-list of 2 to 4 frames, then a younger frame of another ingress port, into one queue
  task automatic phase_order();
    $display("%s: 2 to 4 frames of ingress %0d, then one of ingress %0d, popped as fast as allowed",
             Name, OrderFirst, OrderSecond);
    for (int frames = 2; frames <= 4; frames++) begin
      longint holds_before = hold_cycles;
      for (int k = 0; k < frames; k++) begin
        enqueue(OrderFirst, OrderEgress, 0);
        step();
      end
      enqueue(OrderSecond, OrderEgress, 0);
      step();
      drain();
      $display("%s: %0d frames then one, %0d cycles with the queue held", Name, frames,
               hold_cycles - holds_before);

      // Three frames or more leave the next head unknown after two pops in a row
      if (frames >= 3 && hold_cycles == holds_before) begin
        $fatal(1, "%s: %0d frames then one never held the queue, the case is not reached", Name,
               frames);
      end
    end
  endtask

  // Incast from the last ingress ports, as many as sources, into one queue of egress 0 in the same cycle
  task automatic phase_incast(int sources);
    int fired;
    $display("%s: %0d-to-1 incast", Name, sources);
    for (int burst = 0; burst < 3; burst++) begin
      for (int round = 0; round <= burst; round++) begin
        fired = 0;
        for (int i = NumPorts - sources; i < NumPorts; i++) begin
          enqueue(i, 0, 2);
          fired += int'(enq_ready[i]);
        end
        if (fired != sources) begin
          $fatal(1, "%s: incast accepted %0d of %0d enqueues in one cycle", Name, fired, sources);
        end
        step();
      end
      if (!nonempty[0][2]) begin
        $fatal(1, "%s: incast queue not non-empty one cycle after the enqueue", Name);
      end
      drain();
    end
    $display("%s: incast enqueued %0d frames into one queue in one cycle, %0d cycles in a row",
             Name, sources, 3);
  endtask

  // Every egress port pops a full window from one ingress pool at once
  task automatic phase_hot_pool();
    int frames = int'(Cfg.window_frames);
    $display("%s: %0d egress ports reading one pool", Name, NumPorts);
    for (int k = 0; k < frames; k++) begin
      for (int e = 0; e < NumPorts; e++) begin
        enqueue(0, e, 6);
        step();
      end
    end
    idle(2);
    drain();
  endtask

  // Drain the queued frames and measure their pop rate
  task automatic timed_drain(output real rate);
    idle(2);
    track_rate = 1'b1;
    rate_pops  = 0;
    drain();
    track_rate = 1'b0;
    rate = real'(rate_pops - 1) / real'(rate_last - rate_first);
  endtask

  // One long sub-list popped as fast as nonempty allows
  task automatic phase_rate();
    real rate;
    int  frames = 64;
    $display("%s: single sub-list pop rate", Name);
    for (int k = 0; k < frames; k++) begin
      enqueue(NumPorts - 1, 0, 7);
      step();
    end
    timed_drain(rate);
    $display(
        "%s: one sub-list gave %0d frames in %0d cycles, %0.3f frames per cycle (64 B line rate %0.3f)",
        Name, rate_pops, rate_last - rate_first + 1, rate, FrameRate64);
    $display("%s: one sub-list gave %0.2f frames per %0d-cycle pool read", Name,
             rate * PoolReadCycles, PoolReadCycles);
    if (rate_pops != frames || rate < FrameRate64) begin
      $fatal(1, "%s: single sub-list pop rate %0.3f below %0.3f", Name, rate, FrameRate64);
    end
  endtask

  // Every ingress port into one queue of one egress port, popped as fast as allowed
  task automatic phase_rate_ports();
    real rate;
    int  rounds = 32;
    $display("%s: %0d sub-lists of one queue, pop rate", Name, NumPorts);
    for (int k = 0; k < rounds; k++) begin
      for (int i = 0; i < NumPorts; i++) begin
        enqueue(i, 0, 7);
      end
      step();
    end
    timed_drain(rate);
    $display(
        "%s: %0d sub-lists gave %0d frames in %0d cycles, %0.3f frames per cycle (64 B line rate %0.3f)",
        Name, NumPorts, rate_pops, rate_last - rate_first + 1, rate, FrameRate64);
    if (rate_pops != rounds * NumPorts || rate < FrameRate64) begin
      $fatal(1, "%s: pop rate of %0d sub-lists %0.3f below %0.3f", Name, NumPorts, rate,
             FrameRate64);
    end
  endtask

  // Use every descriptor of one pool, then reuse them
  task automatic phase_pool();
    int count = 0;
    $display("%s: pool exhaustion and reuse", Name);
    for (int pass = 0; pass < 2; pass++) begin
      count = 0;
      while (enq_ready[PoolIngress]) begin
        enqueue(PoolIngress, count % NumPorts, count % NumQueues);
        count++;
        step();
      end
      step();
      if (count != int'(Cfg.descs_per_port) || desc_free[PoolIngress] != '0) begin
        $fatal(1, "%s: pool took %0d frames, desc_free %0d", Name, count, desc_free[PoolIngress]);
      end
      drain();
    end
  endtask

  // Random traffic into a few hot queues
  task automatic phase_random(int cycles, int enq_pct, int pop_pct);
    int hot_queue[4];
    $display("%s: random traffic, %0d cycles, enqueue %0d%%, pop %0d%%", Name, cycles, enq_pct,
             pop_pct);
    for (int k = 0; k < 4; k++) begin
      hot_queue[k] = $urandom_range(NumQueues - 1);
    end
    for (int c = 0; c < cycles; c++) begin
      bit incast = ($urandom_range(99) < 2);
      int target = $urandom_range(NumPorts - 1);
      for (int i = 0; i < NumPorts; i++) begin
        if (incast) begin
          enqueue(i, target, hot_queue[0]);
        end else if ($urandom_range(99) < enq_pct) begin
          int queue_id = ($urandom_range(
              3
          ) == 0) ? $urandom_range(
              NumQueues - 1
          ) : hot_queue[$urandom_range(
              3
          )];
          enqueue(i, $urandom_range(NumPorts - 1), queue_id);
        end
      end
      for (int e = 0; e < NumPorts; e++) begin
        if ($urandom_range(99) < pop_pct) begin
          int first = $urandom_range(NumQueues - 1);
          for (int k = 0; k < NumQueues; k++) begin
            int q = (first + k) % NumQueues;
            if (!pop_valid[e] && can_pop(e, q)) begin
              pop(e, q);
            end
          end
        end
      end
      step();
      if (c % 5000 == 4999) begin
        $display("%s: random cycle %0d, %0d enqueued, %0d popped", Name, c + 1, enq_total,
                 rsp_total);
      end
    end
    drain();
  endtask

  task automatic clear_latency();
    lat_min   = 1 << 30;
    lat_max   = 0;
    lat_sum   = 0;
    lat_count = 0;
    lat_over  = 0;
  endtask

  task automatic report_bound();
    $display("%s: worst pop-to-response latency over the run %0d cycles, bound %0d", Name,
             lat_worst, PopBound);
  endtask

  task automatic report_latency(string label);
    $display(
        "%s: pop-to-response latency, %s: min %0d, mean %0.2f, max %0d cycles, %0d of %0d above %0d",
        Name, label, lat_min, real'(lat_sum) / real'(lat_count), lat_max, lat_over, lat_count,
        MaxLatency);
  endtask

  // Reset in mid-traffic, then traffic in the first cycle after it
  task automatic phase_reset();
    $display("%s: reset in mid-traffic", Name);
    for (int c = 0; c < 200; c++) begin
      for (int i = 0; i < NumPorts; i++) begin
        enqueue(i, $urandom_range(NumPorts - 1), $urandom_range(1));
      end
      for (int e = 0; e < NumPorts; e++) begin
        if (can_pop(e, c % 2)) begin
          pop(e, c % 2);
        end
      end
      step();
    end
    apply_reset();
    if (!init_done) begin
      step();
    end
    if (!init_done || enq_ready != '1) begin
      $fatal(1, "%s: not ready in the first cycle after reset", Name);
    end
    for (int i = 0; i < NumPorts; i++) begin
      enqueue(i, 0, 4);
    end
    step();
    pop(0, 4);
    step();
    drain();
  endtask

  initial begin
    done        = 1'b0;
    rst_n       = 1'b0;
    enq_valid   = '0;
    pop_valid   = '0;
    enq         = '0;
    pop_req     = '0;
    cycle       = 0;
    tag         = 0;
    enq_total   = 0;
    rsp_total   = 0;
    tie_checks  = 0;
    age_checks  = 0;
    wrap_checks = 0;
    len_checks  = 0;
    track_rate  = 1'b0;
    hold_cycles = 0;
    lat_worst   = 0;
    clear_latency();
    wait (start);
    $display("%s: starting, %0d ports, %0d descriptors per pool", Name, NumPorts,
             Cfg.descs_per_port);
    apply_reset();
    step();

    phase_lengths();
    phase_order();
    phase_collide();
    phase_incast(NumPorts - 1);
    phase_incast(NumPorts);
    phase_rate();
    phase_rate_ports();
    report_latency("one egress port popping at a time");
    if (lat_max > MaxLatency) begin
      $fatal(1, "%s: latency %0d above %0d without pool conflicts", Name, lat_max, MaxLatency);
    end
    phase_pool();

    clear_latency();
    phase_hot_pool();
    report_latency("every egress port reading one pool");

    // Print latency under pool conflicts without a limit, because each conflict adds cycles
    clear_latency();
    phase_random(RandomCycles, 30, 45);
    report_latency("random, pops at up to 0.45 per port per cycle");
    clear_latency();
    phase_random(RandomCycles / 4, 80, 95);
    report_latency("random, pops at up to 0.95 per port per cycle");
    phase_reset();
    report_bound();
    $display("%s: %0d frames enqueued, %0d popped, %0d age, %0d tie and %0d length checks", Name,
             enq_total, rsp_total, age_checks, tie_checks, len_checks);
    $display("%s: %0d age checks compared stamps across a wrap of the %0d-bit stamp", Name,
             wrap_checks, StampBits);

    // Fail a run that spans several stamp periods without comparing heads across a wrap
    if (cycle > (longint'(4) << StampBits) && wrap_checks == 0) begin
      $fatal(1, "%s: %0d cycles and no age check across a stamp wrap", Name, cycle);
    end
    done = 1'b1;
  end

endmodule
