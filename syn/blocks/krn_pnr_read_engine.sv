// Read engine of the selected build, every port behind a flop

module krn_pnr_read_engine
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
    logic [NumPorts-1:0]         frame_valid;
    rd_frame_t [NumPorts-1:0]    frame;
    logic [NumPorts-1:0]         head_drop;
    logic [NumPorts-1:0]         beat_ready;
    logic [NumPorts-1:0]         cell_skip;
    logic [NumBanks-1:0]         bank_rd_rsp_valid;
    bank_rd_rsp_t [NumBanks-1:0] bank_rd_rsp;
  } inputs_t;

  typedef struct packed {
    logic [NumPorts-1:0]         frame_ready;
    logic [NumPorts-1:0]         beat_valid;
    rd_beat_t [NumPorts-1:0]     beat;
    rd_stat_t [NumPorts-1:0]     stat;
    logic [NumBanks-1:0]         bank_rd_valid;
    bank_rd_req_t [NumBanks-1:0] bank_rd_req;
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

  krn_read_engine #(
    .Cfg          (Cfg),
    .cell_addr_t  (cell_addr_t),
    .rd_frame_t   (rd_frame_t),
    .rd_beat_t    (rd_beat_t),
    .rd_stat_t    (rd_stat_t),
    .bank_rd_req_t(bank_rd_req_t),
    .bank_rd_rsp_t(bank_rd_rsp_t)
  ) u_read_engine (
    .clk              (clk),
    .rst_n            (rst_n),
    .frame_valid      (inputs.frame_valid),
    .frame            (inputs.frame),
    .frame_ready      (outputs.frame_ready),
    .head_drop        (inputs.head_drop),
    .beat_valid       (outputs.beat_valid),
    .beat             (outputs.beat),
    .beat_ready       (inputs.beat_ready),
    .cell_skip        (inputs.cell_skip),
    .stat             (outputs.stat),
    .bank_rd_valid    (outputs.bank_rd_valid),
    .bank_rd_req      (outputs.bank_rd_req),
    .bank_rd_rsp_valid(inputs.bank_rd_rsp_valid),
    .bank_rd_rsp      (inputs.bank_rd_rsp)
  );

endmodule
