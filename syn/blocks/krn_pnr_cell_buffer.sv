// Cell buffer of the selected build, every port behind a flop

module krn_pnr_cell_buffer
  import krn_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgBuild
) (
  input  logic clk,
  input  logic rst_n,
  input  logic load_in,
  output logic load_out
);

  `include "krn_params.svh"
  `include "krn_types.svh"

  typedef struct packed {
    logic [NumPorts-1:0]         cell_wr_valid;
    cell_wr_t [NumPorts-1:0]     cell_wr;
    logic [NumBanks-1:0]         rd_valid;
    bank_rd_req_t [NumBanks-1:0] rd_req;
    logic [NumPorts-1:0]         rel_urgent;
    logic [2*NumPorts-1:0][1:0]  rel_valid;
    rel_t [2*NumPorts-1:0][1:0]  rel;
  } inputs_t;

  typedef struct packed {
    logic                             init_done;
    logic [NumBanks-1:0]              rd_rsp_valid;
    bank_rd_rsp_t [NumBanks-1:0]      rd_rsp;
    logic [2*NumPorts-1:0]            rel_ready;
    logic [NumBanks-1:0]              free_valid;
    logic [NumBanks-1:0][RowBits-1:0] free_row;
    logic [NumBanks-1:0]              free_evt_valid;
    free_evt_t [NumBanks-1:0]         free_evt;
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

  krn_cell_buffer #(
    .Cfg          (Cfg),
    .cell_addr_t  (cell_addr_t),
    .cell_wr_t    (cell_wr_t),
    .bank_rd_req_t(bank_rd_req_t),
    .bank_rd_rsp_t(bank_rd_rsp_t),
    .rel_t        (rel_t),
    .free_evt_t   (free_evt_t)
  ) u_cell_buffer (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (outputs.init_done),
    .cell_wr_valid (inputs.cell_wr_valid),
    .cell_wr       (inputs.cell_wr),
    .rd_valid      (inputs.rd_valid),
    .rd_req        (inputs.rd_req),
    .rd_rsp_valid  (outputs.rd_rsp_valid),
    .rd_rsp        (outputs.rd_rsp),
    .rel_urgent    (inputs.rel_urgent),
    .rel_valid     (inputs.rel_valid),
    .rel           (inputs.rel),
    .rel_ready     (outputs.rel_ready),
    .free_valid    (outputs.free_valid),
    .free_row      (outputs.free_row),
    .free_evt_valid(outputs.free_evt_valid),
    .free_evt      (outputs.free_evt)
  );

endmodule
