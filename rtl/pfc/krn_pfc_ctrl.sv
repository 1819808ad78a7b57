// PFC MAC control: receive timers, frame generation and refresh

module krn_pfc_ctrl
  import krn_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgLarge,
  parameter type ctrl_beat_t = logic,
  parameter type pfc_frame_t = logic
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  krn_port_cfg_t         port_cfg,
  // received MAC control frames
  input  logic                  ctrl_valid,
  input  ctrl_beat_t            ctrl_beat,
  // group state from admission
  input  logic [NumLossless-1:0] xoff,
  // pause state to scheduler and gate
  output logic [NumPrios-1:0]   paused,
  // PFC frames to egress
  output logic                  pfc_valid,
  output pfc_frame_t            pfc_frame,
  input  logic                  pfc_ready,
  // counters
  output krn_pfc_evt_t          evt
);

  `include "krn_params.svh"

endmodule
