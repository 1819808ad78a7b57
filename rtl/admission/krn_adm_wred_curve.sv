// WRED probabilities of one egress port

module krn_adm_wred_curve
  import krn_pkg::*;
#(
    parameter  int unsigned ProbBits  = 17,
    localparam int unsigned SlopeBits = 16,
    localparam int unsigned ShiftBits = 5
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic            [NumQueues-1:0][ThreshBits-1:0] depth,
    // curve in force of one queue, the queues in turn
    input  logic            [QueueBits-1:0]                 queue,
    input  krn_wred_curve_t                                 curve,
    output logic            [NumQueues-1:0][  ProbBits-1:0] prob
);

  localparam int unsigned HighBits = ThreshBits - SlopeBits;
  localparam int unsigned LowProductBits = 2 * SlopeBits;
  localparam int unsigned HighProductBits = HighBits + SlopeBits;
  localparam int unsigned ProductBits = ThreshBits + SlopeBits;
  localparam logic [ProbBits-1:0] ProbAlways = ProbBits'(1) << SlopeBits;
  localparam logic [ProbBits-1:0] ProbClip = ProbAlways - ProbBits'(1);

  // Subtract the lower threshold
  logic                  sub_valid;
  logic [ QueueBits-1:0] sub_queue;
  logic                  sub_above;
  logic                  sub_below;
  logic [ThreshBits-1:0] sub_diff;
  logic [ SlopeBits-1:0] sub_mantissa;
  logic [ ShiftBits-1:0] sub_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_valid    <= 1'b0;
      sub_queue    <= '0;
      sub_above    <= 1'b0;
      sub_below    <= 1'b0;
      sub_diff     <= '0;
      sub_mantissa <= '0;
      sub_shift    <= '0;
    end else begin
      sub_valid    <= 1'b1;
      sub_queue    <= queue;
      sub_above    <= (depth[queue] >= curve.max);
      sub_below    <= (depth[queue] < curve.min);
      sub_diff     <= depth[queue] - curve.min;
      sub_mantissa <= curve.mantissa;
      sub_shift    <= curve.shift;
    end
  end

  // Multiply by the mantissa in two parts
  logic                       mul_valid;
  logic [      QueueBits-1:0] mul_queue;
  logic                       mul_above;
  logic                       mul_below;
  logic [ LowProductBits-1:0] mul_low;
  logic [HighProductBits-1:0] mul_high;
  logic [      ShiftBits-1:0] mul_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid <= 1'b0;
      mul_queue <= '0;
      mul_above <= 1'b0;
      mul_below <= 1'b0;
      mul_low   <= '0;
      mul_high  <= '0;
      mul_shift <= '0;
    end else begin
      mul_valid <= sub_valid;
      mul_queue <= sub_queue;
      mul_above <= sub_above;
      mul_below <= sub_below;
      mul_low <= LowProductBits'(sub_diff[SlopeBits-1:0]) * LowProductBits'(sub_mantissa);
      mul_high  <= HighProductBits'(sub_diff[ThreshBits-1:SlopeBits]) *
          HighProductBits'(sub_mantissa);
      mul_shift <= sub_shift;
    end
  end

  // Add the upper partial product
  // The upper part starts at bit 16, so the lower 16 bits of the low part pass through and
  // the add is 20 bits wide.
  logic                   add_valid;
  logic [  QueueBits-1:0] add_queue;
  logic                   add_above;
  logic                   add_below;
  logic [ProductBits-1:0] add_product;
  logic [  ShiftBits-1:0] add_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid   <= 1'b0;
      add_queue   <= '0;
      add_above   <= 1'b0;
      add_below   <= 1'b0;
      add_product <= '0;
      add_shift   <= '0;
    end else begin
      add_valid <= mul_valid;
      add_queue <= mul_queue;
      add_above <= mul_above;
      add_below <= mul_below;
      add_product <= {
        ThreshBits'(mul_low[LowProductBits-1:SlopeBits]) + ThreshBits'(mul_high),
        mul_low[SlopeBits-1:0]
      };
      add_shift <= mul_shift;
    end
  end

  // Shift, clip and store
  logic [ProductBits-1:0] shifted;
  logic [   ProbBits-1:0] prob_next;

  assign shifted = add_product >> add_shift;

  always_comb begin
    if (add_above) begin
      prob_next = ProbAlways;
    end else if (add_below) begin
      prob_next = '0;
    end else if (shifted[ProductBits-1:SlopeBits] != '0) begin
      prob_next = ProbClip;
    end else begin
      prob_next = ProbBits'(shifted);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prob <= '0;
    end else if (add_valid) begin
      prob[add_queue] <= prob_next;
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_queue_range;
    @(posedge clk) disable iff (!rst_n) queue < QueueBits'(NumQueues);
  endproperty
  a_queue_range :
  assert property (p_queue_range);

  for (genvar queue_index = 0; queue_index < NumQueues; queue_index++) begin : g_check
    property p_prob_range;
      @(posedge clk) disable iff (!rst_n) prob[queue_index] <= ProbAlways;
    endproperty
    a_prob_range :
    assert property (p_prob_range);
  end
`endif

endmodule
