// WRED draw of one ingress port of the selected build, every port behind a flop

module krn_syn_adm_draw
  import krn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic load_in,
  output logic load_out
);

  localparam krn_cfg_t Cfg = KrnCfgBuild;
  localparam int unsigned ProbBits = 17;

  `include "krn_params.svh"
  `include "krn_types.svh"

  typedef struct packed {
    logic                                             load;
    logic [31:0]                                      seed;
    logic                                             req_valid;
    adm_req_t                                         req;
    logic [NumPorts-1:0][NumQueues-1:0]               wred_en;
    logic [NumPorts-1:0][NumQueues-1:0][ProbBits-1:0] prob;
  } inputs_t;

  typedef struct packed {
    logic [NumPorts-1:0] mark;
    logic [NumPorts-1:0] drop;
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

  krn_adm_wred_draw #(
    .Cfg      (Cfg),
    .adm_req_t(adm_req_t),
    .ProbBits (ProbBits)
  ) u_draw (
    .clk      (clk),
    .rst_n    (rst_n),
    .load     (inputs.load),
    .seed     (inputs.seed),
    .req_valid(inputs.req_valid),
    .req      (inputs.req),
    .wred_en  (inputs.wred_en),
    .prob     (inputs.prob),
    .mark     (outputs.mark),
    .drop     (outputs.drop)
  );

endmodule
