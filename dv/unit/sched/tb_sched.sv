// Scheduler unit testbench

module tb_sched;
  import krn_pkg::*;

  localparam krn_cfg_t Cfg = KrnCfgBuild;
  `include "krn_params.svh"
  `include "krn_types.svh"

  localparam int unsigned WinCountBits = krn_window_count_bits(Cfg);
  localparam int unsigned PopLatency = 4;
  localparam int unsigned StartLatency = 10;
  localparam int unsigned LinkBytes = 64;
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
  logic          [    NumPrios-1:0] paused;
  logic          [    NumPrios-1:0] drain;
  logic          [WinCountBits-1:0] window_free;
  logic          [   NumQueues-1:0] ret_pending;
  logic                             pop_valid;
  pop_req_t                         pop_req;
  logic                             pop_rsp_valid;
  pop_rsp_t                         pop_rsp;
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
      .paused       (paused),
      .drain        (drain),
      .window_free  (window_free),
      .ret_pending  (ret_pending),
      .pop_valid    (pop_valid),
      .pop_req      (pop_req),
      .pop_rsp_valid(pop_rsp_valid),
      .pop_rsp      (pop_rsp),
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

  // No frame is returned at a gate in this bench.
  assign ret_pending  = '0;
  assign served_valid = 1'b0;
  assign served_len   = '0;
  assign served_queue = '0;

  // Bench state
  longint unsigned cycle;
  int              failures;
  int              remaining    [NumQueues];
  int              len_min      [NumQueues];
  int              len_max      [NumQueues];
  longint unsigned pop_cycle    [NumQueues] [$];
  int              pop_wire     [NumQueues] [$];
  int              resp_queue   [        $];
  int              resp_len     [        $];
  longint unsigned resp_due     [        $];
  longint unsigned last_due;
  longint unsigned win_arrival  [        $];
  int              win_wire     [        $];
  longint unsigned link_free_at;
  int              free_count;

  task automatic fail(input string text);
    $display("ERROR: %s", text);
    failures++;
    if (failures > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  // Queue manager, window and link models
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle         <= 0;
      nonempty      <= '0;
      pop_rsp_valid <= 1'b0;
      pop_rsp       <= '0;
      window_free   <= WinCountBits'(Cfg.window_frames);
      free_count = Cfg.window_frames;
      resp_queue.delete();
      resp_len.delete();
      resp_due.delete();
      win_arrival.delete();
      win_wire.delete();
      last_due = 0;
      link_free_at = 0;
    end else begin
      int arrivals;
      int takes;
      int q;
      int len;
      longint unsigned due;
      pop_rsp_t rsp;
      logic [NumQueues-1:0] next_nonempty;
      cycle <= cycle + 1;

      // take a pop and draw its length
      if (pop_valid) begin
        q   = int'(pop_req.queue_id);
        len = len_min[q] + int'($urandom_range(0, len_max[q] - len_min[q]));
        due = cycle + PopLatency + longint'($urandom_range(0, 1));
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
      end
      for (int q = 0; q < NumQueues; q++) begin
        next_nonempty[q] = remaining[q] > 0;
      end
      nonempty <= next_nonempty;

      // The window takes the response that the scheduler sees in this cycle
      arrivals = 0;
      if (pop_rsp_valid) begin
        win_arrival.push_back(cycle);
        win_wire.push_back(int'(pop_rsp.desc.len) + WireExtra);
        arrivals = 1;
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

      // start the head frame on the link
      takes = 0;
      if (win_arrival.size() != 0 && win_arrival[0] + StartLatency <= cycle
          && link_free_at <= cycle) begin
        link_free_at = cycle + longint'((win_wire[0] + LinkBytes - 1) / LinkBytes);
        void'(win_arrival.pop_front());
        void'(win_wire.pop_front());
        takes = 1;
      end
      free_count = free_count - arrivals + takes;
      if (free_count < 0) begin
        fail($sformatf("window overflow at cycle %0d", cycle));
      end
      window_free <= WinCountBits'(free_count);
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

  task automatic restart();
    rst_n  <= 1'b0;
    paused <= '0;
    drain  <= '0;
    @(posedge clk);
    for (int q = 0; q < NumQueues; q++) begin
      remaining[q] = 0;
      len_min[q]   = 60;
      len_max[q]   = 60;
      pop_cycle[q].delete();
      pop_wire[q].delete();
    end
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
                            input bit port_level);
    real want = gbps_to_bytes(gbps);
    logic [15:0] code = rate_code(want);
    real seen;
    real error;
    real capacity;
    longint unsigned limit;
    longint unsigned settle;
    int first;
    restart();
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
    $display("%s: %0.4f Gb/s is %0.7f B/cycle, code 0x%04h, %0d frames of %0d to %0d bytes", name,
             gbps, want, code, frames, min_len, max_len);
    // Start measuring once the full bucket has surely run down at the bench's pop capacity.
    capacity = 0.5 * real'(min_len + WireExtra);
    if (capacity > real'(LinkBytes)) begin
      capacity = real'(LinkBytes);
    end
    if (capacity <= want) begin
      fail($sformatf("%s: the bench cannot carry %0.3f B/cycle", name, want));
      return;
    end
    settle = cycle + longint'(2.0 * real'(burst) / (capacity - want));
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
    seen  = pop_rate(q, first, frames);
    error = (seen - want) / want;
    $display("measure: %s rate %0.7f B/cycle against %0.7f set, error %0.4f%% over %0d frames",
             name, seen, want, 100.0 * error, frames);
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

  initial begin
    failures  = 0;
    pfc_start = 1'b0;
    paused    = '0;
    drain    = '0;
    default_cfg();
    for (int q = 0; q < NumQueues; q++) begin
      remaining[q] = 0;
    end

    rate_point("line_100g_1500", 0, 100.0, 1500, 1500, 1000, 65536, 1'b0);
    rate_point("line_100g_60", 0, 100.0, 60, 60, 2000, 40000, 1'b0);
    rate_point("line_10g_1000", 4, 10.0, 1000, 1000, 1000, 9236, 1'b0);
    rate_point("pct1_100g_60", 1, 1.0, 60, 60, 1000, 0, 1'b0);
    rate_point("pct1_10g_60", 12, 0.1, 60, 60, 1000, 0, 1'b0);
    rate_point("odd_37g_mixed", 9, 37.0, 60, MaxStream, 2000, 20000, 1'b0);
    rate_point("port_40g_mixed", 5, 40.0, 60, 1500, 2000, 20000, 1'b1);
    strict_shaped();
    drain_unshaped();
    small_quantum();

    $display("pfc: started");
    pfc_start = 1'b1;
    wait (pfc_done);
    failures += pfc_failures;

    if (failures != 0) begin
      $fatal(1, "tb_sched: %0d errors", failures);
    end
    $display("tb_sched: all checks passed");
    $display("PASS");
    $finish;
  end

endmodule
