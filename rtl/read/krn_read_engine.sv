// Read engine

module krn_read_engine
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type cell_addr_t = logic,
    parameter type rd_frame_t = logic,
    parameter type rd_beat_t = logic,
    parameter type rd_stat_t = logic,
    parameter type bank_rd_req_t = logic,
    parameter type bank_rd_rsp_t = logic
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // frames entering each port's window
    input  logic         [Cfg.num_ports-1:0] frame_valid,
    input  rd_frame_t    [Cfg.num_ports-1:0] frame,
    output logic         [Cfg.num_ports-1:0] frame_ready,
    // head frame returned at the gate
    input  logic         [Cfg.num_ports-1:0] head_drop,
    // beats to egress
    output logic         [Cfg.num_ports-1:0] beat_valid,
    output rd_beat_t     [Cfg.num_ports-1:0] beat,
    input  logic         [Cfg.num_ports-1:0] beat_ready,
    input  logic         [Cfg.num_ports-1:0] cell_skip,
    output rd_stat_t     [Cfg.num_ports-1:0] stat,
    // bank reads
    output logic         [Cfg.num_banks-1:0] bank_rd_valid,
    output bank_rd_req_t [Cfg.num_banks-1:0] bank_rd_req,
    input  logic         [Cfg.num_banks-1:0] bank_rd_rsp_valid,
    input  bank_rd_rsp_t [Cfg.num_banks-1:0] bank_rd_rsp
);

  `include "krn_params.svh"

  localparam int unsigned NumLanes = 2 * NumPorts;

  logic         [NumLanes-1:0] lane_req_valid;
  cell_addr_t   [NumLanes-1:0] lane_req_addr;
  logic         [NumLanes-1:0] lane_grant;
  logic         [NumLanes-1:0] lane_rsp_valid;
  bank_rd_rsp_t [NumLanes-1:0] lane_rsp;

  // Per-port window, fetch and reassembly
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    krn_read_port #(
        .Cfg          (Cfg),
        .cell_addr_t  (cell_addr_t),
        .rd_frame_t   (rd_frame_t),
        .rd_beat_t    (rd_beat_t),
        .rd_stat_t    (rd_stat_t),
        .bank_rd_rsp_t(bank_rd_rsp_t)
    ) u_port (
        .clk        (clk),
        .rst_n      (rst_n),
        .frame_valid(frame_valid[port]),
        .frame      (frame[port]),
        .frame_ready(frame_ready[port]),
        .head_drop  (head_drop[port]),
        .beat_valid (beat_valid[port]),
        .beat       (beat[port]),
        .beat_ready (beat_ready[port]),
        .cell_skip  (cell_skip[port]),
        .stat       (stat[port]),
        .req_valid  (lane_req_valid[2*port+:2]),
        .req_addr   (lane_req_addr[2*port+:2]),
        .req_grant  (lane_grant[2*port+:2]),
        .rsp_valid  (lane_rsp_valid[2*port+:2]),
        .rsp        (lane_rsp[2*port+:2])
    );
  end

  // Bank arbitration and return lanes
  krn_read_xbar #(
      .Cfg          (Cfg),
      .cell_addr_t  (cell_addr_t),
      .bank_rd_req_t(bank_rd_req_t),
      .bank_rd_rsp_t(bank_rd_rsp_t)
  ) u_xbar (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane_req_valid   (lane_req_valid),
      .lane_req_addr    (lane_req_addr),
      .lane_grant       (lane_grant),
      .lane_rsp_valid   (lane_rsp_valid),
      .lane_rsp         (lane_rsp),
      .bank_rd_valid    (bank_rd_valid),
      .bank_rd_req      (bank_rd_req),
      .bank_rd_rsp_valid(bank_rd_rsp_valid),
      .bank_rd_rsp      (bank_rd_rsp)
  );

endmodule
