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
  outputs_t captured;

  // shift the inputs in from one pin
  always_ff @(posedge clk) begin
    inputs <= {inputs[$bits(inputs_t)-2:0], load_in};
  end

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

  // capture every output, then fold the flops to one pin
  always_ff @(posedge clk) begin
    captured <= outputs;
    load_out <= ^captured;
  end

endmodule
