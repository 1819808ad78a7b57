// Cell allocator of the selected build, every port behind a flop

module krn_pnr_cell_alloc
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
    alloc_req_t [Cfg.num_ports-1:0]                  alloc_req;
    logic [Cfg.num_banks-1:0]                        free_valid;
    logic [Cfg.num_banks-1:0][krn_row_bits(Cfg)-1:0] free_row;
  } inputs_t;

  typedef struct packed {
    logic                                init_done;
    alloc_rsp_t [Cfg.num_ports-1:0]      alloc_rsp;
    logic [krn_cell_count_bits(Cfg)-1:0] free_cells;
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

  krn_cell_alloc #(
    .Cfg        (Cfg),
    .cell_addr_t(cell_addr_t),
    .alloc_req_t(alloc_req_t),
    .alloc_rsp_t(alloc_rsp_t)
  ) u_cell_alloc (
    .clk       (clk),
    .rst_n     (rst_n),
    .init_done (outputs.init_done),
    .alloc_req (inputs.alloc_req),
    .alloc_rsp (outputs.alloc_rsp),
    .free_valid(inputs.free_valid),
    .free_row  (inputs.free_row),
    .free_cells(outputs.free_cells)
  );

endmodule
