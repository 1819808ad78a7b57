// Read engine of the selected build, every port behind a flop

module krn_pnr_read_engine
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
  outputs_t captured;

  // shift the inputs in from one pin
  always_ff @(posedge clk) begin
    inputs <= {inputs[$bits(inputs_t)-2:0], load_in};
  end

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

  // capture the outputs while load_in is high, and shift them out to one pin otherwise
  always_ff @(posedge clk) begin
    captured <= load_in ? outputs : outputs_t'(captured >> 1);
    load_out <= captured[0];
  end

endmodule
