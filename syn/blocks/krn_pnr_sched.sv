// Scheduler of the selected build, every port behind a flop

module krn_pnr_sched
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
    krn_port_cfg_t                         port_cfg;
    logic [NumQueues-1:0]                  nonempty;
    logic [NumQueues-1:0]                  pop_hold;
    logic [NumPrios-1:0]                   paused;
    logic [NumPrios-1:0]                   drain;
    logic [krn_window_count_bits(Cfg)-1:0] window_free;
    logic [NumQueues-1:0]                  ret_pending;
    logic                                  pop_rsp_valid;
    pop_rsp_t                              pop_rsp;
    logic                                  pick_len_valid;
    logic [krn_len_bits(Cfg)-1:0]          pick_len;
    logic                                  served_valid;
    logic [krn_len_bits(Cfg)-1:0]          served_len;
    logic [QueueBits-1:0]                  served_queue;
  } inputs_t;

  typedef struct packed {
    logic                 pop_valid;
    pop_req_t             pop_req;
    logic                 serve_valid;
    logic [QueueBits-1:0] serve_queue;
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

  krn_sched #(
    .Cfg      (Cfg),
    .pop_req_t(pop_req_t),
    .pop_rsp_t(pop_rsp_t)
  ) u_sched (
    .clk           (clk),
    .rst_n         (rst_n),
    .port_cfg      (inputs.port_cfg),
    .nonempty      (inputs.nonempty),
    .pop_hold      (inputs.pop_hold),
    .paused        (inputs.paused),
    .drain         (inputs.drain),
    .window_free   (inputs.window_free),
    .ret_pending   (inputs.ret_pending),
    .pop_valid     (outputs.pop_valid),
    .pop_req       (outputs.pop_req),
    .pop_rsp_valid (inputs.pop_rsp_valid),
    .pop_rsp       (inputs.pop_rsp),
    .pick_len_valid(inputs.pick_len_valid),
    .pick_len      (inputs.pick_len),
    .serve_valid   (outputs.serve_valid),
    .serve_queue   (outputs.serve_queue),
    .served_valid  (inputs.served_valid),
    .served_len    (inputs.served_len),
    .served_queue  (inputs.served_queue)
  );

endmodule
