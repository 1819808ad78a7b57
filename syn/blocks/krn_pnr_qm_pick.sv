// Stamp pick of one egress port and read arbiter of one pool of the selected build's queue
// manager, every port behind a flop, reset through the synchronizer of krn_tm

module krn_pnr_qm_pick
  import krn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic load_in,
  output logic load_out
);

  localparam krn_cfg_t Cfg = KrnCfgBuild;

  `include "krn_params.svh"

  typedef struct packed {
    logic [NumPorts-1:0]                cand_valid;
    logic [NumPorts-1:0][StampBits-1:0] cand_stamp;
    logic                               take;
    logic [NumPorts-1:0]                req;
  } inputs_t;

  typedef struct packed {
    logic                found;
    logic [PortBits-1:0] winner;
    logic                grant_valid;
    logic [NumPorts-1:0] grant;
    logic [PortBits-1:0] grant_winner;
  } outputs_t;

  inputs_t  inputs;
  outputs_t outputs;
  logic     rst_sync_n;

  // Take the reset through the synchronizer, as every unit does in krn_tm, so that the
  // synchronizer is laid out too and the reset tree starts at its last flop.
  krn_reset_sync u_reset_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
  );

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

  krn_qm_pick #(
    .NumCand  (NumPorts),
    .StampBits(StampBits)
  ) u_pick (
    .clk       (clk),
    .rst_n     (rst_sync_n),
    .cand_valid(inputs.cand_valid),
    .cand_stamp(inputs.cand_stamp),
    .take      (inputs.take),
    .found     (outputs.found),
    .winner    (outputs.winner)
  );

  krn_qm_rd_arb #(
    .NumReq(NumPorts)
  ) u_arb (
    .clk   (clk),
    .rst_n (rst_sync_n),
    .req   (inputs.req),
    .valid (outputs.grant_valid),
    .grant (outputs.grant),
    .winner(outputs.grant_winner)
  );

endmodule
