// Egress token bucket

module krn_shaper
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    localparam int unsigned LenBits = krn_len_bits(Cfg)
) (
    input  logic               clk,
    input  logic               rst_n,
    // settings
    input  logic               enable,
    input  logic [       15:0] rate,
    input  logic [       19:0] burst,
    // A frame popped through this bucket. Its drain flag follows a cycle later, and its
    // length, registered by the scheduler, two cycles later.
    input  logic               pop,
    input  logic               charge_free,
    input  logic [LenBits-1:0] charge_len,
    output logic               open
);

  localparam int unsigned FracBits = 21;
  localparam int unsigned MantBits = 12;
  localparam int unsigned ExpBits = 4;
  localparam int unsigned IncBits = MantBits + (1 << ExpBits) - 1;
  localparam int unsigned WholeBits = IncBits - FracBits + 1;
  localparam int unsigned LevelBits = 24;
  localparam int unsigned MaxCharge = Cfg.max_frame_bytes + 20;
  // A frame costs its stream bytes, FCS, preamble and gap
  localparam int unsigned WireExtraBytes = 24;

  typedef logic signed [LevelBits-1:0] level_t;

  logic   [  IncBits-1:0] increment;
  logic   [   FracBits:0] frac_sum;
  logic   [ FracBits-1:0] frac;
  logic   [WholeBits-1:0] refill;
  logic                   charging;
  logic                   charge_due;
  logic                   full;
  level_t                 cap;
  level_t                 added;
  level_t                 level_less_extra;
  level_t                 level;
  level_t                 charged;
  level_t                 test_level;
  level_t                 kept_less_extra;
  level_t                 spent_less_extra;

  // Decode the rate into bytes per cycle with 21 fraction bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      increment <= '0;
      cap       <= '0;
    end else begin
      increment <= IncBits'(rate[MantBits-1:0]) << rate[MantBits+:ExpBits];
      cap       <= level_t'(burst);
    end
  end

  // Carry the fraction into whole bytes a cycle later
  assign frac_sum = {1'b0, frac} + {1'b0, increment[FracBits-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac   <= '0;
      refill <= '0;
    end else begin
      frac   <= frac_sum[FracBits-1:0];
      refill <= increment[IncBits-1:FracBits] + WholeBits'(frac_sum[FracBits]);
    end
  end

  // Track a popped frame until its length arrives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charging   <= 1'b0;
      charge_due <= 1'b0;
    end else begin
      charging   <= pop;
      charge_due <= charging && !charge_free;
    end
  end

  // The level is kept less the wire overhead, so the length registered after the queue
  // manager's pick meets one subtraction on its way to the open test. In the cycle of the
  // charge the test level is the level after the charge, as if it had been charged a cycle
  // earlier, so a bucket can start a frame every second cycle.
  assign level      = level_less_extra + level_t'(WireExtraBytes);
  assign charged    = level_less_extra - level_t'(charge_len);
  assign test_level = charge_due ? charged : level;

  // Stop filling at the burst. The test uses the level of the previous cycle, so the bucket
  // can pass the burst by up to two cycles of tokens.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full <= 1'b1;
    end else begin
      full <= (test_level >= cap) && !pop && !charging;
    end
  end

  // Charge the frame's wire bytes two cycles after its pop
  assign added            = full ? '0 : level_t'(refill);
  assign kept_less_extra  = level_less_extra + added;
  assign spent_less_extra = charged + added - level_t'(WireExtraBytes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_less_extra <= -level_t'(WireExtraBytes);
    end else if (!enable) begin
      level_less_extra <= cap - level_t'(WireExtraBytes);
    end else begin
      level_less_extra <= charge_due ? spent_less_extra : kept_less_extra;
    end
  end

  assign open = !enable || (!test_level[LevelBits-1] && !charging);

`ifndef SYNTHESIS
  // checks
  property p_debt_bounded;
    @(posedge clk) disable iff (!rst_n) !enable || level >= -level_t'(MaxCharge);
  endproperty
  property p_charge_bounded;
    @(posedge clk) disable iff (!rst_n)
        charge_due |-> 32'(charge_len) + WireExtraBytes <= MaxCharge;
  endproperty
  a_debt_bounded :
  assert property (p_debt_bounded);
  a_charge_bounded :
  assert property (p_charge_bounded);
`endif

endmodule
