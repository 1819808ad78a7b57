// Egress token bucket

module krn_shaper
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    localparam int unsigned ChargeBits = $clog2(Cfg.max_frame_bytes + 24 + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // settings
    input  logic                  enable,
    input  logic [          15:0] rate,
    input  logic [          19:0] burst,
    // a frame popped through this bucket
    input  logic                  pop,
    // a popped frame's length returned, zero when it is not charged
    input  logic                  land,
    input  logic [ChargeBits-1:0] land_bytes,
    output logic                  open
);

  localparam int unsigned FracBits = 21;
  localparam int unsigned MantBits = 12;
  localparam int unsigned ExpBits = 4;
  localparam int unsigned IncBits = MantBits + (1 << ExpBits) - 1;
  localparam int unsigned WholeBits = IncBits - FracBits + 1;
  localparam int unsigned LevelBits = 24;
  localparam int unsigned MaxCharge = Cfg.max_frame_bytes + 20;
  localparam int unsigned ReserveBits = $clog2((Cfg.window_frames + 2) * MaxCharge + 1);

  typedef logic signed [LevelBits-1:0] level_t;

  logic   [  IncBits-1:0] increment;
  logic   [   FracBits:0] frac_sum;
  logic   [ FracBits-1:0] frac;
  logic   [WholeBits-1:0] refill;
  level_t                 refund;
  level_t                 refund_spent;
  logic                   full;
  level_t                 cap;
  level_t                 added;
  level_t                 kept;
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

  // Refund the difference to the largest frame when a length returns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refund       <= '0;
      refund_spent <= '0;
    end else if (land) begin
      refund       <= level_t'(MaxCharge) - level_t'(land_bytes);
      refund_spent <= -level_t'(land_bytes);
    end else begin
      refund       <= '0;
      refund_spent <= -level_t'(MaxCharge);
    end
  end

  // Stop filling at the burst. The test uses the level of the previous cycle, so the bucket
  // can pass the burst by up to two cycles of tokens.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full <= 1'b1;
    end else begin
      full <= (available >= cap) && !pop;
    end
  end

  // Debit the largest frame at the pop. Both sums are formed ahead of the late pop select.
  assign added = full ? '0 : level_t'(refill);
  assign kept  = available + refund + added;
  assign spent = available + refund_spent + added;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      available <= '0;
    end else if (!enable) begin
      available <= cap;
    end else begin
      available <= pop ? spent : kept;
    end
  end

  assign open = !enable || !available[LevelBits-1];

`ifndef SYNTHESIS
  // count the debits whose length has not returned
  logic [ReserveBits-1:0] reserve;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve <= '0;
    end else begin
      case ({
        pop, land
      })
        2'b10:   reserve <= reserve + ReserveBits'(MaxCharge);
        2'b01:   reserve <= reserve - ReserveBits'(MaxCharge);
        default: reserve <= reserve;
      endcase
    end
  end

  // checks
  property p_reserve_bounded;
    @(posedge clk) disable iff (!rst_n)
      reserve <= ReserveBits'((Cfg.window_frames + 2) * MaxCharge);
  endproperty
  property p_land_reserved;
    @(posedge clk) disable iff (!rst_n) land |-> reserve != '0;
  endproperty
  property p_debt_bounded;
    @(posedge clk) disable iff (!rst_n) available >= -level_t'((Cfg.window_frames + 2) * MaxCharge);
  endproperty
  property p_charge_bounded;
    @(posedge clk) disable iff (!rst_n) land |-> land_bytes <= ChargeBits'(MaxCharge);
  endproperty
  a_reserve_bounded :
  assert property (p_reserve_bounded);
  a_land_reserved :
  assert property (p_land_reserved);
  a_debt_bounded :
  assert property (p_debt_bounded);
  a_charge_bounded :
  assert property (p_charge_bounded);
`endif

endmodule
