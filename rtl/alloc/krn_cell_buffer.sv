// Cell buffer: data banks, link RAMs, release units

module krn_cell_buffer
  import krn_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgLarge,
  parameter type cell_addr_t = logic,
  parameter type cell_wr_t = logic,
  parameter type bank_rd_req_t = logic,
  parameter type bank_rd_rsp_t = logic,
  parameter type rel_t = logic,
  parameter type free_evt_t = logic
) (
  input  logic                                            clk,
  input  logic                                            rst_n,
  output logic                                            init_done,
  // cell writes
  input  logic [Cfg.num_ports-1:0]                        cell_wr_valid,
  input  cell_wr_t [Cfg.num_ports-1:0]                    cell_wr,
  // bank reads
  input  logic [Cfg.num_banks-1:0]                        rd_valid,
  input  bank_rd_req_t [Cfg.num_banks-1:0]                rd_req,
  output logic [Cfg.num_banks-1:0]                        rd_rsp_valid,
  output bank_rd_rsp_t [Cfg.num_banks-1:0]                rd_rsp,
  // releases, ingress sources first, then egress sources
  input  logic [2*Cfg.num_ports-1:0][1:0]                 rel_valid,
  input  rel_t [2*Cfg.num_ports-1:0][1:0]                 rel,
  output logic [2*Cfg.num_ports-1:0]                      rel_ready,
  // freed rows to the allocator
  output logic [Cfg.num_banks-1:0]                        free_valid,
  output logic [Cfg.num_banks-1:0][krn_row_bits(Cfg)-1:0] free_row,
  // freed cells to admission
  output logic [Cfg.num_banks-1:0]                        free_evt_valid,
  output free_evt_t [Cfg.num_banks-1:0]                   free_evt
);

  `include "krn_params.svh"

endmodule
