// PFC controller of the selected build, every port behind a flop

module krn_pnr_pfc_ctrl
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
    krn_port_cfg_t          port_cfg;
    logic                   ctrl_valid;
    ctrl_beat_t             ctrl_beat;
    logic [NumLossless-1:0] xoff;
    logic                   pfc_ready;
  } inputs_t;

  typedef struct packed {
    logic [NumPrios-1:0] paused;
    logic                pfc_valid;
    pfc_frame_t          pfc_frame;
    krn_pfc_evt_t        evt;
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

  krn_pfc_ctrl #(
    .Cfg        (Cfg),
    .ctrl_beat_t(ctrl_beat_t),
    .pfc_frame_t(pfc_frame_t)
  ) u_pfc_ctrl (
    .clk       (clk),
    .rst_n     (rst_n),
    .port_cfg  (inputs.port_cfg),
    .ctrl_valid(inputs.ctrl_valid),
    .ctrl_beat (inputs.ctrl_beat),
    .xoff      (inputs.xoff),
    .paused    (outputs.paused),
    .pfc_valid (outputs.pfc_valid),
    .pfc_frame (outputs.pfc_frame),
    .pfc_ready (inputs.pfc_ready),
    .evt       (outputs.evt)
  );

endmodule
