// Queue manager: descriptor pools and sub-list crossing blocks

module krn_qm
  import krn_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgLarge,
  parameter type desc_t = logic,
  parameter type enq_t = logic,
  parameter type pop_req_t = logic,
  parameter type pop_rsp_t = logic
) (
  input  logic                                                   clk,
  input  logic                                                   rst_n,
  output logic                                                   init_done,
  // enqueues, one per ingress port
  input  logic [Cfg.num_ports-1:0]                               enq_valid,
  input  enq_t [Cfg.num_ports-1:0]                               enq,
  output logic [Cfg.num_ports-1:0]                               enq_ready,
  // pops, one per egress port
  input  logic [Cfg.num_ports-1:0]                               pop_valid,
  input  pop_req_t [Cfg.num_ports-1:0]                           pop_req,
  output logic [Cfg.num_ports-1:0]                               pop_rsp_valid,
  output pop_rsp_t [Cfg.num_ports-1:0]                           pop_rsp,
  // queue state
  output logic [Cfg.num_ports-1:0][NumQueues-1:0]                nonempty,
  output logic [Cfg.num_ports-1:0][krn_desc_count_bits(Cfg)-1:0] desc_free
);

  `include "krn_params.svh"

endmodule
