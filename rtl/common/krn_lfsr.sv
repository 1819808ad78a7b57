// Marking LFSR, 32-bit Galois, shifting right

module krn_lfsr #(
  parameter logic [31:0] Mask = 32'h8020_0003
) (
  input  logic        clk,
  input  logic        rst_n,
  input  logic        load,
  input  logic [31:0] seed,
  input  logic        step,
  output logic [31:0] state,
  output logic [31:0] state_next
);

  assign state_next = {1'b0, state[31:1]} ^ (state[0] ? Mask : 32'h0);

  // load or step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= 32'h1;
    end else if (load) begin
      state <= (seed == 32'h0) ? 32'h1 : seed;
    end else if (step) begin
      state <= state_next;
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_never_zero;
    @(posedge clk) disable iff (!rst_n) state != 32'h0;
  endproperty
  a_never_zero: assert property (p_never_zero);
`endif

endmodule
