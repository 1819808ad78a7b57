// Ingress port 0 of the selected build, every port behind a flop

module krn_pnr_ingress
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
    logic                init_done;
    krn_port_cfg_t       port_cfg;
    logic [DataBits-1:0] rx_tdata;
    logic [KeepBits-1:0] rx_tkeep;
    logic                rx_tlast;
    logic                rx_tvalid;
    rx_user_t            rx_tuser;
    logic                adm_rsp_valid;
    adm_rsp_t            adm_rsp;
    alloc_rsp_t          alloc_rsp;
    logic                rel_ready;
    logic                frame_ready;
  } inputs_t;

  typedef struct packed {
    logic                                rx_tready;
    logic                                ctrl_valid;
    ctrl_beat_t                          ctrl_beat;
    logic                                adm_req_valid;
    adm_req_t                            adm_req;
    logic                                charge_valid;
    charge_t                             charge;
    logic [krn_frame_cell_bits(Cfg)-1:0] queue_cells;
    logic [NumPorts-1:0]                 queue_dest;
    logic [QueueBits-1:0]                queue_id;
    alloc_req_t                          alloc_req;
    logic                                cell_wr_valid;
    cell_wr_t                            cell_wr;
    logic                                rel_urgent;
    logic [1:0]                          rel_valid;
    rel_t [1:0]                          rel;
    logic                                frame_valid;
    frame_t                              frame;
    krn_ingress_evt_t                    evt;
    logic                                cancel_valid;
    logic [CopyBits-1:0]                 cancel_copies;
    logic [krn_frame_cell_bits(Cfg)-1:0] cancel_cells;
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

  krn_ingress #(
    .Cfg        (Cfg),
    .Port       (0),
    .cell_addr_t(cell_addr_t),
    .rx_user_t  (rx_user_t),
    .alloc_req_t(alloc_req_t),
    .alloc_rsp_t(alloc_rsp_t),
    .cell_wr_t  (cell_wr_t),
    .rel_t      (rel_t),
    .adm_req_t  (adm_req_t),
    .adm_rsp_t  (adm_rsp_t),
    .charge_t   (charge_t),
    .frame_t    (frame_t),
    .ctrl_beat_t(ctrl_beat_t)
  ) u_ingress (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_done    (inputs.init_done),
    .port_cfg     (inputs.port_cfg),
    .rx_tdata     (inputs.rx_tdata),
    .rx_tkeep     (inputs.rx_tkeep),
    .rx_tlast     (inputs.rx_tlast),
    .rx_tvalid    (inputs.rx_tvalid),
    .rx_tready    (outputs.rx_tready),
    .rx_tuser     (inputs.rx_tuser),
    .ctrl_valid   (outputs.ctrl_valid),
    .ctrl_beat    (outputs.ctrl_beat),
    .adm_req_valid(outputs.adm_req_valid),
    .adm_req      (outputs.adm_req),
    .adm_rsp_valid(inputs.adm_rsp_valid),
    .adm_rsp      (inputs.adm_rsp),
    .charge_valid (outputs.charge_valid),
    .charge       (outputs.charge),
    .queue_cells  (outputs.queue_cells),
    .queue_dest   (outputs.queue_dest),
    .queue_id     (outputs.queue_id),
    .alloc_req    (outputs.alloc_req),
    .alloc_rsp    (inputs.alloc_rsp),
    .cell_wr_valid(outputs.cell_wr_valid),
    .cell_wr      (outputs.cell_wr),
    .rel_urgent   (outputs.rel_urgent),
    .rel_valid    (outputs.rel_valid),
    .rel          (outputs.rel),
    .rel_ready    (inputs.rel_ready),
    .frame_valid  (outputs.frame_valid),
    .frame        (outputs.frame),
    .frame_ready  (inputs.frame_ready),
    .evt          (outputs.evt),
    .cancel_valid (outputs.cancel_valid),
    .cancel_copies(outputs.cancel_copies),
    .cancel_cells (outputs.cancel_cells)
  );

endmodule
