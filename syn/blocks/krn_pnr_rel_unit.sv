// Release unit of one bank of the selected build's cell buffer, every port behind a flop

module krn_pnr_rel_unit
  import krn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic load_in,
  output logic load_out
);

  localparam krn_cfg_t Cfg = KrnCfgBuild;

  `include "krn_params.svh"
  `include "krn_types.svh"

  typedef struct packed {
    logic               clear_valid;
    logic [RowBits-1:0] clear_row;
    logic               in_valid;
    rel_t               in_rel;
  } inputs_t;

  typedef struct packed {
    logic               free_valid;
    logic [RowBits-1:0] free_row;
    logic               free_evt_valid;
    free_evt_t          free_evt;
  } outputs_t;

  inputs_t  inputs;
  outputs_t outputs;
  outputs_t captured;

  // shift the inputs in from one pin
  always_ff @(posedge clk) begin
    inputs <= {inputs[$bits(inputs_t)-2:0], load_in};
  end

  krn_rel_unit #(
    .Rows      (Cfg.bank_rows),
    .CopyBits  (CopyBits),
    .rel_t     (rel_t),
    .free_evt_t(free_evt_t)
  ) u_unit (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear_valid   (inputs.clear_valid),
    .clear_row     (inputs.clear_row),
    .in_valid      (inputs.in_valid),
    .in_rel        (inputs.in_rel),
    .free_valid    (outputs.free_valid),
    .free_row      (outputs.free_row),
    .free_evt_valid(outputs.free_evt_valid),
    .free_evt      (outputs.free_evt)
  );

  // capture the outputs while load_in is high, and shift them out to one pin otherwise
  always_ff @(posedge clk) begin
    captured <= load_in ? outputs : outputs_t'(captured >> 1);
    load_out <= captured[0];
  end

endmodule
