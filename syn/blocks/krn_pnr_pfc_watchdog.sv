// PFC watchdog, every port behind a flop

module krn_pnr_pfc_watchdog
  import krn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic load_in,
  output logic load_out
);

  typedef struct packed {
    krn_port_cfg_t        port_cfg;
    krn_pfc_evt_t         pfc_evt;
    logic [NumPrios-1:0]  paused;
    logic [NumQueues-1:0] nonempty;
    logic [NumQueues-1:0] held;
    logic [NumPrios-1:0]  started;
  } inputs_t;

  typedef struct packed {
    logic [NumPrios-1:0] drain;
    krn_wd_evt_t         evt;
    krn_wd_state_t       state;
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

  krn_pfc_watchdog u_watchdog (
    .clk     (clk),
    .rst_n   (rst_n),
    .port_cfg(inputs.port_cfg),
    .pfc_evt (inputs.pfc_evt),
    .paused  (inputs.paused),
    .nonempty(inputs.nonempty),
    .held    (inputs.held),
    .started (inputs.started),
    .drain   (outputs.drain),
    .evt     (outputs.evt),
    .state   (outputs.state)
  );

endmodule
