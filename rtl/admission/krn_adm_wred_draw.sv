// WRED draws and outcomes of one ingress port

module krn_adm_wred_draw
  import krn_pkg::*;
#(
    parameter  krn_cfg_t           Cfg       = KrnCfgLarge,
    parameter  int unsigned        PortIndex = 0,
    parameter  type                adm_req_t = logic,
    parameter  int unsigned        ProbBits  = 17,
    parameter  logic        [31:0] Mask      = 32'h8020_0003,
    localparam int unsigned        DrawBits  = ProbBits - 1
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    // seed, loaded at every commit
    input  logic                                                      load,
    input  logic     [             31:0]                              seed,
    // request of this port
    input  logic                                                      req_valid,
    input  adm_req_t                                                  req,
    // settings and probabilities of every egress port
    input  logic     [Cfg.num_ports-1:0][NumQueues-1:0]               wred_en,
    input  logic     [Cfg.num_ports-1:0][NumQueues-1:0][ProbBits-1:0] prob,
    // outcomes by destination, one cycle after the request
    output logic     [Cfg.num_ports-1:0]                              mark,
    output logic     [Cfg.num_ports-1:0]                              drop
);

  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned MaxSteps = Cfg.num_ports;
  localparam int unsigned StepBits = $clog2(MaxSteps + 1);

  typedef logic [MaxSteps:0][31:0][31:0] jump_t;

  // One Galois step, shifting right
  function automatic logic [31:0] lfsr_step(input logic [31:0] value);
    return {1'b0, value[31:1]} ^ (value[0] ? Mask : 32'h0);
  endfunction

  // Build the rows of the n-step matrices, bit j of n steps on is ^(state & rows[n][j])
  function automatic jump_t jump_rows();
    jump_t        rows;
    logic  [31:0] unit;
    for (int source = 0; source < 32; source++) begin
      unit = 32'h1 << source;
      for (int steps = 0; steps <= MaxSteps; steps++) begin
        for (int target = 0; target < 32; target++) begin
          rows[steps][target][source] = unit[target];
        end
        unit = lfsr_step(unit);
      end
    end
    return rows;
  endfunction

  localparam jump_t JumpRows = jump_rows();

  // States after each number of steps
  logic [      31:0]       state;
  logic [MaxSteps:0][31:0] ahead;

  always_comb begin
    for (int steps = 0; steps <= MaxSteps; steps++) begin
      for (int target = 0; target < 32; target++) begin
        ahead[steps][target] = ^(state & JumpRows[steps][target]);
      end
    end
  end

  // Find the destinations that draw
  logic                              cnp;
  logic [NumPorts-1:0]               eligible;
  logic [NumPorts-1:0][ProbBits-1:0] queue_prob;

  assign cnp = (req.queue_id == QueueBits'(CnpQueue));

  always_comb begin
    for (int eport = 0; eport < NumPorts; eport++) begin
      eligible[eport]   = 1'b0;
      queue_prob[eport] = '0;
      for (int queue = 0; queue < NumQueues; queue++) begin
        if (req.queue_id == QueueBits'(queue)) begin
          eligible[eport]   = wred_en[eport][queue];
          queue_prob[eport] = prob[eport][queue];
        end
      end
      eligible[eport] = eligible[eport] && req_valid && req.dest[eport] && !cnp;
    end
  end

  // Give each destination its draw in port order
  logic [NumPorts-1:0][StepBits-1:0] order;
  logic [StepBits-1:0]               total;
  logic [NumPorts-1:0][DrawBits-1:0] draw;
  logic [NumPorts-1:0]               hit;

  // Count eligible destinations up to each, in a log2 tree
  always_comb begin
    for (int eport = 0; eport < NumPorts; eport++) begin
      order[eport] = StepBits'(eligible[eport]);
    end
    for (int level = 0; (1 << level) < NumPorts; level++) begin
      for (int eport = 0; eport < NumPorts; eport++) begin
        if (((eport >> level) & 1) == 1) begin
          order[eport] += order[((eport>>level)<<level)-1];
        end
      end
    end
    total = order[NumPorts-1];
  end

  // A destination can only be the (eport + 1)th to draw, so its choice stops there.
  always_comb begin
    for (int eport = 0; eport < NumPorts; eport++) begin
      draw[eport] = '0;
      for (int steps = 1; steps <= eport + 1; steps++) begin
        if (order[eport] == StepBits'(steps)) begin
          draw[eport] = ahead[steps][DrawBits-1:0];
        end
      end
      hit[eport] = eligible[eport] && (ProbBits'(draw[eport]) < queue_prob[eport]);
    end
  end

  // Mark ECN-capable frames, drop the others of lossy groups
  logic ecn_capable;
  logic lossless;

  assign ecn_capable = req.ect || req.ce;
  assign lossless    = req.lossless && (req.group < 3'(NumLossless));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark <= '0;
      drop <= '0;
    end else begin
      mark <= ecn_capable ? hit : '0;
      drop <= (ecn_capable || lossless) ? '0 : hit;
    end
  end

  // Load or step the LFSR state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= krn_lfsr_reset_seed(PortIndex);
    end else if (load) begin
      state <= (seed == 32'h0) ? 32'h1 : seed;
    end else begin
      state <= ahead[total];
    end
  end

  // Sink the unused priority
  logic unused_req;

  assign unused_req = ^req.prio;

`ifndef SYNTHESIS
  // checks
  property p_state_nonzero;
    @(posedge clk) disable iff (!rst_n) state != 32'h0;
  endproperty
  a_state_nonzero :
  assert property (p_state_nonzero);

  property p_outcome_exclusive;
    @(posedge clk) disable iff (!rst_n) (mark & drop) == '0;
  endproperty
  a_outcome_exclusive :
  assert property (p_outcome_exclusive);

  property p_draws_counted;
    @(posedge clk) disable iff (!rst_n) total == StepBits'($countones(
        eligible
    ));
  endproperty
  a_draws_counted :
  assert property (p_draws_counted);
`endif

endmodule
