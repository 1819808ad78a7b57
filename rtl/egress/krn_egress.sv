// Egress port: window, return store, start gate, transmit, releases

module krn_egress
  import krn_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgLarge,
  parameter int unsigned Port = 0,
  parameter type desc_t = logic,
  parameter type pop_rsp_t = logic,
  parameter type rd_frame_t = logic,
  parameter type rd_beat_t = logic,
  parameter type rd_stat_t = logic,
  parameter type rel_t = logic,
  parameter type pfc_frame_t = logic
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  logic                                  init_done,
  input  krn_port_cfg_t                         port_cfg,
  // pops
  input  logic                                  pop_rsp_valid,
  input  pop_rsp_t                              pop_rsp,
  // scheduler
  input  logic                                  serve_valid,
  input  logic [QueueBits-1:0]                  serve_queue,
  output logic                                  served_valid,
  output logic [krn_len_bits(Cfg)-1:0]          served_len,
  output logic [QueueBits-1:0]                  served_queue,
  output logic [NumQueues-1:0]                  ret_pending,
  output logic [krn_window_count_bits(Cfg)-1:0] window_free,
  // read engine
  output logic                                  rd_frame_valid,
  output rd_frame_t                             rd_frame,
  input  logic                                  rd_frame_ready,
  output logic                                  head_drop,
  input  logic                                  beat_valid,
  input  rd_beat_t                              beat,
  output logic                                  beat_ready,
  input  rd_stat_t                              rd_stat,
  // pause state
  input  logic [NumPrios-1:0]                   paused,
  // PFC frames
  input  logic                                  pfc_valid,
  input  pfc_frame_t                            pfc_frame,
  output logic                                  pfc_ready,
  // transmit stream
  output logic [Cfg.port_data_bits-1:0]         tx_tdata,
  output logic [Cfg.port_data_bits/8-1:0]       tx_tkeep,
  output logic                                  tx_tlast,
  output logic                                  tx_tvalid,
  input  logic                                  tx_tready,
  output logic                                  tx_tuser,
  // releases
  output logic [1:0]                            rel_valid,
  output rel_t [1:0]                            rel,
  input  logic                                  rel_ready,
  // counters
  output krn_egress_evt_t                       evt
);

  `include "krn_params.svh"

endmodule
