// Configuration and status registers

module krn_csr
  import krn_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgLarge
) (
  input  logic                                                       clk,
  input  logic                                                       rst_n,
  // AXI4-Lite slave
  input  logic [CsrAddrBits-1:0]                                     s_axil_awaddr,
  input  logic [2:0]                                                 s_axil_awprot,
  input  logic                                                       s_axil_awvalid,
  output logic                                                       s_axil_awready,
  input  logic [31:0]                                                s_axil_wdata,
  input  logic [3:0]                                                 s_axil_wstrb,
  input  logic                                                       s_axil_wvalid,
  output logic                                                       s_axil_wready,
  output logic [1:0]                                                 s_axil_bresp,
  output logic                                                       s_axil_bvalid,
  input  logic                                                       s_axil_bready,
  input  logic [CsrAddrBits-1:0]                                     s_axil_araddr,
  input  logic [2:0]                                                 s_axil_arprot,
  input  logic                                                       s_axil_arvalid,
  output logic                                                       s_axil_arready,
  output logic [31:0]                                                s_axil_rdata,
  output logic [1:0]                                                 s_axil_rresp,
  output logic                                                       s_axil_rvalid,
  input  logic                                                       s_axil_rready,
  // settings
  output krn_port_cfg_t [Cfg.num_ports-1:0]                          port_cfg,
  output krn_glb_cfg_t                                               glb_cfg,
  // status
  input  logic                                                       init_done,
  input  logic [Cfg.num_ports-1:0][NumPrios-1:0]                     paused,
  input  logic [Cfg.num_ports-1:0][NumLossless-1:0]                  xoff,
  input  logic [krn_cell_count_bits(Cfg)-1:0]                        free_cells,
  // counter events
  input  krn_ingress_evt_t [Cfg.num_ports-1:0]                       ingress_evt,
  input  krn_adm_evt_t [Cfg.num_ports-1:0]                           adm_evt,
  input  krn_pfc_evt_t [Cfg.num_ports-1:0]                           pfc_evt,
  input  krn_egress_evt_t [Cfg.num_ports-1:0]                        egress_evt,
  // telemetry
  input  logic [Cfg.num_ports-1:0][NumQueues-1:0][ThreshBits-1:0]   queue_depth,
  input  logic [Cfg.num_ports-1:0][NumGroups-1:0][ThreshBits-1:0]   shared_use,
  input  logic [Cfg.num_ports-1:0][NumLossless-1:0][ThreshBits-1:0] headroom_use,
  // interrupt
  output logic                                                       irq
);

  `include "krn_params.svh"

endmodule
