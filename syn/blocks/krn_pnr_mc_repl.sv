// Multicast replicator of the selected build, every port behind a flop

module krn_pnr_mc_repl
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
    logic   frame_valid;
    frame_t frame;
    logic   enq_ready;
  } inputs_t;

  typedef struct packed {
    logic                                frame_ready;
    logic                                enq_valid;
    enq_t                                enq;
    logic [krn_desc_count_bits(Cfg)-1:0] backlog;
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

  krn_mc_repl #(
    .Cfg    (Cfg),
    .frame_t(frame_t),
    .enq_t  (enq_t)
  ) u_mc_repl (
    .clk        (clk),
    .rst_n      (rst_n),
    .frame_valid(inputs.frame_valid),
    .frame      (inputs.frame),
    .frame_ready(outputs.frame_ready),
    .enq_valid  (outputs.enq_valid),
    .enq        (outputs.enq),
    .enq_ready  (inputs.enq_ready),
    .backlog    (outputs.backlog)
  );

endmodule
