// CSR block of the selected build, every port behind a flop

module krn_pnr_csr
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
    logic [CsrAddrBits-1:0]                               s_axil_awaddr;
    logic [2:0]                                           s_axil_awprot;
    logic                                                 s_axil_awvalid;
    logic [31:0]                                          s_axil_wdata;
    logic [3:0]                                           s_axil_wstrb;
    logic                                                 s_axil_wvalid;
    logic                                                 s_axil_bready;
    logic [CsrAddrBits-1:0]                               s_axil_araddr;
    logic [2:0]                                           s_axil_arprot;
    logic                                                 s_axil_arvalid;
    logic                                                 s_axil_rready;
    logic                                                 init_done;
    logic [NumPorts-1:0][NumPrios-1:0]                    paused;
    logic [NumPorts-1:0][NumLossless-1:0]                 xoff;
    logic [CellCountBits-1:0]                             free_cells;
    krn_ingress_evt_t [NumPorts-1:0]                      ingress_evt;
    krn_adm_evt_t [NumPorts-1:0]                          adm_evt;
    krn_pfc_evt_t [NumPorts-1:0]                          pfc_evt;
    krn_egress_evt_t [NumPorts-1:0]                       egress_evt;
    adm_qevt_t [NumPorts-1:0]                             adm_qevt;
    krn_wd_evt_t [NumPorts-1:0]                           wd_evt;
    krn_wd_state_t [NumPorts-1:0]                         wd_state;
    logic [NumPorts-1:0][NumQueues-1:0][ThreshBits-1:0]   queue_depth;
    logic [NumPorts-1:0][NumGroups-1:0][ThreshBits-1:0]   shared_use;
    logic [NumPorts-1:0][NumLossless-1:0][ThreshBits-1:0] headroom_use;
    logic [ThreshBits-1:0]                                shared_free;
  } inputs_t;

  typedef struct packed {
    logic                           s_axil_awready;
    logic                           s_axil_wready;
    logic [1:0]                     s_axil_bresp;
    logic                           s_axil_bvalid;
    logic                           s_axil_arready;
    logic [31:0]                    s_axil_rdata;
    logic [1:0]                     s_axil_rresp;
    logic                           s_axil_rvalid;
    krn_port_cfg_t [NumPorts-1:0]   port_cfg;
    krn_glb_cfg_t                   glb_cfg;
    logic [QueueBits-1:0]           wred_queue;
    krn_wred_curve_t [NumPorts-1:0] wred_curve;
    logic                           seed_load;
    logic [NumPorts-1:0][31:0]      seed;
    logic                           irq;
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

  krn_csr #(
    .Cfg       (Cfg),
    .adm_qevt_t(adm_qevt_t)
  ) u_csr (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (inputs.s_axil_awaddr),
    .s_axil_awprot (inputs.s_axil_awprot),
    .s_axil_awvalid(inputs.s_axil_awvalid),
    .s_axil_awready(outputs.s_axil_awready),
    .s_axil_wdata  (inputs.s_axil_wdata),
    .s_axil_wstrb  (inputs.s_axil_wstrb),
    .s_axil_wvalid (inputs.s_axil_wvalid),
    .s_axil_wready (outputs.s_axil_wready),
    .s_axil_bresp  (outputs.s_axil_bresp),
    .s_axil_bvalid (outputs.s_axil_bvalid),
    .s_axil_bready (inputs.s_axil_bready),
    .s_axil_araddr (inputs.s_axil_araddr),
    .s_axil_arprot (inputs.s_axil_arprot),
    .s_axil_arvalid(inputs.s_axil_arvalid),
    .s_axil_arready(outputs.s_axil_arready),
    .s_axil_rdata  (outputs.s_axil_rdata),
    .s_axil_rresp  (outputs.s_axil_rresp),
    .s_axil_rvalid (outputs.s_axil_rvalid),
    .s_axil_rready (inputs.s_axil_rready),
    .port_cfg      (outputs.port_cfg),
    .glb_cfg       (outputs.glb_cfg),
    .wred_queue    (outputs.wred_queue),
    .wred_curve    (outputs.wred_curve),
    .seed_load     (outputs.seed_load),
    .seed          (outputs.seed),
    .init_done     (inputs.init_done),
    .paused        (inputs.paused),
    .xoff          (inputs.xoff),
    .free_cells    (inputs.free_cells),
    .ingress_evt   (inputs.ingress_evt),
    .adm_evt       (inputs.adm_evt),
    .pfc_evt       (inputs.pfc_evt),
    .egress_evt    (inputs.egress_evt),
    .adm_qevt      (inputs.adm_qevt),
    .wd_evt        (inputs.wd_evt),
    .wd_state      (inputs.wd_state),
    .queue_depth   (inputs.queue_depth),
    .shared_use    (inputs.shared_use),
    .headroom_use  (inputs.headroom_use),
    .shared_free   (inputs.shared_free),
    .irq           (outputs.irq)
  );

endmodule
