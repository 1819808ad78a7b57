// Egress scheduler

module krn_sched
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type pop_req_t = logic,
    parameter type pop_rsp_t = logic
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // The settings struct is shared by every unit, and the scheduler reads only its own fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input  krn_port_cfg_t                                  port_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // queue state
    input  logic          [                 NumQueues-1:0] nonempty,
    input  logic          [                 NumQueues-1:0] pop_hold,
    input  logic          [                  NumPrios-1:0] paused,
    input  logic          [                  NumPrios-1:0] drain,
    input  logic          [krn_window_count_bits(Cfg)-1:0] window_free,
    input  logic          [                 NumQueues-1:0] ret_pending,
    // pops and their lengths
    output logic                                           pop_valid,
    output pop_req_t                                       pop_req,
    input  logic                                           pop_rsp_valid,
    // Only the queue and length of a popped frame are charged here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  pop_rsp_t                                       pop_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    // length of the frame popped in the previous cycle
    input  logic                                           pick_len_valid,
    input  logic          [         krn_len_bits(Cfg)-1:0] pick_len,
    // serve a returned frame
    output logic                                           serve_valid,
    output logic          [                 QueueBits-1:0] serve_queue,
    input  logic                                           served_valid,
    // A returned frame was charged at its pop, so its length and queue are not needed again.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [         krn_len_bits(Cfg)-1:0] served_len,
    input  logic          [                 QueueBits-1:0] served_queue
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "krn_params.svh"

  localparam int unsigned DwrrQueues = CnpQueue;
  localparam int unsigned DwrrBits = $clog2(DwrrQueues);
  localparam int unsigned WinCountBits = krn_window_count_bits(Cfg);
  localparam int unsigned ChargeBits = LenBits + 1;
  // Debt is bounded by a full window of maximum frames charged late.
  localparam int unsigned DeficitBits = 24;
  localparam int unsigned MinQuantum = 64;

  typedef logic signed [DeficitBits-1:0] deficit_t;

  logic     [   NumQueues-1:0]                 queue_paused;
  logic     [   NumQueues-1:0]                 draining;
  logic     [   NumQueues-1:0]                 held_now;
  logic     [   NumQueues-1:0]                 pop_ok;
  logic     [   NumQueues-1:0]                 serve_ok;
  logic                                        wasted;
  logic     [   NumQueues-1:0]                 backlogged;
  logic     [   NumQueues-1:0]                 queue_open;
  logic                                        port_open;
  logic     [   NumQueues-1:0]                 shaped_ok;
  logic     [   NumQueues-1:0]                 eligible;
  logic                                        room;
  logic     [WinCountBits-1:0]                 in_flight;
  logic     [  WinCountBits:0]                 claimed;

  logic     [   NumQueues-1:0]                 queue_pop;
  logic                                        popped;
  logic     [   QueueBits-1:0]                 popped_queue;
  logic     [     LenBits-1:0]                 charge_len;

  deficit_t [  DwrrQueues-1:0]                 deficit;
  logic     [  DwrrQueues-1:0]                 credit;
  logic     [  DwrrQueues-1:0]                 dwrr_member;
  logic     [  DwrrQueues-1:0]                 strict_req;
  logic     [  DwrrQueues-1:0]                 dwrr_req;
  logic     [  DwrrQueues-1:0]                 dwrr_upper;
  logic     [  DwrrQueues-1:0][ChargeBits-1:0] charge;
  logic     [  DwrrQueues-1:0]                 charge_hit;
  logic     [  DwrrQueues-1:0][ChargeBits-1:0] popped_len;
  deficit_t [  DwrrQueues-1:0]                 quantum;
  logic     [    DwrrBits-1:0]                 rr_last;

  logic                                        strict_any;
  logic     [   QueueBits-1:0]                 strict_pick;
  logic                                        dwrr_any;
  logic     [   QueueBits-1:0]                 dwrr_pick;
  logic                                        cnp_pick;
  logic                                        decide;
  logic     [   QueueBits-1:0]                 pick;
  logic                                        replenish;

  // mask paused and draining queues one cycle late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_paused <= '0;
      draining     <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        queue_paused[q] <= |(port_cfg.queue_prios[q] & paused);
        draining[q]     <= |(port_cfg.queue_prios[q] & drain);
      end
    end
  end

  // The registered mask above keeps the pause off the pick path. A pause that begins in this
  // cycle cancels the issue of a pick of its queue instead, through a mux in parallel with the
  // return-store mux, so a frame is never popped or served in the first cycle of its pause.
  // A queue under pop_hold is cancelled the same way and keeps its place in the order, because
  // its frames are still there and a lower queue must not pass them.
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      held_now[q] = |(port_cfg.queue_prios[q] & paused) && !(|(port_cfg.queue_prios[q] & drain));
      pop_ok[q]   = !ret_pending[q] && !held_now[q] && !pop_hold[q];
      serve_ok[q] = ret_pending[q] && !held_now[q];
    end
  end

  // The queue manager's pick names a popped frame's length a cycle after the pop, late in
  // the cycle. Register it before the shapers charge it, so no path runs from the pick into
  // a bucket level. A frame of a draining queue is not charged.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped       <= 1'b0;
      popped_queue <= '0;
      charge_len   <= '0;
    end else begin
      popped       <= pop_valid;
      popped_queue <= pop_req.queue_id;
      charge_len   <= pick_len;
    end
  end

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      queue_pop[q] = pop_valid && (pop_req.queue_id == QueueBits'(q));
    end
  end

  for (genvar q = 0; q < NumQueues; q++) begin : g_shaper
    krn_shaper #(
        .Cfg(Cfg)
    ) u_shaper (
        .clk        (clk),
        .rst_n      (rst_n),
        .enable     (port_cfg.shaper_en[q]),
        .rate       (port_cfg.shaper_rate[q]),
        .burst      (port_cfg.shaper_burst[q]),
        .pop        (queue_pop[q]),
        .charge_free(draining[q]),
        .charge_len (charge_len),
        .open       (queue_open[q])
    );
  end

  krn_shaper #(
      .Cfg(Cfg)
  ) u_port_shaper (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (port_cfg.port_shaper_en),
      .rate       (port_cfg.port_shaper_rate),
      .burst      (port_cfg.port_shaper_burst),
      .pop        (pop_valid),
      .charge_free(draining[popped_queue]),
      .charge_len (charge_len),
      .open       (port_open)
  );

  // The window room is taken from the previous cycle, less the decision made in it, so no
  // path runs from window_free to pop_valid. A frame that left the window in that cycle is
  // seen one cycle late, and a cancelled decision holds its room for one cycle.
  assign claimed = (WinCountBits + 1)'(in_flight) + (WinCountBits + 1)'(decide);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room <= 1'b0;
    end else begin
      room <= (WinCountBits + 1)'(window_free) > claimed;
    end
  end

  // eligibility
  assign backlogged = nonempty | ret_pending;
  // Returned frames were charged after their pop, so they need no tokens.
  assign shaped_ok  = ret_pending | (queue_open & {NumQueues{port_open}});
  assign eligible   = backlogged & (draining | (~queue_paused & shaped_ok)) & {NumQueues{room}};

  always_comb begin
    for (int q = 0; q < DwrrQueues; q++) begin
      credit[q]      = !deficit[q][DeficitBits-1];
      dwrr_member[q] = eligible[q] && !port_cfg.strict[q];
      strict_req[q]  = eligible[q] && port_cfg.strict[q];
      dwrr_req[q]    = dwrr_member[q] && credit[q];
      dwrr_upper[q]  = dwrr_req[q] && (DwrrBits'(q) > rr_last);
    end
  end

  // strict queues, lower index first
  always_comb begin
    strict_any  = 1'b0;
    strict_pick = '0;
    for (int q = DwrrQueues - 1; q >= 0; q--) begin
      if (strict_req[q]) begin
        strict_any  = 1'b1;
        strict_pick = QueueBits'(q);
      end
    end
  end

  // round robin among queues with credit
  always_comb begin
    dwrr_any  = |dwrr_req;
    dwrr_pick = '0;
    for (int q = DwrrQueues - 1; q >= 0; q--) begin
      if (dwrr_req[q]) begin
        dwrr_pick = QueueBits'(q);
      end
    end
    for (int q = DwrrQueues - 1; q >= 0; q--) begin
      if (dwrr_upper[q]) begin
        dwrr_pick = QueueBits'(q);
      end
    end
  end

  // pick CNP, then strict, then DWRR
  assign cnp_pick = eligible[CnpQueue];
  assign decide   = cnp_pick || strict_any || dwrr_any;

  always_comb begin
    if (cnp_pick) begin
      pick = QueueBits'(CnpQueue);
    end else if (strict_any) begin
      pick = strict_pick;
    end else begin
      pick = dwrr_pick;
    end
  end

  // A replenish cycle makes no DWRR decision, because the new credit is seen only next cycle.
  assign replenish        = !decide && |(dwrr_member & ~credit);

  // serve returned frames instead of popping
  assign pop_valid        = decide && pop_ok[pick];
  assign pop_req.queue_id = pick;
  assign serve_valid      = decide && serve_ok[pick];
  assign serve_queue      = pick;

  // Count decisions whose frames have not arrived. A cancelled decision is taken back a cycle
  // later, which keeps the late cancel out of the adder.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wasted    <= 1'b0;
      in_flight <= '0;
    end else begin
      wasted <= decide && !pop_valid && !serve_valid;
      in_flight <= in_flight + WinCountBits'(decide) - WinCountBits'(wasted)
                   - WinCountBits'(pop_rsp_valid) - WinCountBits'(served_valid);
    end
  end

  // Move the round-robin pointer past a queue that was popped or served
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_last <= DwrrBits'(DwrrQueues - 1);
    end else if ((pop_valid || serve_valid) && !cnp_pick && !strict_any) begin
      rr_last <= DwrrBits'(dwrr_pick);
    end
  end

  // charge each popped frame once, when its length returns
  always_comb begin
    for (int q = 0; q < DwrrQueues; q++) begin
      popped_len[q] = (pop_rsp_valid && (pop_rsp.desc.queue_id == QueueBits'(q)))
          ? ChargeBits'(pop_rsp.desc.len) : '0;
      if (!replenish || !dwrr_member[q]) begin
        quantum[q] = '0;
      end else if (port_cfg.quantum[q] < 16'(MinQuantum)) begin
        quantum[q] = deficit_t'(MinQuantum);
      end else begin
        quantum[q] = deficit_t'(port_cfg.quantum[q]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge     <= '0;
      charge_hit <= '0;
    end else begin
      for (int q = 0; q < DwrrQueues; q++) begin
        charge[q]     <= popped_len[q];
        charge_hit[q] <= popped_len[q] != '0;
      end
    end
  end

  // update deficits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit <= '0;
    end else begin
      for (int q = 0; q < DwrrQueues; q++) begin
        if (port_cfg.strict[q]) begin
          deficit[q] <= '0;
        end else if (!backlogged[q] && credit[q] && !charge_hit[q]) begin
          // drop credit left by a queue that ran empty
          deficit[q] <= '0;
        end else begin
          deficit[q] <= deficit[q] + quantum[q] - deficit_t'(charge[q]);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_pop_nonempty;
    @(posedge clk) disable iff (!rst_n) pop_valid |-> nonempty[pop_req.queue_id];
  endproperty
  property p_pop_not_held;
    @(posedge clk) disable iff (!rst_n) pop_valid |-> !pop_hold[pop_req.queue_id];
  endproperty
  property p_serve_pending;
    @(posedge clk) disable iff (!rst_n) serve_valid |-> ret_pending[serve_queue];
  endproperty
  property p_one_decision;
    @(posedge clk) disable iff (!rst_n) !(pop_valid && serve_valid);
  endproperty
  property p_window_room;
    @(posedge clk) disable iff (!rst_n) (pop_valid || serve_valid) |-> (window_free > in_flight);
  endproperty
  property p_no_underflow;
    @(posedge clk) disable iff (!rst_n)
      (WinCountBits + 1)'(in_flight) + (WinCountBits + 1)'(decide)
        >= (WinCountBits + 1)'(wasted) + (WinCountBits + 1)'(pop_rsp_valid)
           + (WinCountBits + 1)'(served_valid);
  endproperty
  property p_pick_len_follows_pop;
    @(posedge clk) disable iff (!rst_n) pick_len_valid == popped;
  endproperty
  property p_in_flight_bounded;
    @(posedge clk) disable iff (!rst_n) in_flight <= WinCountBits'(Cfg.window_frames);
  endproperty
  a_pop_nonempty :
  assert property (p_pop_nonempty);
  a_pop_not_held :
  assert property (p_pop_not_held);
  a_serve_pending :
  assert property (p_serve_pending);
  a_one_decision :
  assert property (p_one_decision);
  a_window_room :
  assert property (p_window_room);
  a_no_underflow :
  assert property (p_no_underflow);
  a_in_flight_bounded :
  assert property (p_in_flight_bounded);
  a_pick_len_follows_pop :
  assert property (p_pick_len_follows_pop);

  for (genvar q = 0; q < DwrrQueues; q++) begin : g_check
    property p_deficit_bounded;
      @(posedge clk) disable iff (!rst_n)
        deficit[q] > -(deficit_t'(Cfg.window_frames + 1) * deficit_t'(Cfg.max_frame_bytes));
    endproperty
    a_deficit_bounded :
    assert property (p_deficit_bounded);
  end
`endif

endmodule
