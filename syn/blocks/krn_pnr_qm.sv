// Queue manager of the selected build, every port behind a flop

module krn_pnr_qm
  import krn_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgBuild
) (
  input  logic clk,
  input  logic rst_n,
  input  logic load_in,
  output logic load_out
);

  `include "krn_params.svh"
  `include "krn_types.svh"

  typedef struct packed {
    logic [NumPorts-1:0]     enq_valid;
    enq_t [NumPorts-1:0]     enq;
    logic [NumPorts-1:0]     pop_valid;
    pop_req_t [NumPorts-1:0] pop_req;
  } inputs_t;

  typedef struct packed {
    logic                                   init_done;
    logic [NumPorts-1:0]                    enq_ready;
    logic [NumPorts-1:0]                    pop_rsp_valid;
    pop_rsp_t [NumPorts-1:0]                pop_rsp;
    logic [NumPorts-1:0]                    pick_len_valid;
    logic [NumPorts-1:0][LenBits-1:0]       pick_len;
    logic [NumPorts-1:0][NumQueues-1:0]     nonempty;
    logic [NumPorts-1:0][NumQueues-1:0]     pop_hold;
    logic [NumPorts-1:0][DescCountBits-1:0] desc_free;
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

  krn_qm #(
    .Cfg      (Cfg),
    .desc_t   (desc_t),
    .enq_t    (enq_t),
    .pop_req_t(pop_req_t),
    .pop_rsp_t(pop_rsp_t)
  ) u_qm (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (outputs.init_done),
    .enq_valid     (inputs.enq_valid),
    .enq           (inputs.enq),
    .enq_ready     (outputs.enq_ready),
    .pop_valid     (inputs.pop_valid),
    .pop_req       (inputs.pop_req),
    .pop_rsp_valid (outputs.pop_rsp_valid),
    .pop_rsp       (outputs.pop_rsp),
    .pick_len_valid(outputs.pick_len_valid),
    .pick_len      (outputs.pick_len),
    .nonempty      (outputs.nonempty),
    .pop_hold      (outputs.pop_hold),
    .desc_free     (outputs.desc_free)
  );

endmodule
