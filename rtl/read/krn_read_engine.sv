// Read engine: bank read arbitration, prefetch, reassembly

module krn_read_engine
  import krn_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgLarge,
  parameter type cell_addr_t = logic,
  parameter type rd_frame_t = logic,
  parameter type rd_beat_t = logic,
  parameter type rd_stat_t = logic,
  parameter type bank_rd_req_t = logic,
  parameter type bank_rd_rsp_t = logic
) (
  input  logic                                clk,
  input  logic                                rst_n,
  // frames entering each port's window
  input  logic [Cfg.num_ports-1:0]            frame_valid,
  input  rd_frame_t [Cfg.num_ports-1:0]       frame,
  output logic [Cfg.num_ports-1:0]            frame_ready,
  // head frame returned at the gate
  input  logic [Cfg.num_ports-1:0]            head_drop,
  // beats to egress
  output logic [Cfg.num_ports-1:0]            beat_valid,
  output rd_beat_t [Cfg.num_ports-1:0]        beat,
  input  logic [Cfg.num_ports-1:0]            beat_ready,
  output rd_stat_t [Cfg.num_ports-1:0]        stat,
  // bank reads
  output logic [Cfg.num_banks-1:0]            bank_rd_valid,
  output bank_rd_req_t [Cfg.num_banks-1:0]    bank_rd_req,
  input  logic [Cfg.num_banks-1:0]            bank_rd_rsp_valid,
  input  bank_rd_rsp_t [Cfg.num_banks-1:0]    bank_rd_rsp
);

  `include "krn_params.svh"

endmodule
