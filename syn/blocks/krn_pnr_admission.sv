// Admission of the selected build, every port behind a flop

module krn_pnr_admission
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
    krn_port_cfg_t [NumPorts-1:0]                      port_cfg;
    krn_glb_cfg_t                                      glb_cfg;
    logic [QueueBits-1:0]                              wred_queue;
    krn_wred_curve_t [NumPorts-1:0]                    wred_curve;
    logic                                              seed_load;
    logic [NumPorts-1:0][31:0]                         seed;
    logic [NumPorts-1:0]                               adm_req_valid;
    adm_req_t [NumPorts-1:0]                           adm_req;
    logic [NumPorts-1:0]                               charge_valid;
    charge_t [NumPorts-1:0]                            charge;
    logic [NumPorts-1:0][krn_frame_cell_bits(Cfg)-1:0] queue_cells;
    logic [NumPorts-1:0][NumPorts-1:0]                 queue_dest;
    logic [NumPorts-1:0][QueueBits-1:0]                queue_id;
    logic [NumBanks-1:0]                               free_evt_valid;
    free_evt_t [NumBanks-1:0]                          free_evt;
    logic [CellCountBits-1:0]                          free_cells;
    logic [NumPorts-1:0]                               enq_fire;
    logic [NumPorts-1:0][1:0]                          deq_fire;
    logic [NumPorts-1:0][1:0][QueueBits-1:0]           deq_queue;
    logic [NumPorts-1:0][DescCountBits-1:0]            desc_free;
    logic [NumPorts-1:0][DescCountBits-1:0]            repl_backlog;
    logic [NumPorts-1:0]                               cancel_valid;
    logic [NumPorts-1:0][CopyBits-1:0]                 cancel_copies;
    logic [NumPorts-1:0][krn_frame_cell_bits(Cfg)-1:0] cancel_cells;
  } inputs_t;

  typedef struct packed {
    logic [NumPorts-1:0]                                  adm_rsp_valid;
    adm_rsp_t [NumPorts-1:0]                              adm_rsp;
    logic [NumPorts-1:0][NumLossless-1:0]                 xoff;
    logic [NumPorts-1:0][NumQueues-1:0][ThreshBits-1:0]   queue_depth;
    logic [NumPorts-1:0][NumGroups-1:0][ThreshBits-1:0]   shared_use;
    logic [NumPorts-1:0][NumLossless-1:0][ThreshBits-1:0] headroom_use;
    logic [ThreshBits-1:0]                                shared_free;
    krn_adm_evt_t [NumPorts-1:0]                          evt;
    adm_qevt_t [NumPorts-1:0]                             qevt;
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

  krn_admission #(
    .Cfg       (Cfg),
    .adm_req_t (adm_req_t),
    .adm_rsp_t (adm_rsp_t),
    .adm_qevt_t(adm_qevt_t),
    .charge_t  (charge_t),
    .free_evt_t(free_evt_t)
  ) u_admission (
    .clk           (clk),
    .rst_n         (rst_n),
    .port_cfg      (inputs.port_cfg),
    .glb_cfg       (inputs.glb_cfg),
    .wred_queue    (inputs.wred_queue),
    .wred_curve    (inputs.wred_curve),
    .seed_load     (inputs.seed_load),
    .seed          (inputs.seed),
    .adm_req_valid (inputs.adm_req_valid),
    .adm_req       (inputs.adm_req),
    .adm_rsp_valid (outputs.adm_rsp_valid),
    .adm_rsp       (outputs.adm_rsp),
    .charge_valid  (inputs.charge_valid),
    .charge        (inputs.charge),
    .queue_cells   (inputs.queue_cells),
    .queue_dest    (inputs.queue_dest),
    .queue_id      (inputs.queue_id),
    .free_evt_valid(inputs.free_evt_valid),
    .free_evt      (inputs.free_evt),
    .free_cells    (inputs.free_cells),
    .enq_fire      (inputs.enq_fire),
    .deq_fire      (inputs.deq_fire),
    .deq_queue     (inputs.deq_queue),
    .desc_free     (inputs.desc_free),
    .repl_backlog  (inputs.repl_backlog),
    .cancel_valid  (inputs.cancel_valid),
    .cancel_copies (inputs.cancel_copies),
    .cancel_cells  (inputs.cancel_cells),
    .xoff          (outputs.xoff),
    .queue_depth   (outputs.queue_depth),
    .shared_use    (outputs.shared_use),
    .headroom_use  (outputs.headroom_use),
    .shared_free   (outputs.shared_free),
    .evt           (outputs.evt),
    .qevt          (outputs.qevt)
  );

endmodule
