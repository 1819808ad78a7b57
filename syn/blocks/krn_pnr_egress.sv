// Egress port 0 of the selected build, every port behind a flop

module krn_pnr_egress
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
    logic                 init_done;
    krn_port_cfg_t        port_cfg;
    logic                 pop_rsp_valid;
    pop_rsp_t             pop_rsp;
    logic                 serve_valid;
    logic [QueueBits-1:0] serve_queue;
    logic                 rd_frame_ready;
    logic                 beat_valid;
    rd_beat_t             beat;
    rd_stat_t             rd_stat;
    logic [NumPrios-1:0]  paused;
    logic [NumPrios-1:0]  drain;
    logic                 pfc_valid;
    pfc_frame_t           pfc_frame;
    logic                 tx_tready;
    logic                 rel_ready;
  } inputs_t;

  typedef struct packed {
    logic                                  served_valid;
    logic [LenBits-1:0]                    served_len;
    logic [QueueBits-1:0]                  served_queue;
    logic [NumQueues-1:0]                  ret_pending;
    logic [krn_window_count_bits(Cfg)-1:0] window_free;
    logic                                  rd_frame_valid;
    rd_frame_t                             rd_frame;
    logic                                  head_drop;
    logic                                  beat_ready;
    logic                                  cell_skip;
    logic [NumPrios-1:0]                   started;
    logic [NumQueues-1:0]                  queue_held;
    logic                                  pfc_ready;
    logic [DataBits-1:0]                   tx_tdata;
    logic [KeepBits-1:0]                   tx_tkeep;
    logic                                  tx_tlast;
    logic                                  tx_tvalid;
    logic                                  tx_tuser;
    logic [1:0]                            rel_valid;
    rel_t [1:0]                            rel;
    krn_egress_evt_t                       evt;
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

  krn_egress #(
    .Cfg        (Cfg),
    .Port       (0),
    .desc_t     (desc_t),
    .pop_rsp_t  (pop_rsp_t),
    .rd_frame_t (rd_frame_t),
    .rd_beat_t  (rd_beat_t),
    .rd_stat_t  (rd_stat_t),
    .rel_t      (rel_t),
    .pfc_frame_t(pfc_frame_t)
  ) u_egress (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (inputs.init_done),
    .port_cfg      (inputs.port_cfg),
    .pop_rsp_valid (inputs.pop_rsp_valid),
    .pop_rsp       (inputs.pop_rsp),
    .serve_valid   (inputs.serve_valid),
    .serve_queue   (inputs.serve_queue),
    .served_valid  (outputs.served_valid),
    .served_len    (outputs.served_len),
    .served_queue  (outputs.served_queue),
    .ret_pending   (outputs.ret_pending),
    .window_free   (outputs.window_free),
    .rd_frame_valid(outputs.rd_frame_valid),
    .rd_frame      (outputs.rd_frame),
    .rd_frame_ready(inputs.rd_frame_ready),
    .head_drop     (outputs.head_drop),
    .beat_valid    (inputs.beat_valid),
    .beat          (inputs.beat),
    .beat_ready    (outputs.beat_ready),
    .cell_skip     (outputs.cell_skip),
    .rd_stat       (inputs.rd_stat),
    .paused        (inputs.paused),
    .drain         (inputs.drain),
    .started       (outputs.started),
    .queue_held    (outputs.queue_held),
    .pfc_valid     (inputs.pfc_valid),
    .pfc_frame     (inputs.pfc_frame),
    .pfc_ready     (outputs.pfc_ready),
    .tx_tdata      (outputs.tx_tdata),
    .tx_tkeep      (outputs.tx_tkeep),
    .tx_tlast      (outputs.tx_tlast),
    .tx_tvalid     (outputs.tx_tvalid),
    .tx_tready     (inputs.tx_tready),
    .tx_tuser      (outputs.tx_tuser),
    .rel_valid     (outputs.rel_valid),
    .rel           (outputs.rel),
    .rel_ready     (inputs.rel_ready),
    .evt           (outputs.evt)
  );

endmodule
