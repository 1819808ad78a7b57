// Cell allocator: rotating bank offer, free lists, link-half ownership

module krn_cell_alloc
  import krn_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgLarge,
  parameter type cell_addr_t = logic,
  parameter type alloc_req_t = logic,
  parameter type alloc_rsp_t = logic
) (
  input  logic                                          clk,
  input  logic                                          rst_n,
  output logic                                          init_done,
  // per-port allocation
  input  alloc_req_t [Cfg.num_ports-1:0]                alloc_req,
  output alloc_rsp_t [Cfg.num_ports-1:0]                alloc_rsp,
  // freed rows from the release units
  input  logic [Cfg.num_banks-1:0]                      free_valid,
  input  logic [Cfg.num_banks-1:0][krn_row_bits(Cfg)-1:0] free_row,
  // free cells, to admission
  output logic [krn_cell_count_bits(Cfg)-1:0]           free_cells
);

  `include "krn_params.svh"

endmodule
