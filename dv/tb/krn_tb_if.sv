// Top-level testbench signals

interface krn_tb_if #(
    parameter krn_pkg::krn_cfg_t Cfg = krn_pkg::KrnCfgBuild
) (
    input logic clk
);
  logic                                                      rst_n;
  logic [       Cfg.num_ports-1:0][  Cfg.port_data_bits-1:0] rx_tdata;
  logic [       Cfg.num_ports-1:0][Cfg.port_data_bits/8-1:0] rx_tkeep;
  logic [       Cfg.num_ports-1:0]                           rx_tlast;
  logic [       Cfg.num_ports-1:0]                           rx_tvalid;
  logic [       Cfg.num_ports-1:0]                           rx_tready;
  logic [       Cfg.num_ports-1:0][       Cfg.num_ports+4:0] rx_tuser;
  logic [       Cfg.num_ports-1:0][  Cfg.port_data_bits-1:0] tx_tdata;
  logic [       Cfg.num_ports-1:0][Cfg.port_data_bits/8-1:0] tx_tkeep;
  logic [       Cfg.num_ports-1:0]                           tx_tlast;
  logic [       Cfg.num_ports-1:0]                           tx_tvalid;
  logic [       Cfg.num_ports-1:0]                           tx_tready;
  logic [       Cfg.num_ports-1:0]                           tx_tuser;
  logic [krn_pkg::CsrAddrBits-1:0]                           awaddr;
  logic                                                      awvalid;
  logic                                                      awready;
  logic [                    31:0]                           wdata;
  logic [                     3:0]                           wstrb;
  logic                                                      wvalid;
  logic                                                      wready;
  logic [                     1:0]                           bresp;
  logic                                                      bvalid;
  logic                                                      bready;
  logic [krn_pkg::CsrAddrBits-1:0]                           araddr;
  logic                                                      arvalid;
  logic                                                      arready;
  logic [                    31:0]                           rdata;
  logic [                     1:0]                           rresp;
  logic                                                      rvalid;
  logic                                                      rready;
  logic                                                      irq;
endinterface
