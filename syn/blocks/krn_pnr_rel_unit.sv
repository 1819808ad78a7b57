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

  // shift the inputs in and the captured outputs out
  krn_pnr_frame #(
    .inputs_t (inputs_t),
    .outputs_t(outputs_t)
  ) u_frame (
    .clk         (clk),
    .load_in     (load_in),
    .load_out    (load_out),
    .unit_inputs (inputs),
    .unit_outputs(outputs)
  );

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

endmodule
