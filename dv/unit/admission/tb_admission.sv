// WRED curve, draw and queue depth unit testbench

module tb_admission;
  import krn_pkg::*;

  localparam krn_cfg_t Cfg = KrnCfgBuild;
  `include "krn_params.svh"
  `include "krn_types.svh"

  localparam int unsigned ProbBits = 17;
  localparam int unsigned ProbAlways = 65536;
  localparam int unsigned DrawCycles = 40000;
  localparam int unsigned CurveTrials = 3000;
  localparam int unsigned AgeTrials = 300;
  localparam int unsigned MarkFrames = 20000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned QueueCycles = 20000;
  localparam int unsigned QueuePort = 1;
  localparam int unsigned CancelBits = krn_frame_cell_bits(Cfg);

  typedef logic [NumQueues-1:0][ThreshBits-1:0] thresh_t;
  typedef logic [NumPorts-1:0][NumQueues-1:0][ProbBits-1:0] prob_table_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int unsigned errors = 0;

  task automatic fail(input string text);
    errors++;
    $display("ERROR at %0t: %s", $time, text);
    if (errors >= MaxErrors) begin
      $fatal(1, "tb_admission: too many errors");
    end
  endtask

  // Curve under test
  thresh_t                               curve_depth;
  thresh_t                               curve_min;
  thresh_t                               curve_max;
  logic    [NumQueues-1:0][        15:0] curve_mantissa;
  logic    [NumQueues-1:0][         4:0] curve_shift;
  logic    [NumQueues-1:0][ProbBits-1:0] curve_prob;

  // Offer the curves one queue per cycle, as the CSR block does
  logic            [QueueBits-1:0] curve_queue;
  krn_wred_curve_t                 curve_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      curve_queue <= '0;
    end else begin
      curve_queue <= (curve_queue == QueueBits'(NumQueues - 1)) ? '0 : curve_queue + 1'b1;
    end
  end

  always_comb begin
    curve_now = '{
        min: curve_min[curve_queue],
        max: curve_max[curve_queue],
        mantissa: curve_mantissa[curve_queue],
        shift: curve_shift[curve_queue]
    };
  end

  krn_adm_wred_curve #(
      .ProbBits(ProbBits)
  ) u_curve (
      .clk  (clk),
      .rst_n(rst_n),
      .depth(curve_depth),
      .queue(curve_queue),
      .curve(curve_now),
      .prob (curve_prob)
  );

  // Draw under test, with probabilities set by the testbench
  logic                                      load;
  logic        [        31:0]                seed;
  logic                                      req_valid;
  adm_req_t                                  req;
  logic        [NumPorts-1:0][NumQueues-1:0] wred_en;
  prob_table_t                               prob_in;
  logic        [NumPorts-1:0]                mark;
  logic        [NumPorts-1:0]                drop;

  krn_adm_wred_draw #(
      .Cfg      (Cfg),
      .adm_req_t(adm_req_t),
      .ProbBits (ProbBits)
  ) u_draw (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (load),
      .seed     (seed),
      .req_valid(req_valid),
      .req      (req),
      .wred_en  (wred_en),
      .prob     (prob_in),
      .mark     (mark),
      .drop     (drop)
  );

  // Curve feeding a draw, for the marked fraction
  logic                       chain_valid;
  adm_req_t                   chain_req;
  prob_table_t                chain_prob;
  logic        [NumPorts-1:0] chain_mark;
  logic        [NumPorts-1:0] chain_drop;

  always_comb begin
    chain_prob    = '0;
    chain_prob[0] = curve_prob;
  end

  krn_adm_wred_draw #(
      .Cfg      (Cfg),
      .adm_req_t(adm_req_t),
      .ProbBits (ProbBits)
  ) u_chain (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (1'b0),
      .seed     (32'h1D87_2B41),
      .req_valid(chain_valid),
      .req      (chain_req),
      .wred_en  ({NumPorts{NumQueues'('1)}}),
      .prob     (chain_prob),
      .mark     (chain_mark),
      .drop     (chain_drop)
  );

  // Reference probability, from Pmax / (max - min) = mantissa / 2^(16 + shift) in 1/65,536
  function automatic int unsigned ref_prob(
      input longint unsigned depth, input longint unsigned min, input longint unsigned max,
      input longint unsigned mantissa, input int unsigned shift);
    longint unsigned value;
    if (depth >= max) return ProbAlways;
    if (depth < min) return 0;
    value = ((depth - min) * mantissa) >> shift;
    return (value > 65535) ? 65535 : int'(value);
  endfunction

  // Reference LFSR, one step from the polynomial x^32 + x^22 + x^2 + x + 1
  function automatic logic [31:0] ref_step(input logic [31:0] state);
    logic [31:0] value;
    logic        out_bit;
    out_bit = state[0];
    for (int i = 0; i < 31; i++) value[i] = state[i+1];
    value[31] = out_bit;
    value[21] = state[22] ^ out_bit;
    value[1]  = state[2] ^ out_bit;
    value[0]  = state[1] ^ out_bit;
    return value;
  endfunction

  // Pick a probability with the edges well represented
  function automatic logic [ProbBits-1:0] pick_prob();
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return ProbBits'(ProbAlways);
      2: return ProbBits'(65535);
      3: return ProbBits'($urandom_range(16));
      default: return ProbBits'($urandom_range(ProbAlways));
    endcase
  endfunction

  // Pick a threshold-sized value with the edges well represented
  function automatic logic [ThreshBits-1:0] pick_thresh();
    case ($urandom_range(
        4
    ))
      0: return ThreshBits'($urandom_range(64));
      1: return ThreshBits'($urandom_range(1 << ThreshBits) - 1);
      2: return ThreshBits'('1);
      default: return ThreshBits'($urandom_range(200000));
    endcase
  endfunction

  // Check the documented example draws against the reference LFSR
  task automatic check_example();
    logic [31:0] state;
    int unsigned expect_draw[3] = '{38307, 51922, 58729};
    $display("tb_admission: checking the example draws of seed 0x1D872B41");
    state = 32'h1D87_2B41;
    for (int i = 0; i < 3; i++) begin
      state = ref_step(state);
      if (int'(state[15:0]) != expect_draw[i]) begin
        fail($sformatf(
             "example draw %0d is %0d, the specification gives %0d",
             i + 1,
             state[15:0],
             expect_draw[i]
             ));
      end
    end
  endtask

  // Step matrices and single steps of the draw against the reference LFSR
  // The draw evaluates them only for a constant, so they are called here at run time.
  task automatic check_steps();
    logic [NumPorts:0][31:0][31:0] rows;
    logic [31:0] state;
    $display("tb_admission: checking the step matrices of up to %0d steps", NumPorts);
    rows = u_draw.jump_rows();
    for (int source = 0; source < 32; source++) begin
      state = 32'h1 << source;
      for (int steps = 0; steps <= NumPorts; steps++) begin
        for (int target = 0; target < 32; target++) begin
          if (rows[steps][target][source] !== state[target]) begin
            fail($sformatf("bit %0d of %0d steps from bit %0d is %b, the reference gives %b",
                           target, steps, source, rows[steps][target][source], state[target]));
          end
        end
        state = ref_step(state);
      end
    end
    for (int trial = 0; trial < 1000; trial++) begin
      state = $urandom();
      if (u_draw.lfsr_step(state) !== ref_step(state)) begin
        fail($sformatf("one step from %h gives %h, the reference %h", state,
                       u_draw.lfsr_step(state), ref_step(state)));
      end
    end
  endtask

  // A frame decided in the cycle after a load draws the first step from the seed
  task automatic check_load();
    int unsigned expect_draw;
    logic [31:0] state;
    $display("tb_admission: a frame decided in the cycle after a seed load");
    state = ref_step(32'h1D87_2B41);
    expect_draw = state[15:0];
    for (int edge_case = 0; edge_case < 2; edge_case++) begin
      @(negedge clk);
      load      = 1'b1;
      seed      = 32'h1D87_2B41;
      req_valid = 1'b0;
      @(negedge clk);
      load         = 1'b0;
      req          = '0;
      req.queue_id = QueueBits'(2);
      req.dest     = NumPorts'(1);
      req.ect      = 1'b1;
      req_valid    = 1'b1;
      wred_en      = '0;
      wred_en[0]   = NumQueues'(1) << 2;
      prob_in      = '0;
      prob_in[0][2] = ProbBits'(expect_draw + 1 - edge_case);
      @(negedge clk);
      req_valid = 1'b0;
      if (mark[0] !== (edge_case == 0)) begin
        fail($sformatf("draw after a load: P %0d gave mark %0b, the first draw of the seed is %0d",
                       prob_in[0][2], mark[0], expect_draw));
      end
    end
    wred_en = '0;
    prob_in = '0;
    @(negedge clk);
    load = 1'b1;
    @(negedge clk);
    load = 1'b0;
  endtask

  // Random requests against the reference draw
  task automatic run_draws();
    logic [31:0] model_state;
    logic [NumPorts-1:0] expect_mark;
    logic [NumPorts-1:0] expect_drop;
    logic expect_valid;
    int unsigned marks = 0;
    int unsigned drops = 0;
    int unsigned multi_draws = 0;
    int unsigned loads = 0;

    $display("tb_admission: %0d cycles of random requests", DrawCycles);
    model_state  = seed;
    expect_valid = 1'b0;
    expect_mark  = '0;
    expect_drop  = '0;

    for (int cycle = 0; cycle < DrawCycles; cycle++) begin
      logic [31:0] next_state;
      int unsigned draws;
      @(negedge clk);

      // compare the outcome of the previous cycle
      if (expect_valid) begin
        if (mark !== expect_mark || drop !== expect_drop) begin
          fail($sformatf(
               "cycle %0d: mark %b drop %b, expected mark %b drop %b",
               cycle,
               mark,
               drop,
               expect_mark,
               expect_drop
               ));
        end
      end
      if (u_draw.state !== model_state) begin
        fail($sformatf("cycle %0d: LFSR state %h, expected %h", cycle, u_draw.state, model_state));
      end
      marks += $countones(mark);
      drops += $countones(drop);

      // drive a new request
      req_valid    = ($urandom_range(9) < 7);
      req          = '0;
      req.queue_id = QueueBits'($urandom_range(NumQueues - 1));
      req.dest     = NumPorts'($urandom_range((1 << NumPorts) - 1));
      if (req.dest == '0) req.dest = NumPorts'(1) << $urandom_range(NumPorts - 1);
      if ($urandom_range(1) == 0) req.dest = NumPorts'(1) << $urandom_range(NumPorts - 1);
      req.group    = 3'($urandom_range(LossyGroup));
      req.lossless = ($urandom_range(2) == 0);
      req.prio     = 3'($urandom);
      case ($urandom_range(
          3
      ))
        0: begin
          req.ect = 1'b0;
          req.ce  = 1'b0;
        end
        1: begin
          req.ect = 1'b1;
          req.ce  = 1'b0;
        end
        2: begin
          req.ect = 1'b0;
          req.ce  = 1'b1;
        end
        default: begin
          req.ect = 1'b0;
          req.ce  = 1'b0;
        end
      endcase
      for (int eport = 0; eport < NumPorts; eport++) begin
        wred_en[eport] = NumQueues'($urandom);
        for (int queue = 0; queue < NumQueues; queue++) begin
          prob_in[eport][queue] = pick_prob();
        end
      end
      load = ($urandom_range(199) == 0);
      if (load) begin
        seed = ($urandom_range(7) == 0) ? 32'h0 : $urandom;
        loads++;
      end

      // predict this cycle
      expect_valid = 1'b1;
      expect_mark  = '0;
      expect_drop  = '0;
      next_state   = model_state;
      draws        = 0;
      if (req_valid && (req.queue_id != QueueBits'(CnpQueue))) begin
        for (int eport = 0; eport < NumPorts; eport++) begin
          if (req.dest[eport] && wred_en[eport][req.queue_id]) begin
            logic hit;
            next_state = ref_step(next_state);
            draws++;
            hit = (int'(next_state[15:0]) < int'(prob_in[eport][req.queue_id]));
            if (hit && (req.ect || req.ce)) begin
              expect_mark[eport] = 1'b1;
            end else if (hit && !(req.lossless && req.group < 3'(NumLossless))) begin
              expect_drop[eport] = 1'b1;
            end
          end
        end
      end
      if (draws > 1) multi_draws++;
      if (load) begin
        model_state = (seed == 32'h0) ? 32'h1 : seed;
      end else begin
        model_state = next_state;
      end
    end

    @(negedge clk);
    req_valid = 1'b0;
    load      = 1'b0;
    $display("tb_admission: %0d marks, %0d drops, %0d requests with several draws, %0d loads",
             marks, drops, multi_draws, loads);
    if (marks == 0 || drops == 0 || multi_draws == 0 || loads == 0) begin
      fail("random requests missed an outcome");
    end
  endtask

  // Random settings and held depths against the reference curve
  task automatic run_curve();
    $display("tb_admission: %0d trials of held depths and random settings", CurveTrials);
    for (int trial = 0; trial < CurveTrials; trial++) begin
      @(negedge clk);
      for (int queue = 0; queue < NumQueues; queue++) begin
        curve_min[queue]      = pick_thresh();
        curve_max[queue]      = pick_thresh();
        curve_mantissa[queue] = 16'($urandom);
        curve_shift[queue]    = 5'($urandom);
        if ($urandom_range(3) == 0) curve_shift[queue] = 5'($urandom_range(3));
        if ($urandom_range(3) == 0)
          curve_max[queue] = curve_min[queue] + ThreshBits'($urandom_range(8));
        case ($urandom_range(
            4
        ))
          0: curve_depth[queue] = curve_min[queue];
          1: curve_depth[queue] = curve_max[queue];
          2: curve_depth[queue] = curve_max[queue] - ThreshBits'(1);
          3: curve_depth[queue] = curve_min[queue] + ThreshBits'($urandom_range(1 << 18));
          default: curve_depth[queue] = pick_thresh();
        endcase
      end
      repeat (17) @(negedge clk);
      for (int queue = 0; queue < NumQueues; queue++) begin
        int unsigned expect_prob;
        expect_prob = ref_prob(
            curve_depth[queue],
            curve_min[queue],
            curve_max[queue],
            curve_mantissa[queue],
            curve_shift[queue]
        );
        if (int'(curve_prob[queue]) != expect_prob) begin
          fail($sformatf(
               "queue %0d depth %0d min %0d max %0d slope %0d/%0d: P %0d, expected %0d",
               queue,
               curve_depth[queue],
               curve_min[queue],
               curve_max[queue],
               curve_mantissa[queue],
               curve_shift[queue],
               curve_prob[queue],
               expect_prob
               ));
        end
      end
    end
  endtask

  // A depth change shows between 4 and 16 cycles later
  task automatic run_age();
    int unsigned old_prob[NumQueues];
    int unsigned new_prob[NumQueues];
    $display("tb_admission: %0d depth steps, P must follow in 4 to 16 cycles", AgeTrials);
    for (int trial = 0; trial < AgeTrials; trial++) begin
      @(negedge clk);
      for (int queue = 0; queue < NumQueues; queue++) begin
        curve_min[queue]      = 20'd100;
        curve_max[queue]      = 20'd5000;
        curve_mantissa[queue] = 16'd40000;
        curve_shift[queue]    = 5'd6;
        curve_depth[queue]    = 20'($urandom_range(6000));
      end
      repeat (17) @(negedge clk);
      for (int queue = 0; queue < NumQueues; queue++) begin
        old_prob[queue] = curve_prob[queue];
        curve_depth[queue] = 20'($urandom_range(6000));
        new_prob[queue] = ref_prob(
            curve_depth[queue],
            curve_min[queue],
            curve_max[queue],
            curve_mantissa[queue],
            curve_shift[queue]
        );
      end
      // cycle 0 is the first whose depth is the new one
      for (int age = 0; age < 20; age++) begin
        for (int queue = 0; queue < NumQueues; queue++) begin
          if (age < 4 && int'(curve_prob[queue]) != old_prob[queue]) begin
            fail($sformatf("queue %0d took the new depth after %0d cycles", queue, age));
          end
          if (age >= 16 && int'(curve_prob[queue]) != new_prob[queue]) begin
            fail($sformatf("queue %0d still has an old P after %0d cycles", queue, age));
          end
        end
        @(negedge clk);
      end
    end
  endtask

  // Marked fraction at held depths, against the ideal linear curve
  task automatic run_marking(input int unsigned min, input int unsigned max,
                             input int unsigned mantissa, input int unsigned shift, input real pmax,
                             input int unsigned depth);
    int unsigned marked = 0;
    real ideal;
    real measured;
    @(negedge clk);
    curve_min[0]      = ThreshBits'(min);
    curve_max[0]      = ThreshBits'(max);
    curve_mantissa[0] = 16'(mantissa);
    curve_shift[0]    = 5'(shift);
    curve_depth[0]    = ThreshBits'(depth);
    repeat (17) @(negedge clk);
    chain_req          = '0;
    chain_req.queue_id = '0;
    chain_req.dest     = NumPorts'(1);
    chain_req.ect      = 1'b1;
    for (int frame = 0; frame < MarkFrames; frame++) begin
      chain_valid = 1'b1;
      @(negedge clk);
      marked += chain_mark[0];
    end
    chain_valid = 1'b0;
    if (depth >= max) ideal = 1.0;
    else if (depth < min) ideal = 0.0;
    else ideal = pmax * real'(depth - min) / real'(max - min);
    measured = real'(marked) / real'(MarkFrames);
    $display("tb_admission: depth %0d of %0d..%0d, Pmax %0.3f: marked %0.4f, curve %0.4f", depth,
             min, max, pmax, measured, ideal);
    if (measured > ideal + 0.01 || measured < ideal - 0.01) begin
      fail($sformatf("marked fraction %0.4f is more than 1 point from %0.4f", measured, ideal));
    end
  endtask

  // Queue depths of one egress port under test
  thresh_t                                        queue_limit;
  logic    [NumPorts-1:0][       CancelBits-1:0]  queue_charge;
  logic    [NumPorts-1:0][         NumPorts-1:0]  queue_dest;
  logic    [NumPorts-1:0][        QueueBits-1:0]  queue_id;
  logic    [NumPorts-1:0][       CancelBits-1:0]  queue_cancel;
  logic    [NumPorts-1:0][         NumPorts-1:0]  cancel_dest;
  logic    [NumPorts-1:0][        QueueBits-1:0]  cancel_id;
  logic    [         1:0]                         queue_deq;
  logic    [         1:0][        QueueBits-1:0]  queue_deq_id;
  thresh_t                                        queue_depth;
  logic    [NumQueues-1:0]                        queue_full;

  krn_adm_queue #(
      .Cfg       (Cfg),
      .PortIndex (QueuePort),
      .CancelBits(CancelBits)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .queue_limit (queue_limit),
      .charge_cells(queue_charge),
      .charge_dest (queue_dest),
      .charge_queue(queue_id),
      .cancel_cells(queue_cancel),
      .cancel_dest (cancel_dest),
      .cancel_queue(cancel_id),
      .deq_valid   (queue_deq),
      .deq_queue   (queue_deq_id),
      .depth       (queue_depth),
      .full        (queue_full)
  );

  // Random charges, cancels and releases against a reference depth
  task automatic run_queue();
    int signed owed[NumQueues];
    int signed delta_now[NumQueues];
    int signed delta_last[NumQueues];
    int signed expected[NumQueues];
    int signed shown[NumQueues];
    int unsigned peak = 0;
    $display("tb_admission: %0d cycles of cell charges, cancels and releases on egress port %0d",
             QueueCycles, QueuePort);
    foreach (owed[q]) begin
      owed[q] = 0;
      delta_last[q] = 0;
      expected[q] = 0;
      shown[q] = 0;
    end
    for (int q = 0; q < NumQueues; q++) queue_limit[q] = ThreshBits'($urandom_range(40, 400));
    for (int cycle = 0; cycle < QueueCycles + 4; cycle++) begin
      bit idle = cycle >= QueueCycles;
      foreach (delta_now[q]) delta_now[q] = 0;

      // drive this cycle's inputs and note what they add
      for (int p = 0; p < NumPorts; p++) begin
        int q = $urandom_range(NumQueues - 1);
        int take_q = $urandom_range(NumQueues - 1);
        int cells = 0;
        logic [NumPorts-1:0] dest = NumPorts'($urandom);
        logic [NumPorts-1:0] take_dest = NumPorts'($urandom);

        // charge one cell mostly, and a frame's held cells now and then
        if (!idle && ($urandom_range(99) < 60))
          cells = ($urandom_range(99) < 10) ? $urandom_range(2, 9) : 1;
        queue_charge[p] = CancelBits'(cells);
        queue_dest[p]   = dest;
        queue_id[p]     = QueueBits'(q);
        if (dest[QueuePort]) begin
          owed[q] += cells;
          delta_now[q] += cells;
        end

        // cancel cells already shown, on its own destinations
        queue_cancel[p] = '0;
        cancel_dest[p]  = take_dest;
        cancel_id[p]    = QueueBits'(take_q);
        if (!idle && take_dest[QueuePort] && owed[take_q] > 0 && $urandom_range(99) < 5) begin
          int taken = $urandom_range(1, (owed[take_q] < 20) ? owed[take_q] : 20);
          queue_cancel[p] = CancelBits'(taken);
          owed[take_q] -= taken;
          delta_now[take_q] -= taken;
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        int q = $urandom_range(NumQueues - 1);
        queue_deq[lane]    = !idle && owed[q] > 0 && ($urandom_range(99) < 70);
        queue_deq_id[lane] = QueueBits'(q);
        if (queue_deq[lane]) begin
          owed[q]--;
          delta_now[q]--;
        end
      end
      @(negedge clk);

      // inputs of one cycle show in the depth two cycles later, and full a cycle after that
      for (int q = 0; q < NumQueues; q++) begin
        logic full_expected = (shown[q] >= int'(queue_limit[q]));
        expected[q] += delta_last[q];
        delta_last[q] = delta_now[q];
        if (queue_depth[q] !== ThreshBits'(expected[q]))
          fail($sformatf("queue %0d depth %0d, expected %0d", q, queue_depth[q], expected[q]));
        if (queue_full[q] !== full_expected)
          fail($sformatf("queue %0d full %0b at depth %0d and limit %0d", q, queue_full[q],
                         shown[q], queue_limit[q]));
        shown[q] = expected[q];
        if (expected[q] > int'(peak)) peak = expected[q];
      end
    end
    for (int q = 0; q < NumQueues; q++)
      if (expected[q] != owed[q])
        fail($sformatf("queue %0d reference %0d, owed %0d", q, expected[q], owed[q]));
    $display("tb_admission: queue depths matched over %0d cycles, peak %0d cells", QueueCycles,
             peak);
    queue_charge = '0;
    queue_cancel = '0;
    queue_deq    = '0;
  endtask

  initial begin
    load           = 1'b0;
    seed           = 32'h1D87_2B41;
    req_valid      = 1'b0;
    req            = '0;
    wred_en        = '0;
    prob_in        = '0;
    chain_valid    = 1'b0;
    chain_req      = '0;
    curve_depth    = '0;
    curve_min      = '0;
    curve_max      = '1;
    curve_mantissa = '0;
    curve_shift    = '0;
    queue_limit    = '1;
    queue_charge   = '0;
    queue_dest     = '0;
    queue_id       = '0;
    queue_cancel   = '0;
    cancel_dest    = '0;
    cancel_id      = '0;
    queue_deq      = '0;
    queue_deq_id   = '0;

    check_example();
    check_steps();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    if (u_draw.state !== 32'h1D87_2B41) begin
      fail($sformatf("LFSR holds %h after reset, not its seed", u_draw.state));
    end

    check_load();
    run_draws();
    run_curve();
    run_age();
    run_queue();

    // 20% at the top of a 4,800-cell span, and 1% over 100,000 cells
    run_marking(1000, 5800, 44739, 14, 0.2, 999);
    run_marking(1000, 5800, 44739, 14, 0.2, 2200);
    run_marking(1000, 5800, 44739, 14, 0.2, 3400);
    run_marking(1000, 5800, 44739, 14, 0.2, 5799);
    run_marking(1000, 5800, 44739, 14, 0.2, 5800);
    run_marking(10000, 110000, 54976, 23, 0.01, 60000);
    run_marking(10000, 110000, 54976, 23, 0.01, 109999);

    if (errors != 0) begin
      $fatal(1, "tb_admission: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
