// Scheduler unit testbench

module tb_sched
  import krn_pkg::*;
#(
    parameter bit ShortSweep = 1'b0
);

  localparam krn_cfg_t Cfg = KrnCfgBuild;
  `include "krn_params.svh"
  `include "krn_types.svh"

  localparam int unsigned WinCountBits = krn_window_count_bits(Cfg);
  localparam int unsigned PopLatency = 4;
  localparam int unsigned ServeLatency = 3;
  localparam int unsigned StartLatency = 10;
  localparam real LinkBytes = 64.0;
  localparam int unsigned WireExtra = 24;
  localparam int unsigned MaxStream = Cfg.max_frame_bytes - 4;
  localparam int unsigned SkipFrames = 20;
  localparam real ClockMhz = 320.0;
  localparam real Tolerance = 0.001;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  krn_port_cfg_t                    port_cfg;
  logic          [   NumQueues-1:0] nonempty;
  logic          [   NumQueues-1:0] pop_hold;
  logic          [    NumPrios-1:0] paused;
  logic          [    NumPrios-1:0] drain;
  logic          [WinCountBits-1:0] window_free;
  logic          [   NumQueues-1:0] ret_pending;
  logic                             pop_valid;
  pop_req_t                         pop_req;
  logic                             pop_rsp_valid;
  pop_rsp_t                         pop_rsp;
  logic                             pick_len_valid;
  logic          [     LenBits-1:0] pick_len;
  logic                             serve_valid;
  logic          [   QueueBits-1:0] serve_queue;
  logic                             served_valid;
  logic          [     LenBits-1:0] served_len;
  logic          [   QueueBits-1:0] served_queue;

  krn_sched #(
      .Cfg      (Cfg),
      .pop_req_t(pop_req_t),
      .pop_rsp_t(pop_rsp_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_cfg     (port_cfg),
      .nonempty     (nonempty),
      .pop_hold     (pop_hold),
      .paused       (paused),
      .drain        (drain),
      .window_free  (window_free),
      .ret_pending  (ret_pending),
      .pop_valid    (pop_valid),
      .pop_req      (pop_req),
      .pop_rsp_valid(pop_rsp_valid),
      .pop_rsp      (pop_rsp),
      .pick_len_valid(pick_len_valid),
      .pick_len     (pick_len),
      .serve_valid  (serve_valid),
      .serve_queue  (serve_queue),
      .served_valid (served_valid),
      .served_len   (served_len),
      .served_queue (served_queue)
  );

  // PFC control checks
  logic pfc_start;
  logic pfc_done;
  int   pfc_failures;

  tb_sched_pfc u_pfc (
      .clk     (clk),
      .start   (pfc_start),
      .done    (pfc_done),
      .failures(pfc_failures)
  );

  // Bench state
  longint unsigned                cycle;
  int                             failures;
  int                             remaining       [NumQueues];
  int                             len_min         [NumQueues];
  int                             len_max         [NumQueues];
  longint unsigned                pop_cycle       [NumQueues] [$];
  int                             pop_wire        [NumQueues] [$];
  int                             resp_queue      [        $];
  int                             resp_len        [        $];
  longint unsigned                resp_due        [        $];
  longint unsigned                last_due;
  longint unsigned                win_arrival     [        $];
  int                             win_len         [        $];
  int                             win_queue       [        $];
  longint unsigned                win_order       [        $];
  bit                             win_served      [        $];
  real                            link_rate;
  real                            link_free_at;
  int                             free_count;
  longint unsigned                pop_order;

  // Return store, one list per queue in pop order, and the serves in flight
  longint unsigned                ret_order       [NumQueues] [$];
  int                             ret_len         [NumQueues] [$];
  int                             serving         [NumQueues];
  int                             serve_q         [        $];
  int                             serve_len       [        $];
  longint unsigned                serve_order     [        $];
  longint unsigned                serve_due       [        $];

  // Every decision and every start, for the DWRR checks
  longint unsigned                log_pop_cycle   [        $];
  int                             log_pop_queue   [        $];
  int                             log_pop_len     [        $];
  bit                             log_pop_serve   [        $];
  longint unsigned                log_start_cycle [        $];
  int                             log_start_queue [        $];
  int                             log_start_len   [        $];
  bit                             log_start_served[        $];
  int                             returned        [NumQueues];
  int                             paused_issues;
  int                             hold_pct        [NumQueues];
  int                             hold_left       [NumQueues];
  int                             hold_cycles;
  int                             held_pops;
  bit                             check_strict;
  int                             strict_passes;
  bit                             check_turns;
  int                             owed;
  int                             held_turns;
  int                             kept_turns;
  int                             onset_pops;
  logic            [NumPrios-1:0] paused_before;

  task automatic fail(input string text);
    $display("ERROR: %s", text);
    failures++;
    if (failures > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  function automatic bit held(input int q);
    return |(port_cfg.queue_prios[q] & paused) && !(|(port_cfg.queue_prios[q] & drain));
  endfunction

  // Insert a returned frame into its queue's store in pop order
  task automatic store_return(input int q, input longint unsigned order, input int len);
    int at = ret_order[q].size();
    for (int k = ret_order[q].size() - 1; k >= 0; k--) begin
      if (ret_order[q][k] > order) begin
        at = k;
      end
    end
    ret_order[q].insert(at, order);
    ret_len[q].insert(at, len);
    returned[q]++;
  endtask

  // Queue manager, window, return store and link models
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle         <= 0;
      nonempty      <= '0;
      pop_hold      <= '0;
      pop_rsp_valid <= 1'b0;
      pop_rsp       <= '0;
      pick_len_valid <= 1'b0;
      pick_len      <= '0;
      ret_pending   <= '0;
      served_valid  <= 1'b0;
      served_len    <= '0;
      served_queue  <= '0;
      window_free   <= WinCountBits'(Cfg.window_frames);
      free_count = Cfg.window_frames;
      resp_queue.delete();
      resp_len.delete();
      resp_due.delete();
      win_arrival.delete();
      win_len.delete();
      win_queue.delete();
      win_order.delete();
      win_served.delete();
      serve_q.delete();
      serve_len.delete();
      serve_order.delete();
      serve_due.delete();
      for (int k = 0; k < NumQueues; k++) begin
        ret_order[k].delete();
        ret_len[k].delete();
        serving[k]   = 0;
        returned[k]  = 0;
        hold_left[k] = 0;
      end
      owed = -1;
      last_due = 0;
      link_free_at = 0.0;
      pop_order = 0;
      paused_before = '0;
    end else begin
      int arrivals;
      int takes;
      int q;
      int len;
      longint unsigned due;
      pop_rsp_t rsp;
      logic [NumQueues-1:0] next_nonempty;
      logic [NumQueues-1:0] next_pending;
      logic [NumQueues-1:0] next_hold;
      cycle <= cycle + 1;

      // check that a held queue is never popped
      if (pop_valid && pop_hold[pop_req.queue_id]) begin
        held_pops++;
        fail($sformatf("queue %0d popped under pop_hold at cycle %0d", pop_req.queue_id, cycle));
      end
      if (nonempty[0] && pop_hold[0]) begin
        hold_cycles++;
      end

      // check that strict queue 5 never passes queue 0 while 0 holds frames
      if (check_strict && pop_valid && pop_req.queue_id == QueueBits'(5) && nonempty[0]) begin
        strict_passes++;
        fail($sformatf("strict queue 5 popped ahead of queue 0 at cycle %0d", cycle));
      end

      // Check that a DWRR queue decided under hold keeps its turn. The turn ends at the
      // queue's next pop, or earlier when the queue runs out of credit or frames.
      if (check_turns) begin
        if (owed >= 0 && (pop_valid || serve_valid)) begin
          q = pop_valid ? int'(pop_req.queue_id) : int'(serve_queue);
          if (q == owed) begin
            kept_turns++;
          end else if (u_dut.credit[owed] && nonempty[owed]) begin
            fail($sformatf("queue %0d popped in the turn of held queue %0d at cycle %0d", q, owed,
                           cycle));
          end
          owed = -1;
        end
        if (owed >= 0 && !(u_dut.credit[owed] && nonempty[owed])) begin
          owed = -1;
        end
        if (u_dut.decide && !u_dut.cnp_pick && !u_dut.strict_any && !pop_valid && !serve_valid
            && pop_hold[u_dut.pick]) begin
          if (owed < 0) begin
            held_turns++;
          end
          owed = int'(u_dut.pick);
        end
      end

      // check that no queue is picked in a cycle its priority is paused
      if (pop_valid && held(int'(pop_req.queue_id))) begin
        paused_issues++;
        fail($sformatf("queue %0d popped while paused at cycle %0d", pop_req.queue_id, cycle));
      end
      if (serve_valid && held(int'(serve_queue))) begin
        paused_issues++;
        fail($sformatf("queue %0d served while paused at cycle %0d", serve_queue, cycle));
      end
      // count onsets at which the scheduler had picked the queue the pause takes
      if (paused[3] && !paused_before[3] && u_dut.decide && int'(u_dut.pick) == 3) begin
        onset_pops++;
      end
      paused_before = paused;

      // take a pop, draw its length and name it in the next cycle as the pick does
      pick_len_valid <= pop_valid;
      if (pop_valid) begin
        q   = int'(pop_req.queue_id);
        len = len_min[q] + int'($urandom_range(0, len_max[q] - len_min[q]));
        due = cycle + PopLatency + longint'($urandom_range(0, 1));
        pick_len <= LenBits'(len);
        if (remaining[q] == 0) begin
          fail($sformatf("pop of empty queue %0d at cycle %0d", q, cycle));
        end else begin
          remaining[q]--;
        end
        if (due <= last_due) begin
          due = last_due + 1;
        end
        last_due = due;
        resp_queue.push_back(q);
        resp_len.push_back(len);
        resp_due.push_back(due);
        pop_cycle[q].push_back(cycle);
        pop_wire[q].push_back(len + WireExtra);
        log_pop_cycle.push_back(cycle);
        log_pop_queue.push_back(q);
        log_pop_len.push_back(len);
        log_pop_serve.push_back(1'b0);
      end
      for (int q = 0; q < NumQueues; q++) begin
        next_nonempty[q] = remaining[q] > 0;
      end
      nonempty <= next_nonempty;

      // Hold a queue for 1 to 4 cycles after some of its pops, as the queue manager does while a
      // sub-list head is read from its pool
      for (int k = 0; k < NumQueues; k++) begin
        if (hold_left[k] > 0) begin
          hold_left[k]--;
        end
      end
      if (pop_valid && $urandom_range(99) < hold_pct[pop_req.queue_id]) begin
        hold_left[pop_req.queue_id] = $urandom_range(1, 4);
      end
      for (int k = 0; k < NumQueues; k++) begin
        next_hold[k] = (hold_left[k] > 0) && next_nonempty[k];
      end
      pop_hold <= next_hold;

      // take a serve from the return store
      if (serve_valid) begin
        q = int'(serve_queue);
        if (ret_len[q].size() == 0) begin
          fail($sformatf("serve of queue %0d with an empty return store at cycle %0d", q, cycle));
        end else begin
          serve_q.push_back(q);
          serve_len.push_back(ret_len[q].pop_front());
          serve_order.push_back(ret_order[q].pop_front());
          serve_due.push_back(cycle + ServeLatency);
          serving[q]++;
          log_pop_cycle.push_back(cycle);
          log_pop_queue.push_back(q);
          log_pop_len.push_back(serve_len[$]);
          log_pop_serve.push_back(1'b1);
        end
      end

      // The window takes the responses that the scheduler sees in this cycle
      arrivals = 0;
      if (pop_rsp_valid) begin
        win_arrival.push_back(cycle);
        win_len.push_back(int'(pop_rsp.desc.len));
        win_queue.push_back(int'(pop_rsp.desc.queue_id));
        win_order.push_back(pop_order);
        win_served.push_back(1'b0);
        pop_order++;
        arrivals++;
      end
      if (served_valid) begin
        win_arrival.push_back(cycle);
        win_len.push_back(int'(served_len));
        win_queue.push_back(int'(served_queue));
        win_order.push_back(serve_order.pop_front());
        win_served.push_back(1'b1);
        serving[int'(served_queue)]--;
        arrivals++;
      end

      // return one serve when it is due
      if (serve_due.size() != 0 && serve_due[0] <= cycle) begin
        served_valid <= 1'b1;
        served_queue <= QueueBits'(serve_q.pop_front());
        served_len   <= LenBits'(serve_len.pop_front());
        void'(serve_due.pop_front());
      end else begin
        served_valid <= 1'b0;
      end

      // return one pop response when it is due
      if (resp_due.size() != 0 && resp_due[0] <= cycle) begin
        rsp = '0;
        rsp.desc.queue_id = QueueBits'(resp_queue.pop_front());
        rsp.desc.len = LenBits'(resp_len.pop_front());
        void'(resp_due.pop_front());
        pop_rsp_valid <= 1'b1;
        pop_rsp       <= rsp;
      end else begin
        pop_rsp_valid <= 1'b0;
      end

      // Return the head frame at the gate while its queue is paused or has returned frames,
      // otherwise start it on the link
      takes = 0;
      if (win_arrival.size() != 0 && win_arrival[0] + StartLatency <= cycle) begin
        q = win_queue[0];
        if (held(q) || (!win_served[0] && (ret_len[q].size() != 0 || serving[q] != 0))) begin
          store_return(q, win_order[0], win_len[0]);
          takes = 1;
        end else if (link_free_at <= real'(cycle)) begin
          if (link_free_at < real'(cycle) - 1.0) begin
            link_free_at = real'(cycle);
          end
          link_free_at += real'(win_len[0] + WireExtra) / link_rate;
          log_start_cycle.push_back(cycle);
          log_start_queue.push_back(q);
          log_start_len.push_back(win_len[0]);
          log_start_served.push_back(win_served[0]);
          takes = 1;
        end
        if (takes != 0) begin
          void'(win_arrival.pop_front());
          void'(win_len.pop_front());
          void'(win_queue.pop_front());
          void'(win_order.pop_front());
          void'(win_served.pop_front());
        end
      end
      free_count = free_count - arrivals + takes;
      if (free_count < 0) begin
        fail($sformatf("window overflow at cycle %0d", cycle));
      end
      window_free <= WinCountBits'(free_count);
      for (int k = 0; k < NumQueues; k++) begin
        next_pending[k] = ret_len[k].size() != 0;
      end
      ret_pending <= next_pending;
    end
  end

  // Encode a rate in bytes per cycle as a 4-bit exponent and a 12-bit mantissa
  function automatic logic [15:0] rate_code(input real bytes_per_cycle);
    real x = bytes_per_cycle * real'(64'd1 << 21);
    int  exponent = 0;
    int  mantissa;
    while (exponent < 15 && x / real'(64'd1 << exponent) >= 4096.0) begin
      exponent++;
    end
    mantissa = int'($floor(x / real'(64'd1 << exponent) + 0.5));
    if (mantissa >= 4096) begin
      exponent++;
      mantissa = int'($floor(x / real'(64'd1 << exponent) + 0.5));
    end
    return {4'(exponent), 12'(mantissa)};
  endfunction

  function automatic real gbps_to_bytes(input real gbps);
    return gbps * 1.0e3 / 8.0 / ClockMhz;
  endfunction

  // Decode a rate field into bytes per cycle, M x 2^E / 2^21
  function automatic real code_rate(input logic [15:0] code);
    return real'(code[11:0]) * real'(64'd1 << code[15:12]) / real'(64'd1 << 21);
  endfunction

  // Load the register reset values and the settings every test starts from
  task automatic default_cfg();
    port_cfg = '0;
    for (int q = 0; q < NumQueues; q++) begin
      port_cfg.quantum[q] = 16'd2048;
      if (q < McQueueBase) begin
        port_cfg.queue_prios[q] = NumPrios'(1) << q;
      end else if (q < CnpQueue) begin
        port_cfg.queue_prios[q] = NumPrios'(3) << (2 * (q - McQueueBase));
      end
    end
  endtask

  task automatic restart(input real link_gbps = 0.0);
    rst_n  <= 1'b0;
    paused <= '0;
    drain  <= '0;
    @(posedge clk);
    link_rate = (link_gbps > 0.0) ? gbps_to_bytes(link_gbps) : LinkBytes;
    check_strict = 1'b0;
    check_turns  = 1'b0;
    for (int q = 0; q < NumQueues; q++) begin
      remaining[q] = 0;
      hold_pct[q]  = 0;
      len_min[q]   = 60;
      len_max[q]   = 60;
      pop_cycle[q].delete();
      pop_wire[q].delete();
    end
    log_pop_cycle.delete();
    log_pop_queue.delete();
    log_pop_len.delete();
    log_pop_serve.delete();
    log_start_cycle.delete();
    log_start_queue.delete();
    log_start_len.delete();
    log_start_served.delete();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
  endtask

  // Wire bytes per cycle of a queue between two of its pops
  function automatic real pop_rate(input int q, input int first, input int frames);
    longint unsigned bytes = 0;
    for (int k = first; k < first + frames; k++) begin
      bytes += longint'(pop_wire[q][k]);
    end
    return real'(bytes) / real'(pop_cycle[q][first+frames] - pop_cycle[q][first]);
  endfunction

  // Shape one backlogged queue and compare its rate with the setting
  task automatic rate_point(input string name, input int q, input real gbps, input int min_len,
                            input int max_len, input int frames, input int burst,
                            input bit port_level, input real link_gbps = 0.0);
    real want = gbps_to_bytes(gbps);
    logic [15:0] code = rate_code(want);
    real model = code_rate(code);
    real seen;
    real error;
    real set_error;
    real capacity;
    longint unsigned limit;
    longint unsigned settle;
    int first;
    restart(link_gbps);
    default_cfg();
    if (port_level) begin
      port_cfg.port_shaper_en    = 1'b1;
      port_cfg.port_shaper_rate  = code;
      port_cfg.port_shaper_burst = 20'(burst);
    end else begin
      port_cfg.shaper_en[q]    = 1'b1;
      port_cfg.shaper_rate[q]  = code;
      port_cfg.shaper_burst[q] = 20'(burst);
    end
    len_min[q] = min_len;
    len_max[q] = max_len;
    $display(
        "%s: %0.4f Gb/s is %0.7f B/cycle, code 0x%04h, burst %0d, %0d frames of %0d to %0d bytes, link %0.3f B/cycle",
        name, gbps, want, code, burst, frames, min_len, max_len, link_rate);
    // Start measuring once the full bucket has surely run down at the bench's pop capacity.
    // A link at the shaper's rate never spends the burst, so its rate is measured after a
    // fixed run-in.
    capacity = 0.5 * real'(min_len + WireExtra);
    if (capacity > link_rate) begin
      capacity = link_rate;
    end
    if (capacity < want) begin
      fail($sformatf("%s: the bench cannot carry %0.3f B/cycle", name, want));
      return;
    end
    if (capacity > 1.001 * want) begin
      settle = cycle + longint'(2.0 * real'(burst) / (capacity - want));
    end else begin
      settle = cycle + 20000;
    end
    remaining[q] = 1000000;
    limit = settle + longint'(real'(SkipFrames + frames) * real'(max_len + WireExtra) / want)
        + 100000;
    first = -1;
    while (cycle < limit) begin
      repeat (1000) @(posedge clk);
      if (first < 0) begin
        foreach (pop_cycle[q][k]) begin
          if (first < 0 && k >= SkipFrames && pop_cycle[q][k] >= settle) begin
            first = k;
          end
        end
      end
      if (first >= 0 && pop_cycle[q].size() > first + frames) begin
        break;
      end
    end
    if (first < 0 || pop_cycle[q].size() <= first + frames) begin
      fail($sformatf("%s: only %0d pops by cycle %0d", name, pop_cycle[q].size(), cycle));
      return;
    end
    seen      = pop_rate(q, first, frames);
    error     = (seen - model) / model;
    set_error = (seen - want) / want;
    $display(
        "measure: %s rate %0.4f Gb/s (%0.7f B/cycle) against %0.7f B/cycle of the code, error %0.4f%% (%0.4f%% from %0.4f Gb/s set) over %0d frames",
        name, seen * 8.0 * ClockMhz / 1.0e3, seen, model, 100.0 * error, 100.0 * set_error, gbps,
        frames);
    if (error > Tolerance || error < -Tolerance) begin
      fail($sformatf("%s: rate error %0.4f%% beyond 0.1%%", name, 100.0 * error));
    end
  endtask

  // A strict queue waiting for tokens leaves the port to the DWRR queues
  task automatic strict_shaped();
    int total;
    restart();
    default_cfg();
    port_cfg.strict[0]       = 1'b1;
    port_cfg.shaper_en[0]    = 1'b1;
    port_cfg.shaper_rate[0]  = rate_code(gbps_to_bytes(1.0));
    port_cfg.shaper_burst[0] = 20'd0;
    remaining[0]             = 100000;
    remaining[1]             = 100000;
    $display("strict_shaped: strict queue 0 shaped to 1 Gb/s beside DWRR queue 1");
    repeat (20000) @(posedge clk);
    total = pop_cycle[0].size() + pop_cycle[1].size();
    $display("measure: strict_shaped queue 0 %0d pops, queue 1 %0d pops in 20000 cycles",
             pop_cycle[0].size(), pop_cycle[1].size());
    if (pop_cycle[1].size() < 5000) begin
      fail("strict_shaped: the DWRR queue was held back by the shaped strict queue");
    end
    if (pop_cycle[0].size() < 70 || pop_cycle[0].size() > 110) begin
      fail("strict_shaped: the strict queue did not follow its 1 Gb/s rate");
    end
    if (total == 0) begin
      fail("strict_shaped: no pops");
    end
  endtask

  // A draining queue leaves while paused and ignores its shaper
  task automatic drain_unshaped();
    restart();
    default_cfg();
    port_cfg.shaper_en[2]    = 1'b1;
    port_cfg.shaper_rate[2]  = rate_code(gbps_to_bytes(0.1));
    port_cfg.shaper_burst[2] = 20'd0;
    port_cfg.port_shaper_en  = 1'b1;
    port_cfg.port_shaper_rate = rate_code(gbps_to_bytes(0.1));
    remaining[2] = 100000;
    remaining[3] = 100000;
    paused <= 8'b0000_1100;
    $display("drain_unshaped: queues 2 and 3 paused, queue 2 shaped to 100 Mb/s");
    repeat (2000) @(posedge clk);
    if (pop_cycle[2].size() > 2 || pop_cycle[3].size() != 0) begin
      fail($sformatf(
           "drain_unshaped: %0d and %0d pops from paused queues",
           pop_cycle[2].size(),
           pop_cycle[3].size()
           ));
    end
    drain <= 8'b0000_0100;
    pop_cycle[2].delete();
    repeat (4000) @(posedge clk);
    $display("measure: drain_unshaped queue 2 %0d pops in 4000 draining cycles, queue 3 %0d",
             pop_cycle[2].size(), pop_cycle[3].size());
    if (pop_cycle[2].size() < 1000) begin
      fail("drain_unshaped: the draining queue was held back");
    end
    if (pop_cycle[3].size() != 0) begin
      fail("drain_unshaped: a paused queue that does not drain was popped");
    end
  endtask

  // A quantum below 64 serves its queue as 64 would
  task automatic small_quantum();
    longint unsigned bytes[2];
    real share;
    real want;
    restart();
    default_cfg();
    port_cfg.quantum[0] = 16'd0;
    port_cfg.quantum[1] = 16'd1024;
    len_min[0] = 60;
    len_max[0] = 60;
    len_min[1] = 60;
    len_max[1] = 60;
    remaining[0] = 100000;
    remaining[1] = 100000;
    $display("small_quantum: queue 0 quantum 0, queue 1 quantum 1024");
    repeat (40000) @(posedge clk);
    for (int q = 0; q < 2; q++) begin
      bytes[q] = 0;
      foreach (pop_wire[q][k]) bytes[q] += longint'(pop_wire[q][k] - WireExtra);
    end
    share = real'(bytes[0]) / real'(bytes[0] + bytes[1]);
    want  = 64.0 / (64.0 + 1024.0);
    $display("measure: small_quantum queue 0 share %0.4f of bytes, %0.4f expected", share, want);
    if (share < 0.75 * want || share > 1.25 * want) begin
      fail("small_quantum: queue 0 share is not that of a 64-byte quantum");
    end
  endtask

  // Two shaped queues under a slower port shaper
  task automatic port_pair(input string name, input real queue_gbps, input real port_gbps,
                           input int len, input int queue_burst, input int port_burst,
                           input real link_gbps, input int frames);
    real want = gbps_to_bytes(port_gbps);
    real seen;
    real error;
    real share;
    longint unsigned settle;
    longint unsigned from_cycle;
    longint unsigned to_cycle;
    longint unsigned bytes[2];
    int counted;
    int first;
    restart(link_gbps);
    default_cfg();
    for (int q = 0; q < 2; q++) begin
      port_cfg.shaper_en[q]    = 1'b1;
      port_cfg.shaper_rate[q]  = rate_code(gbps_to_bytes(queue_gbps));
      port_cfg.shaper_burst[q] = 20'(queue_burst);
      len_min[q]               = len;
      len_max[q]               = len;
      remaining[q]             = 1000000;
    end
    port_cfg.port_shaper_en    = 1'b1;
    port_cfg.port_shaper_rate  = rate_code(want);
    port_cfg.port_shaper_burst = 20'(port_burst);
    $display(
        "%s: queues 0 and 1 at %0.2f Gb/s (0x%04h) under a port shaper of %0.2f Gb/s (0x%04h), %0d-byte frames, link %0.3f B/cycle",
        name, queue_gbps, port_cfg.shaper_rate[0], port_gbps, port_cfg.port_shaper_rate, len,
        link_rate);
    settle = cycle + longint'(2.0 * real'(port_burst + 2 * queue_burst) / (link_rate - want))
        + 1000;
    while (cycle < settle) @(posedge clk);
    first = log_pop_cycle.size() + SkipFrames;
    while (log_pop_cycle.size() <= first + frames) @(posedge clk);
    from_cycle = log_pop_cycle[first];
    to_cycle = log_pop_cycle[first+frames];
    bytes[0] = 0;
    bytes[1] = 0;
    counted = 0;
    for (int k = first; k < first + frames; k++) begin
      if (log_pop_queue[k] < 2) begin
        bytes[log_pop_queue[k]] += longint'(log_pop_len[k] + WireExtra);
        counted++;
      end
    end
    if (counted != frames) begin
      fail($sformatf("%s: %0d pops of other queues", name, frames - counted));
    end
    seen  = real'(bytes[0] + bytes[1]) / real'(to_cycle - from_cycle);
    error = (seen - want) / want;
    share = real'(bytes[0]) / real'(bytes[0] + bytes[1]);
    $display(
        "measure: %s port rate %0.4f Gb/s against %0.4f Gb/s set, error %0.4f%% over %0d frames, queue 0 share %0.4f",
        name, seen * 8.0 * ClockMhz / 1.0e3, port_gbps, 100.0 * error, frames, share);
    if (error > Tolerance || error < -Tolerance) begin
      fail($sformatf("%s: rate error %0.4f%% beyond 0.1%%", name, 100.0 * error));
    end
    if (share < 0.45 || share > 0.55) begin
      fail($sformatf("%s: queue 0 share %0.4f where equal quanta give 0.5", name, share));
    end
  endtask

  // Two DWRR queues, the first paused again and again. The shares of the bytes popped while
  // both queues take part follow the quanta. The bytes that start between the pauses are
  // compared with the shares the rule gives once the frames returned at the previous pause
  // are counted.
  task automatic dwrr_pause(input string name, input int gap, input int rounds,
                            input real tolerance);
    int first_queue = 3;
    int second_queue = 5;
    int first_quantum = 128;
    int second_quantum = 256;
    int pause_cycles;
    int skip = Cfg.window_frames;
    longint unsigned pause_stop[$];
    longint unsigned pause_end[$];
    longint unsigned charged[2];
    longint unsigned counted_bytes[2];
    longint unsigned served_bytes;
    int counted_frames;
    int served_frames;
    real weight;
    real share;
    real start_share;
    real rule_share;
    real popped_share;
    restart(25.0);
    default_cfg();
    port_cfg.quantum[first_queue]  = 16'(first_quantum);
    port_cfg.quantum[second_queue] = 16'(second_quantum);
    len_min[first_queue]           = 64;
    len_max[first_queue]           = 64;
    len_min[second_queue]          = 64;
    len_max[second_queue]          = 64;
    remaining[first_queue]         = 1000000;
    remaining[second_queue]        = 1000000;
    weight                         = real'(first_quantum) / real'(first_quantum + second_quantum);
    // Time 60 quanta of 512 bits at 25 Gb/s in core cycles.
    pause_cycles                   = int'($ceil(60.0 * 512.0 / 25.0 * ClockMhz / 1.0e3));
    $display(
        "%s: quanta %0d and %0d on queues %0d and %0d, priority 3 paused %0d times for %0d cycles every %0d cycles",
        name, first_quantum, second_quantum, first_queue, second_queue, rounds, pause_cycles,
        gap + pause_cycles);
    repeat (2000) @(posedge clk);
    for (int round = 0; round < rounds; round++) begin
      paused <= 8'h08;
      @(posedge clk);
      pause_stop.push_back(cycle);
      repeat (pause_cycles - 1) @(posedge clk);
      paused <= 8'h00;
      @(posedge clk);
      pause_end.push_back(cycle);
      repeat (gap - 1) @(posedge clk);
    end
    paused <= 8'h00;
    repeat (500) @(posedge clk);

    // DWRR charges of the frames popped while both queues take part
    charged[0] = 0;
    charged[1] = 0;
    foreach (log_pop_cycle[k]) begin
      for (int round = 0; round + 1 < rounds; round++) begin
        if (!log_pop_serve[k] && log_pop_cycle[k] >= pause_end[round]
            && log_pop_cycle[k] < pause_stop[round+1]) begin
          charged[log_pop_queue[k]==first_queue?0 : 1] += longint'(log_pop_len[k]);
        end
      end
    end
    share = real'(charged[0]) / real'(charged[0] + charged[1]);

    // Started bytes between the pauses, less the first window of frames
    counted_bytes[0] = 0;
    counted_bytes[1] = 0;
    served_bytes = 0;
    counted_frames = 0;
    served_frames = 0;
    for (int round = 0; round + 1 < rounds; round++) begin
      int seen = 0;
      foreach (log_start_cycle[k]) begin
        if (log_start_cycle[k] >= pause_end[round] && log_start_cycle[k] < pause_stop[round+1])
        begin
          if (seen >= skip) begin
            counted_bytes[log_start_queue[k]==first_queue?0 : 1] += longint'(log_start_len[k]);
            counted_frames++;
            if (log_start_served[k]) begin
              served_bytes += longint'(log_start_len[k]);
              served_frames++;
            end
          end
          seen++;
        end
      end
    end
    start_share = real'(counted_bytes[0]) / real'(counted_bytes[0] + counted_bytes[1]);
    popped_share = real'(counted_bytes[0] - served_bytes)
        / real'(counted_bytes[0] + counted_bytes[1] - served_bytes);
    rule_share = (real'(served_bytes) + weight * real'(counted_bytes[0] + counted_bytes[1]
        - served_bytes)) / real'(counted_bytes[0] + counted_bytes[1]);
    $display(
        "measure: %s popped bytes while both take part, queue %0d share %0.4f, quanta give %0.4f",
        name, first_queue, share, weight);
    $display(
        "measure: %s started bytes between pauses after %0d frames, queue %0d share %0.4f (%0d frames, %0d of them returned at a pause), rule gives %0.4f, without the returned frames %0.4f",
        name, skip, first_queue, start_share, counted_frames, served_frames, rule_share,
        popped_share);
    $display("measure: %s %0d frames of queue %0d returned by %0d pauses", name,
             returned[first_queue], first_queue, rounds);
    if (returned[first_queue] == 0) begin
      fail($sformatf("%s: no frame was returned, the case is not reached", name));
    end
    if (share < weight - tolerance || share > weight + tolerance) begin
      fail($sformatf(
           "%s: popped share %0.4f, quanta give %0.4f +- %0.3f", name, share, weight, tolerance));
    end
    if (start_share < rule_share - tolerance || start_share > rule_share + tolerance) begin
      fail($sformatf(
           "%s: started share %0.4f, rule gives %0.4f +- %0.3f",
           name,
           start_share,
           rule_share,
           tolerance
           ));
    end
  endtask

  // Pauses that begin while their queue is being popped
  task automatic pause_onset();
    int onsets = 0;
    restart();
    default_cfg();
    remaining[3] = 1000000;
    remaining[4] = 1000000;
    paused_issues = 0;
    onset_pops = 0;
    $display(
        "pause_onset: priority 3 paused for 1 to 20 cycles at random while queues 3 and 4 pop");
    repeat (200) @(posedge clk);
    for (int k = 0; k < 400; k++) begin
      repeat ($urandom_range(1, 20)) @(posedge clk);
      paused <= 8'h08;
      onsets++;
      repeat ($urandom_range(1, 20)) @(posedge clk);
      paused <= 8'h00;
    end
    repeat (100) @(posedge clk);
    $display(
        "measure: pause_onset %0d onsets, %0d picks of queue 3 in the first cycle of a pause, %0d pops or serves while paused, %0d frames returned",
        onsets, onset_pops, paused_issues, returned[3]);
    if (onset_pops == 0) begin
      fail("pause_onset: queue 3 was never popped next to an onset, the case is not reached");
    end
  endtask

  // Strict queues 0 and 5, queue 0 in short bursts and often under pop_hold
  task automatic strict_hold();
    restart();
    default_cfg();
    port_cfg.strict[0] = 1'b1;
    port_cfg.strict[5] = 1'b1;
    remaining[5]       = 1000000;
    hold_pct[0]        = 60;
    hold_cycles        = 0;
    held_pops          = 0;
    strict_passes      = 0;
    check_strict       = 1'b1;
    $display("strict_hold: strict queues 0 and 5, queue 0 in bursts of 1 to 4 frames, held after 60%% of its pops");
    for (int k = 0; k < 500; k++) begin
      remaining[0] += $urandom_range(1, 4);
      repeat ($urandom_range(10, 40)) @(posedge clk);
    end
    check_strict = 1'b0;
    $display(
        "measure: strict_hold %0d pops of queue 0, %0d of queue 5, %0d cycles of queue 0 held, %0d pops of queue 5 ahead of queue 0, %0d pops under hold",
        pop_cycle[0].size(), pop_cycle[5].size(), hold_cycles, strict_passes, held_pops);
    if (hold_cycles == 0 || pop_cycle[0].size() == 0 || pop_cycle[5].size() == 0) begin
      fail("strict_hold: queue 0 was never held beside a popping queue 5, the case is not reached");
    end
  endtask

  // Two DWRR queues, the first often under pop_hold
  task automatic dwrr_hold();
    longint unsigned bytes[2];
    real share;
    restart();
    default_cfg();
    remaining[3] = 1000000;
    remaining[5] = 1000000;
    hold_pct[3]  = 50;
    held_turns   = 0;
    kept_turns   = 0;
    held_pops    = 0;
    owed         = -1;
    check_turns  = 1'b1;
    $display("dwrr_hold: DWRR queues 3 and 5 with equal quanta, queue 3 held after half its pops");
    repeat (20000) @(posedge clk);
    check_turns = 1'b0;
    bytes[0] = 0;
    bytes[1] = 0;
    foreach (pop_wire[3][k]) bytes[0] += longint'(pop_wire[3][k]);
    foreach (pop_wire[5][k]) bytes[1] += longint'(pop_wire[5][k]);
    share = real'(bytes[0]) / real'(bytes[0] + bytes[1]);
    $display(
        "measure: dwrr_hold %0d turns of queue 3 decided under hold, %0d kept, %0d pops under hold, queue 3 share %0.4f of bytes",
        held_turns, kept_turns, held_pops, share);
    if (held_turns == 0 || kept_turns == 0) begin
      fail("dwrr_hold: queue 3 was never decided under hold, the case is not reached");
    end
    if (share < 0.45 || share > 0.55) begin
      fail($sformatf("dwrr_hold: queue 3 share %0.4f where equal quanta give 0.5", share));
    end
  endtask

  // Short frames at the rates that need several frames in flight, queue and port shapers
  task automatic short_sweep();
    real rates[5] = '{30.0, 35.0, 40.0, 50.0, 100.0};
    int bursts[2] = '{9236, 30000};
    foreach (bursts[b]) begin
      foreach (rates[r]) begin
        rate_point($sformatf("short_%0dg_b%0d", int'(rates[r]), bursts[b]), 6, rates[r], 60, 60,
                   2000, bursts[b], 1'b0, 100.0);
      end
    end
    rate_point("short_25g_b9236_at_25g", 7, 25.0, 60, 60, 2000, 9236, 1'b0, 25.0);
    rate_point("short_port_30g_b9236", 5, 30.0, 60, 60, 2000, 9236, 1'b1, 100.0);
    rate_point("short_port_50g_b9236", 5, 50.0, 60, 60, 2000, 9236, 1'b1, 100.0);
    rate_point("short_port_100g_b9236", 5, 100.0, 60, 60, 2000, 9236, 1'b1, 100.0);
  endtask

  initial begin
    failures  = 0;
    paused_issues = 0;
    onset_pops = 0;
    check_strict = 1'b0;
    check_turns = 1'b0;
    owed = -1;
    pfc_start = 1'b0;
    paused    = '0;
    drain    = '0;
    default_cfg();
    for (int q = 0; q < NumQueues; q++) begin
      remaining[q] = 0;
    end

    if (ShortSweep) begin
      short_sweep();
    end else begin
      rate_point("line_100g_1500", 0, 100.0, 1500, 1500, 1000, 65536, 1'b0);
      rate_point("line_100g_60", 0, 100.0, 60, 60, 2000, 40000, 1'b0);
      rate_point("line_100g_60_at_100g", 0, 100.0, 60, 60, 2000, 40000, 1'b0, 100.0);
      rate_point("line_10g_1000", 4, 10.0, 1000, 1000, 1000, 9236, 1'b0);
      rate_point("pct1_100g_60", 1, 1.0, 60, 60, 1000, 0, 1'b0);
      rate_point("pct1_10g_60", 12, 0.1, 60, 60, 1000, 0, 1'b0);
      rate_point("pct1_10g_60_at_10g", 2, 0.1, 60, 60, 1000, 10000, 1'b0, 10.0);
      rate_point("pct1_25g_60_at_25g", 2, 0.25, 60, 60, 1000, 10000, 1'b0, 25.0);
      rate_point("10g_mixed_at_25g", 3, 10.0, 60, 1514, 2000, 10000, 1'b0, 25.0);
      rate_point("4g_mixed_at_10g", 1, 4.0, 60, 1514, 2000, 10000, 1'b0, 10.0);
      rate_point("odd_37g_mixed", 9, 37.0, 60, MaxStream, 2000, 20000, 1'b0);
      rate_point("port_40g_mixed", 5, 40.0, 60, 1500, 2000, 20000, 1'b1);
      port_pair("port_12g5_two_10g_508", 10.0, 12.5, 508, 10000, 20000, 25.0, 2000);
      rate_point("short_75g_b30000", 6, 75.0, 60, 60, 2000, 30000, 1'b0, 100.0);
      rate_point("short_75g_b9236", 7, 75.0, 60, 60, 2000, 9236, 1'b0, 100.0);
      dwrr_pause("dwrr_pause_short_gaps", 700, 16, 0.02);
      dwrr_pause("dwrr_pause_long_gaps", 5000, 8, 0.02);
      pause_onset();
      strict_shaped();
      drain_unshaped();
      small_quantum();
      strict_hold();
      dwrr_hold();

      $display("pfc: started");
      pfc_start = 1'b1;
      wait (pfc_done);
      failures += pfc_failures;
    end

    if (failures != 0) begin
      $fatal(1, "tb_sched: %0d errors", failures);
    end
    $display("tb_sched: all checks passed");
    $display("PASS");
    $finish;
  end

endmodule
