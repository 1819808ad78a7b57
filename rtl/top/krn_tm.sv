// Karnal-TM top level

module krn_tm
  import krn_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgBuild
) (
  input  logic                                               clk,
  input  logic                                               rst_n,
  // receive streams
  input  logic [Cfg.num_ports-1:0][Cfg.port_data_bits-1:0]   rx_tdata,
  input  logic [Cfg.num_ports-1:0][Cfg.port_data_bits/8-1:0] rx_tkeep,
  input  logic [Cfg.num_ports-1:0]                           rx_tlast,
  input  logic [Cfg.num_ports-1:0]                           rx_tvalid,
  output logic [Cfg.num_ports-1:0]                           rx_tready,
  input  logic [Cfg.num_ports-1:0][Cfg.num_ports+4:0]        rx_tuser,
  // transmit streams
  output logic [Cfg.num_ports-1:0][Cfg.port_data_bits-1:0]   tx_tdata,
  output logic [Cfg.num_ports-1:0][Cfg.port_data_bits/8-1:0] tx_tkeep,
  output logic [Cfg.num_ports-1:0]                           tx_tlast,
  output logic [Cfg.num_ports-1:0]                           tx_tvalid,
  input  logic [Cfg.num_ports-1:0]                           tx_tready,
  output logic [Cfg.num_ports-1:0]                           tx_tuser,
  // AXI4-Lite slave
  input  logic [CsrAddrBits-1:0]                             s_axil_awaddr,
  input  logic [2:0]                                         s_axil_awprot,
  input  logic                                               s_axil_awvalid,
  output logic                                               s_axil_awready,
  input  logic [31:0]                                        s_axil_wdata,
  input  logic [3:0]                                         s_axil_wstrb,
  input  logic                                               s_axil_wvalid,
  output logic                                               s_axil_wready,
  output logic [1:0]                                         s_axil_bresp,
  output logic                                               s_axil_bvalid,
  input  logic                                               s_axil_bready,
  input  logic [CsrAddrBits-1:0]                             s_axil_araddr,
  input  logic [2:0]                                         s_axil_arprot,
  input  logic                                               s_axil_arvalid,
  output logic                                               s_axil_arready,
  output logic [31:0]                                        s_axil_rdata,
  output logic [1:0]                                         s_axil_rresp,
  output logic                                               s_axil_rvalid,
  input  logic                                               s_axil_rready,
  // interrupt
  output logic                                               irq
);

  `include "krn_params.svh"
  `include "krn_types.svh"

  // reset
  logic rst_sync_n;

  krn_reset_sync u_reset_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
  );

  // settings and status
  krn_port_cfg_t [NumPorts-1:0] port_cfg;
  krn_glb_cfg_t                 glb_cfg;

  // WRED curves and LFSR seeds, CSR block to admission
  logic [QueueBits-1:0]                wred_queue;
  krn_wred_curve_t [NumPorts-1:0]      wred_curve;
  logic                                seed_load;
  logic [NumPorts-1:0][31:0]           seed;
  logic                         alloc_init_done;
  logic                         buffer_init_done;
  logic                         qm_init_done;
  logic                         init_done;

  assign init_done = alloc_init_done && buffer_init_done && qm_init_done;

  // ingress side
  logic [NumPorts-1:0]                ctrl_valid;
  ctrl_beat_t [NumPorts-1:0]          ctrl_beat;
  logic [NumPorts-1:0]                adm_req_valid;
  adm_req_t [NumPorts-1:0]            adm_req;
  logic [NumPorts-1:0]                adm_rsp_valid;
  adm_rsp_t [NumPorts-1:0]            adm_rsp;
  logic [NumPorts-1:0]                charge_valid;
  charge_t [NumPorts-1:0]             charge;
  alloc_req_t [NumPorts-1:0]          alloc_req;
  alloc_rsp_t [NumPorts-1:0]          alloc_rsp;
  logic [NumPorts-1:0]                cell_wr_valid;
  cell_wr_t [NumPorts-1:0]            cell_wr;
  logic [NumPorts-1:0]                frame_valid;
  frame_t [NumPorts-1:0]              frame;
  logic [NumPorts-1:0]                frame_ready;
  krn_ingress_evt_t [NumPorts-1:0]    ingress_evt;
  logic [NumPorts-1:0]                enq_valid;
  enq_t [NumPorts-1:0]                enq;
  logic [NumPorts-1:0]                enq_ready;
  logic [NumPorts-1:0][krn_held_count_bits(Cfg)-1:0] repl_backlog;
  logic [NumPorts-1:0][krn_frame_cell_bits(Cfg)-1:0] queue_cells;
  logic [NumPorts-1:0][NumPorts-1:0]  queue_dest;
  logic [NumPorts-1:0][QueueBits-1:0] queue_id;
  logic [NumPorts-1:0]                cancel_valid;
  logic [NumPorts-1:0][CopyBits-1:0]  cancel_copies;
  logic [NumPorts-1:0][krn_frame_cell_bits(Cfg)-1:0] cancel_cells;

  // releases, ingress sources first
  logic [NumPorts-1:0]                rel_urgent;
  logic [2*NumPorts-1:0][1:0]         rel_valid;
  rel_t [2*NumPorts-1:0][1:0]         rel;
  logic [2*NumPorts-1:0]              rel_ready;

  // buffer and accounting
  logic [NumBanks-1:0]                free_valid;
  logic [NumBanks-1:0][RowBits-1:0]   free_row;
  logic [NumBanks-1:0]                free_evt_valid;
  free_evt_t [NumBanks-1:0]           free_evt;
  logic [CellCountBits-1:0]           free_cells;
  logic [NumBanks-1:0]                bank_rd_valid;
  bank_rd_req_t [NumBanks-1:0]        bank_rd_req;
  logic [NumBanks-1:0]                bank_rd_rsp_valid;
  bank_rd_rsp_t [NumBanks-1:0]        bank_rd_rsp;
  logic [NumPorts-1:0][DescCountBits-1:0] desc_free;
  logic [NumPorts-1:0][NumLossless-1:0]   xoff;
  logic [NumPorts-1:0][NumQueues-1:0][ThreshBits-1:0]   queue_depth;
  logic [NumPorts-1:0][NumGroups-1:0][ThreshBits-1:0]   shared_use;
  logic [NumPorts-1:0][NumLossless-1:0][ThreshBits-1:0] headroom_use;
  logic [ThreshBits-1:0]              shared_free;
  krn_adm_evt_t [NumPorts-1:0]        adm_evt;
  logic [NumPorts-1:0][1:0]           deq_fire;
  logic [NumPorts-1:0][1:0][QueueBits-1:0] deq_queue;

  // egress side
  logic [NumPorts-1:0]                pop_valid;
  pop_req_t [NumPorts-1:0]            pop_req;
  logic [NumPorts-1:0]                pop_rsp_valid;
  pop_rsp_t [NumPorts-1:0]            pop_rsp;
  logic [NumPorts-1:0]                pick_len_valid;
  logic [NumPorts-1:0][LenBits-1:0]   pick_len;
  logic [NumPorts-1:0][NumQueues-1:0] nonempty;
  logic [NumPorts-1:0][NumQueues-1:0] pop_hold;
  logic [NumPorts-1:0]                serve_valid;
  logic [NumPorts-1:0][QueueBits-1:0] serve_queue;
  logic [NumPorts-1:0]                served_valid;
  logic [NumPorts-1:0][LenBits-1:0]   served_len;
  logic [NumPorts-1:0][QueueBits-1:0] served_queue;
  logic [NumPorts-1:0][NumQueues-1:0] ret_pending;
  logic [NumPorts-1:0][$clog2(Cfg.window_frames+1)-1:0] window_free;
  logic [NumPorts-1:0]                rd_frame_valid;
  rd_frame_t [NumPorts-1:0]           rd_frame;
  logic [NumPorts-1:0]                rd_frame_ready;
  logic [NumPorts-1:0]                head_drop;
  logic [NumPorts-1:0]                beat_valid;
  rd_beat_t [NumPorts-1:0]            beat;
  logic [NumPorts-1:0]                beat_ready;
  logic [NumPorts-1:0]                cell_skip;
  rd_stat_t [NumPorts-1:0]            rd_stat;
  logic [NumPorts-1:0][NumPrios-1:0]  paused;
  logic [NumPorts-1:0]                pfc_valid;
  pfc_frame_t [NumPorts-1:0]          pfc_frame;
  logic [NumPorts-1:0]                pfc_ready;
  krn_pfc_evt_t [NumPorts-1:0]        pfc_evt;
  krn_egress_evt_t [NumPorts-1:0]     egress_evt;

  // PFC watchdog, a draining priority ignores received pause
  logic [NumPorts-1:0][NumPrios-1:0]  wd_drain;
  logic [NumPorts-1:0][NumPrios-1:0]  paused_gate;
  krn_wd_evt_t [NumPorts-1:0]         wd_evt;
  krn_wd_state_t [NumPorts-1:0]       wd_state;
  adm_qevt_t [NumPorts-1:0]           adm_qevt;
  logic [NumPorts-1:0][NumPrios-1:0]  wd_started;
  logic [NumPorts-1:0][NumQueues-1:0] queue_held;

  assign paused_gate = paused & ~wd_drain;

  // per-port units
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    rx_user_t rx_user;

    assign rx_user = rx_user_t'(rx_tuser[port]);

    krn_ingress #(
      .Cfg        (Cfg),
      .Port       (port),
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
      .rst_n        (rst_sync_n),
      .init_done    (init_done),
      .port_cfg     (port_cfg[port]),
      .rx_tdata     (rx_tdata[port]),
      .rx_tkeep     (rx_tkeep[port]),
      .rx_tlast     (rx_tlast[port]),
      .rx_tvalid    (rx_tvalid[port]),
      .rx_tready    (rx_tready[port]),
      .rx_tuser     (rx_user),
      .ctrl_valid   (ctrl_valid[port]),
      .ctrl_beat    (ctrl_beat[port]),
      .adm_req_valid(adm_req_valid[port]),
      .adm_req      (adm_req[port]),
      .adm_rsp_valid(adm_rsp_valid[port]),
      .adm_rsp      (adm_rsp[port]),
      .charge_valid (charge_valid[port]),
      .charge       (charge[port]),
      .queue_cells  (queue_cells[port]),
      .queue_dest   (queue_dest[port]),
      .queue_id     (queue_id[port]),
      .alloc_req    (alloc_req[port]),
      .alloc_rsp    (alloc_rsp[port]),
      .cell_wr_valid(cell_wr_valid[port]),
      .cell_wr      (cell_wr[port]),
      .rel_urgent   (rel_urgent[port]),
      .rel_valid    (rel_valid[port]),
      .rel          (rel[port]),
      .rel_ready    (rel_ready[port]),
      .frame_valid  (frame_valid[port]),
      .frame        (frame[port]),
      .frame_ready  (frame_ready[port]),
      .evt          (ingress_evt[port]),
      .cancel_valid (cancel_valid[port]),
      .cancel_copies(cancel_copies[port]),
      .cancel_cells (cancel_cells[port])
    );

    krn_mc_repl #(
      .Cfg    (Cfg),
      .frame_t(frame_t),
      .enq_t  (enq_t)
    ) u_mc_repl (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .frame_valid(frame_valid[port]),
      .frame      (frame[port]),
      .frame_ready(frame_ready[port]),
      .enq_valid  (enq_valid[port]),
      .enq        (enq[port]),
      .enq_ready  (enq_ready[port]),
      .backlog    (repl_backlog[port])
    );

    krn_pfc_ctrl #(
      .Cfg        (Cfg),
      .ctrl_beat_t(ctrl_beat_t),
      .pfc_frame_t(pfc_frame_t)
    ) u_pfc_ctrl (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .port_cfg  (port_cfg[port]),
      .ctrl_valid(ctrl_valid[port]),
      .ctrl_beat (ctrl_beat[port]),
      .xoff      (xoff[port]),
      .paused    (paused[port]),
      .pfc_valid (pfc_valid[port]),
      .pfc_frame (pfc_frame[port]),
      .pfc_ready (pfc_ready[port]),
      .evt       (pfc_evt[port])
    );

    krn_sched #(
      .Cfg      (Cfg),
      .pop_req_t(pop_req_t),
      .pop_rsp_t(pop_rsp_t)
    ) u_sched (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .port_cfg     (port_cfg[port]),
      .nonempty     (nonempty[port]),
      .pop_hold     (pop_hold[port]),
      .paused       (paused_gate[port]),
      .drain        (wd_drain[port]),
      .window_free  (window_free[port]),
      .ret_pending  (ret_pending[port]),
      .pop_valid    (pop_valid[port]),
      .pop_req      (pop_req[port]),
      .pop_rsp_valid(pop_rsp_valid[port]),
      .pop_rsp      (pop_rsp[port]),
      .pick_len_valid(pick_len_valid[port]),
      .pick_len     (pick_len[port]),
      .serve_valid  (serve_valid[port]),
      .serve_queue  (serve_queue[port]),
      .served_valid (served_valid[port]),
      .served_len   (served_len[port]),
      .served_queue (served_queue[port])
    );

    krn_egress #(
      .Cfg        (Cfg),
      .Port       (port),
      .desc_t     (desc_t),
      .pop_rsp_t  (pop_rsp_t),
      .rd_frame_t (rd_frame_t),
      .rd_beat_t  (rd_beat_t),
      .rd_stat_t  (rd_stat_t),
      .rel_t      (rel_t),
      .pfc_frame_t(pfc_frame_t)
    ) u_egress (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .init_done     (init_done),
      .port_cfg      (port_cfg[port]),
      .pop_rsp_valid (pop_rsp_valid[port]),
      .pop_rsp       (pop_rsp[port]),
      .serve_valid   (serve_valid[port]),
      .serve_queue   (serve_queue[port]),
      .served_valid  (served_valid[port]),
      .served_len    (served_len[port]),
      .served_queue  (served_queue[port]),
      .ret_pending   (ret_pending[port]),
      .window_free   (window_free[port]),
      .rd_frame_valid(rd_frame_valid[port]),
      .rd_frame      (rd_frame[port]),
      .rd_frame_ready(rd_frame_ready[port]),
      .head_drop     (head_drop[port]),
      .beat_valid    (beat_valid[port]),
      .beat          (beat[port]),
      .beat_ready    (beat_ready[port]),
      .cell_skip     (cell_skip[port]),
      .rd_stat       (rd_stat[port]),
      .paused        (paused_gate[port]),
      .drain         (wd_drain[port]),
      .started       (wd_started[port]),
      .queue_held    (queue_held[port]),
      .pfc_valid     (pfc_valid[port]),
      .pfc_frame     (pfc_frame[port]),
      .pfc_ready     (pfc_ready[port]),
      .tx_tdata      (tx_tdata[port]),
      .tx_tkeep      (tx_tkeep[port]),
      .tx_tlast      (tx_tlast[port]),
      .tx_tvalid     (tx_tvalid[port]),
      .tx_tready     (tx_tready[port]),
      .tx_tuser      (tx_tuser[port]),
      .rel_valid     (rel_valid[NumPorts+port]),
      .rel           (rel[NumPorts+port]),
      .rel_ready     (rel_ready[NumPorts+port]),
      .evt           (egress_evt[port])
    );

    krn_pfc_watchdog u_pfc_watchdog (
      .clk     (clk),
      .rst_n   (rst_sync_n),
      .port_cfg(port_cfg[port]),
      .pfc_evt (pfc_evt[port]),
      .paused  (paused[port]),
      .nonempty(nonempty[port]),
      .held    (queue_held[port]),
      .started (wd_started[port]),
      .drain   (wd_drain[port]),
      .evt     (wd_evt[port]),
      .state   (wd_state[port])
    );

    // queue depth down at each accepted egress release
    for (genvar lane = 0; lane < 2; lane++) begin : g_deq
      assign deq_fire[port][lane]  = rel_valid[NumPorts+port][lane] && rel_ready[NumPorts+port];
      assign deq_queue[port][lane] = rel[NumPorts+port][lane].queue_id;
    end
  end

  // shared units
  krn_cell_alloc #(
    .Cfg        (Cfg),
    .cell_addr_t(cell_addr_t),
    .alloc_req_t(alloc_req_t),
    .alloc_rsp_t(alloc_rsp_t)
  ) u_cell_alloc (
    .clk       (clk),
    .rst_n     (rst_sync_n),
    .init_done (alloc_init_done),
    .alloc_req (alloc_req),
    .alloc_rsp (alloc_rsp),
    .free_valid(free_valid),
    .free_row  (free_row),
    .free_cells(free_cells)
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
    .rst_n         (rst_sync_n),
    .init_done     (buffer_init_done),
    .cell_wr_valid (cell_wr_valid),
    .cell_wr       (cell_wr),
    .rd_valid      (bank_rd_valid),
    .rd_req        (bank_rd_req),
    .rd_rsp_valid  (bank_rd_rsp_valid),
    .rd_rsp        (bank_rd_rsp),
    .rel_urgent    (rel_urgent),
    .rel_valid     (rel_valid),
    .rel           (rel),
    .rel_ready     (rel_ready),
    .free_valid    (free_valid),
    .free_row      (free_row),
    .free_evt_valid(free_evt_valid),
    .free_evt      (free_evt)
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
    .rst_n         (rst_sync_n),
    .port_cfg      (port_cfg),
    .glb_cfg       (glb_cfg),
    .wred_queue    (wred_queue),
    .wred_curve    (wred_curve),
    .seed_load     (seed_load),
    .seed          (seed),
    .adm_req_valid (adm_req_valid),
    .adm_req       (adm_req),
    .adm_rsp_valid (adm_rsp_valid),
    .adm_rsp       (adm_rsp),
    .charge_valid  (charge_valid),
    .charge        (charge),
    .queue_cells   (queue_cells),
    .queue_dest    (queue_dest),
    .queue_id      (queue_id),
    .free_evt_valid(free_evt_valid),
    .free_evt      (free_evt),
    .free_cells    (free_cells),
    .enq_fire      (enq_valid & enq_ready),
    .deq_fire      (deq_fire),
    .deq_queue     (deq_queue),
    .desc_free     (desc_free),
    .repl_backlog  (repl_backlog),
    .cancel_valid  (cancel_valid),
    .cancel_copies (cancel_copies),
    .cancel_cells  (cancel_cells),
    .xoff          (xoff),
    .queue_depth   (queue_depth),
    .shared_use    (shared_use),
    .headroom_use  (headroom_use),
    .shared_free   (shared_free),
    .evt           (adm_evt),
    .qevt          (adm_qevt)
  );

  krn_qm #(
    .Cfg      (Cfg),
    .desc_t   (desc_t),
    .enq_t    (enq_t),
    .pop_req_t(pop_req_t),
    .pop_rsp_t(pop_rsp_t)
  ) u_qm (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .init_done    (qm_init_done),
    .enq_valid    (enq_valid),
    .enq          (enq),
    .enq_ready    (enq_ready),
    .pop_valid    (pop_valid),
    .pop_req      (pop_req),
    .pop_rsp_valid(pop_rsp_valid),
    .pop_rsp      (pop_rsp),
    .pick_len_valid(pick_len_valid),
    .pick_len     (pick_len),
    .nonempty     (nonempty),
    .pop_hold     (pop_hold),
    .desc_free    (desc_free)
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
    .rst_n            (rst_sync_n),
    .frame_valid      (rd_frame_valid),
    .frame            (rd_frame),
    .frame_ready      (rd_frame_ready),
    .head_drop        (head_drop),
    .beat_valid       (beat_valid),
    .beat             (beat),
    .beat_ready       (beat_ready),
    .cell_skip        (cell_skip),
    .stat             (rd_stat),
    .bank_rd_valid    (bank_rd_valid),
    .bank_rd_req      (bank_rd_req),
    .bank_rd_rsp_valid(bank_rd_rsp_valid),
    .bank_rd_rsp      (bank_rd_rsp)
  );

  krn_csr #(
    .Cfg       (Cfg),
    .adm_qevt_t(adm_qevt_t)
  ) u_csr (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .port_cfg      (port_cfg),
    .glb_cfg       (glb_cfg),
    .wred_queue    (wred_queue),
    .wred_curve    (wred_curve),
    .seed_load     (seed_load),
    .seed          (seed),
    .init_done     (init_done),
    .paused        (paused),
    .xoff          (xoff),
    .free_cells    (free_cells),
    .ingress_evt   (ingress_evt),
    .adm_evt       (adm_evt),
    .pfc_evt       (pfc_evt),
    .egress_evt    (egress_evt),
    .adm_qevt      (adm_qevt),
    .wd_evt        (wd_evt),
    .wd_state      (wd_state),
    .queue_depth   (queue_depth),
    .shared_use    (shared_use),
    .headroom_use  (headroom_use),
    .shared_free   (shared_free),
    .irq           (irq)
  );

endmodule
