// Ingress port: parser, classifier, cell assembly

module krn_ingress
  import krn_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgLarge,
  parameter int unsigned Port = 0,
  parameter type cell_addr_t = logic,
  parameter type rx_user_t = logic,
  parameter type alloc_req_t = logic,
  parameter type alloc_rsp_t = logic,
  parameter type cell_wr_t = logic,
  parameter type rel_t = logic,
  parameter type adm_req_t = logic,
  parameter type adm_rsp_t = logic,
  parameter type charge_t = logic,
  parameter type frame_t = logic,
  parameter type ctrl_beat_t = logic
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic                              init_done,
  input  krn_port_cfg_t                     port_cfg,
  // receive stream
  input  logic [Cfg.port_data_bits-1:0]     rx_tdata,
  input  logic [Cfg.port_data_bits/8-1:0]   rx_tkeep,
  input  logic                              rx_tlast,
  input  logic                              rx_tvalid,
  output logic                              rx_tready,
  input  rx_user_t                          rx_tuser,
  // MAC control frames
  output logic                              ctrl_valid,
  output ctrl_beat_t                        ctrl_beat,
  // admission
  output logic                              adm_req_valid,
  output adm_req_t                          adm_req,
  input  logic                              adm_rsp_valid,
  input  adm_rsp_t                          adm_rsp,
  output logic                              charge_valid,
  output charge_t                           charge,
  // allocation
  output alloc_req_t                        alloc_req,
  input  alloc_rsp_t                        alloc_rsp,
  // cell writes
  output logic                              cell_wr_valid,
  output cell_wr_t                          cell_wr,
  // discard releases
  output logic [1:0]                        rel_valid,
  output rel_t [1:0]                        rel,
  input  logic                              rel_ready,
  // frame ends
  output logic                              frame_valid,
  output frame_t                            frame,
  input  logic                              frame_ready,
  // counters
  output krn_ingress_evt_t                  evt
);

  `include "krn_params.svh"

endmodule
