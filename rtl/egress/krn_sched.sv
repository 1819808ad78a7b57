// Egress scheduler: CNP, strict priority, DWRR, shapers, PFC masks

module krn_sched
  import krn_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgLarge,
  parameter type pop_req_t = logic,
  parameter type pop_rsp_t = logic
) (
  input  logic                                       clk,
  input  logic                                       rst_n,
  input  krn_port_cfg_t                              port_cfg,
  // queue state
  input  logic [NumQueues-1:0]                       nonempty,
  input  logic [NumPrios-1:0]                        paused,
  input  logic [krn_window_count_bits(Cfg)-1:0]      window_free,
  input  logic [NumQueues-1:0]                       ret_pending,
  // pops and their lengths
  output logic                                       pop_valid,
  output pop_req_t                                   pop_req,
  input  logic                                       pop_rsp_valid,
  input  pop_rsp_t                                   pop_rsp,
  // serve a returned frame
  output logic                                       serve_valid,
  output logic [QueueBits-1:0]                       serve_queue,
  input  logic                                       served_valid,
  input  logic [krn_len_bits(Cfg)-1:0]               served_len,
  input  logic [QueueBits-1:0]                       served_queue
);

  `include "krn_params.svh"

endmodule
