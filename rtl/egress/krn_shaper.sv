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
    // a frame popped through this bucket, charged in the next cycle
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
  logic                   full;
  level_t                 cap;
  level_t                 added;
  level_t                 kept;
  level_t                 kept_less_extra;
  level_t                 spent;
  level_t                 available;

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

  // Hold the bucket shut while a popped frame waits for its charge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charging <= 1'b0;
    end else begin
      charging <= pop;
    end
  end

  // Stop filling at the burst. The test uses the level of the previous cycle, so the bucket
  // can pass the burst by up to two cycles of tokens.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full <= 1'b1;
    end else begin
      full <= (available >= cap) && !pop && !charging;
    end
  end

  // Charge the frame's wire bytes in the cycle after its pop. The frame length arrives late
  // from the queue manager's pick, so the wire overhead is taken off the level beforehand and
  // only one subtraction follows the length.
  assign added           = full ? '0 : level_t'(refill);
  assign kept            = available + added;
  assign kept_less_extra = kept - level_t'(WireExtraBytes);
  assign spent           = kept_less_extra - level_t'(charge_len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      available <= '0;
    end else if (!enable) begin
      available <= cap;
    end else begin
      available <= (charging && !charge_free) ? spent : kept;
    end
  end

  assign open = !enable || (!available[LevelBits-1] && !charging);

`ifndef SYNTHESIS
  // checks
  property p_debt_bounded;
    @(posedge clk) disable iff (!rst_n) !enable || available >= -level_t'(MaxCharge);
  endproperty
  property p_charge_bounded;
    @(posedge clk) disable iff (!rst_n)
        charging && !charge_free |-> 32'(charge_len) + WireExtraBytes <= MaxCharge;
  endproperty
  a_debt_bounded :
  assert property (p_debt_bounded);
  a_charge_bounded :
  assert property (p_charge_bounded);
`endif

endmodule
