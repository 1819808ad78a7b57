// Release crossbar of the selected build's cell buffer, every port behind a flop

module krn_pnr_rel_xbar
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

  localparam int unsigned NumSources = 2 * NumPorts;

  typedef struct packed {
    logic                       enable;
    logic [NumPorts-1:0]        urgent;
    logic [NumSources-1:0][1:0] rel_valid;
    rel_t [NumSources-1:0][1:0] rel;
  } inputs_t;

  typedef struct packed {
    logic [NumSources-1:0] rel_ready;
    logic [NumBanks-1:0]   bank_valid;
    rel_t [NumBanks-1:0]   bank_rel;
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

  krn_rel_xbar #(
    .NumSources(NumSources),
    .NumBanks  (NumBanks),
    .QueueDepth(8),
    .rel_t     (rel_t)
  ) u_xbar (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (inputs.enable),
    .urgent    (inputs.urgent),
    .rel_valid (inputs.rel_valid),
    .rel       (inputs.rel),
    .rel_ready (outputs.rel_ready),
    .bank_valid(outputs.bank_valid),
    .bank_rel  (outputs.bank_rel)
  );

endmodule
