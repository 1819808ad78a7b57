// Admission and buffer accounting

module krn_admission
  import krn_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgLarge,
  parameter type adm_req_t = logic,
  parameter type adm_rsp_t = logic,
  parameter type charge_t = logic,
  parameter type free_evt_t = logic,
  parameter type enq_t = logic
) (
  input  logic                                                       clk,
  input  logic                                                       rst_n,
  input  krn_port_cfg_t [Cfg.num_ports-1:0]                          port_cfg,
  input  krn_glb_cfg_t                                               glb_cfg,
  // per-frame decisions
  input  logic [Cfg.num_ports-1:0]                                   adm_req_valid,
  input  adm_req_t [Cfg.num_ports-1:0]                               adm_req,
  output logic [Cfg.num_ports-1:0]                                   adm_rsp_valid,
  output adm_rsp_t [Cfg.num_ports-1:0]                               adm_rsp,
  // per-cell charges and frees
  input  logic [Cfg.num_ports-1:0]                                   charge_valid,
  input  charge_t [Cfg.num_ports-1:0]                                charge,
  input  logic [Cfg.num_banks-1:0]                                   free_evt_valid,
  input  free_evt_t [Cfg.num_banks-1:0]                              free_evt,
  input  logic [krn_cell_count_bits(Cfg)-1:0]                        free_cells,
  // queue depth up at enqueue, down at each egress release
  input  logic [Cfg.num_ports-1:0]                                   enq_fire,
  input  enq_t [Cfg.num_ports-1:0]                                   enq,
  input  logic [Cfg.num_ports-1:0][1:0]                              deq_fire,
  input  logic [Cfg.num_ports-1:0][1:0][QueueBits-1:0]               deq_queue,
  // descriptors and replication backlog per ingress port
  input  logic [Cfg.num_ports-1:0][krn_desc_count_bits(Cfg)-1:0]     desc_free,
  input  logic [Cfg.num_ports-1:0][krn_desc_count_bits(Cfg)-1:0]     repl_backlog,
  // group pause state
  output logic [Cfg.num_ports-1:0][NumLossless-1:0]                  xoff,
  // telemetry
  output logic [Cfg.num_ports-1:0][NumQueues-1:0][ThreshBits-1:0]   queue_depth,
  output logic [Cfg.num_ports-1:0][NumGroups-1:0][ThreshBits-1:0]   shared_use,
  output logic [Cfg.num_ports-1:0][NumLossless-1:0][ThreshBits-1:0] headroom_use,
  output krn_adm_evt_t [Cfg.num_ports-1:0]                           evt
);

  `include "krn_params.svh"

endmodule
