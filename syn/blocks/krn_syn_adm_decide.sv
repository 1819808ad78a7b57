// Admission decision of the selected build, every port behind a flop

module krn_syn_adm_decide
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
    logic [NumPorts-1:0]                                   req_valid;
    adm_req_t [NumPorts-1:0]                               req;
    logic [NumPorts-1:0][NumPorts-1:0]                     wred_mark;
    logic [NumPorts-1:0][NumPorts-1:0]                     wred_drop;
    logic [NumPorts-1:0][NumGroups-1:0]                    min_full;
    logic [NumPorts-1:0][NumGroups-1:0]                    shared_full;
    logic [NumPorts-1:0][NumLossless-1:0]                  headroom_full;
    logic [NumPorts-1:0][$clog2(Cfg.descs_per_port+1)-1:0] desc_spare;
    logic [NumPorts-1:0]                                   repl_full;
    logic [NumPorts-1:0][NumQueues-1:0]                    queue_full;
    logic [ThreshBits-1:0]                                 pool_free;
  } inputs_t;

  typedef struct packed {
    logic [NumPorts-1:0]         rsp_valid;
    adm_rsp_t [NumPorts-1:0]     rsp;
    krn_adm_evt_t [NumPorts-1:0] evt;
    adm_qevt_t [NumPorts-1:0]    qevt;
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

  krn_adm_decide #(
    .Cfg       (Cfg),
    .adm_req_t (adm_req_t),
    .adm_rsp_t (adm_rsp_t),
    .adm_qevt_t(adm_qevt_t)
  ) u_decide (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (inputs.req_valid),
    .req          (inputs.req),
    .rsp_valid    (outputs.rsp_valid),
    .rsp          (outputs.rsp),
    .evt          (outputs.evt),
    .qevt         (outputs.qevt),
    .wred_mark    (inputs.wred_mark),
    .wred_drop    (inputs.wred_drop),
    .min_full     (inputs.min_full),
    .shared_full  (inputs.shared_full),
    .headroom_full(inputs.headroom_full),
    .desc_spare   (inputs.desc_spare),
    .repl_full    (inputs.repl_full),
    .queue_full   (inputs.queue_full),
    .pool_free    (inputs.pool_free)
  );

endmodule
