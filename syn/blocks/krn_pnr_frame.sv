// Serial pin frame of a wrapped unit

module krn_pnr_frame #(
  parameter type inputs_t  = logic,
  parameter type outputs_t = logic
) (
  input  logic     clk,
  input  logic     load_in,
  output logic     load_out,
  output inputs_t  unit_inputs,
  input  outputs_t unit_outputs
);

  outputs_t captured;

  // shift the inputs in from one pin
  always_ff @(posedge clk) begin
    unit_inputs <= inputs_t'({unit_inputs, load_in});
  end

  // Keep every output bit in a flop of its own and shift it out. Folding the flops into one
  // XOR instead would cancel two outputs that are the same signal, and synthesis would then
  // remove both capture flops and leave the paths into them untimed.
  always_ff @(posedge clk) begin
    captured <= load_in ? unit_outputs : captured >> 1;
    load_out <= captured[0];
  end

`ifndef SYNTHESIS
  // checks
  property p_shift_in;
    @(posedge clk) 1'b1 |=> unit_inputs[0] == $past(load_in);
  endproperty
  property p_first_bit_out;
    @(posedge clk) load_in |=> ##1 load_out == $past(unit_outputs[0], 2);
  endproperty
  a_shift_in: assert property (p_shift_in);
  a_first_bit_out: assert property (p_first_bit_out);
`endif

endmodule
