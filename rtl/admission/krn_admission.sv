// Admission and buffer accounting

module krn_admission
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type adm_req_t = logic,
    parameter type adm_rsp_t = logic,
    parameter type adm_qevt_t = logic,
    parameter type charge_t = logic,
    parameter type free_evt_t = logic
) (
    input logic clk,
    input logic rst_n,
    input krn_port_cfg_t [Cfg.num_ports-1:0] port_cfg,
    input krn_glb_cfg_t glb_cfg,
    // WRED curves in force, one queue per cycle, and the LFSR seeds of a commit
    input logic [QueueBits-1:0] wred_queue,
    input krn_wred_curve_t [Cfg.num_ports-1:0] wred_curve,
    input logic seed_load,
    input logic [Cfg.num_ports-1:0][31:0] seed,
    // per-frame decisions
    input logic [Cfg.num_ports-1:0] adm_req_valid,
    input adm_req_t [Cfg.num_ports-1:0] adm_req,
    output logic [Cfg.num_ports-1:0] adm_rsp_valid,
    output adm_rsp_t [Cfg.num_ports-1:0] adm_rsp,
    // per-cell charges and frees
    input logic [Cfg.num_ports-1:0] charge_valid,
    input charge_t [Cfg.num_ports-1:0] charge,
    // queue-depth charges of received cells of admitted copies
    input logic [Cfg.num_ports-1:0][krn_frame_cell_bits(Cfg)-1:0] queue_cells,
    input logic [Cfg.num_ports-1:0][Cfg.num_ports-1:0] queue_dest,
    input logic [Cfg.num_ports-1:0][QueueBits-1:0] queue_id,
    input logic [Cfg.num_banks-1:0] free_evt_valid,
    input free_evt_t [Cfg.num_banks-1:0] free_evt,
    input logic [krn_cell_count_bits(Cfg)-1:0] free_cells,
    // descriptors taken at enqueue, queue depth down at each egress release
    input logic [Cfg.num_ports-1:0] enq_fire,
    input logic [Cfg.num_ports-1:0][1:0] deq_fire,
    input logic [Cfg.num_ports-1:0][1:0][QueueBits-1:0] deq_queue,
    // descriptors and replication backlog per ingress port
    input logic [Cfg.num_ports-1:0][krn_desc_count_bits(Cfg)-1:0] desc_free,
    input logic [Cfg.num_ports-1:0][krn_held_count_bits(Cfg)-1:0] repl_backlog,
    // admitted frames discarded by the ingress, with their copies
    input logic [Cfg.num_ports-1:0] cancel_valid,
    input logic [Cfg.num_ports-1:0][$clog2(Cfg.num_ports+1)-1:0] cancel_copies,
    input logic [Cfg.num_ports-1:0][krn_frame_cell_bits(Cfg)-1:0] cancel_cells,
    // group pause state
    output logic [Cfg.num_ports-1:0][NumLossless-1:0] xoff,
    // telemetry
    output logic [Cfg.num_ports-1:0][NumQueues-1:0][ThreshBits-1:0] queue_depth,
    output logic [Cfg.num_ports-1:0][NumGroups-1:0][ThreshBits-1:0] shared_use,
    output logic [Cfg.num_ports-1:0][NumLossless-1:0][ThreshBits-1:0] headroom_use,
    output logic [ThreshBits-1:0] shared_free,
    output krn_adm_evt_t [Cfg.num_ports-1:0] evt,
    output adm_qevt_t [Cfg.num_ports-1:0] qevt
);

  `include "krn_params.svh"

  localparam int unsigned CancelBits = krn_frame_cell_bits(Cfg);
  localparam int unsigned FreeCountBits = $clog2(NumBanks + 1);
  localparam int unsigned ReserveSumBits = ThreshBits + 4;
  localparam int unsigned ProbBits = 17;

  // Register free events
  logic [NumBanks-1:0]               free_valid_q;
  logic [NumBanks-1:0][PortBits-1:0] free_iport_q;
  logic [NumBanks-1:0][         2:0] free_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= '0;
      free_iport_q <= '0;
      free_group_q <= '0;
    end else begin
      free_valid_q <= free_evt_valid;
      for (int bank = 0; bank < NumBanks; bank++) begin
        free_iport_q[bank] <= free_evt[bank].iport;
        free_group_q[bank] <= free_evt[bank].group;
      end
    end
  end

  // Register queue charges and release lanes
  logic [NumPorts-1:0][CancelBits-1:0]                queue_cells_q;
  logic [NumPorts-1:0][  NumPorts-1:0]                queue_dest_q;
  logic [NumPorts-1:0][ QueueBits-1:0]                queue_id_q;
  logic [NumPorts-1:0][CancelBits-1:0]                cancel_cells_q;
  logic [NumPorts-1:0][  NumPorts-1:0]                cancel_dest_q;
  logic [NumPorts-1:0][ QueueBits-1:0]                cancel_queue_q;
  logic [NumPorts-1:0][           1:0]                deq_valid_q;
  logic [NumPorts-1:0][           1:0][QueueBits-1:0] deq_queue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_cells_q  <= '0;
      queue_dest_q   <= '0;
      queue_id_q     <= '0;
      cancel_cells_q <= '0;
      cancel_dest_q  <= '0;
      cancel_queue_q <= '0;
      deq_valid_q    <= '0;
      deq_queue_q    <= '0;
    end else begin
      queue_cells_q <= queue_cells;
      queue_dest_q  <= queue_dest;
      queue_id_q    <= queue_id;
      for (int port = 0; port < NumPorts; port++) begin
        cancel_dest_q[port]  <= cancel_valid[port] ? charge[port].dest : '0;
        cancel_queue_q[port] <= charge[port].queue_id;
        cancel_cells_q[port] <= cancel_valid[port] ? cancel_cells[port] : CancelBits'(0);
      end
      deq_valid_q <= deq_fire;
      deq_queue_q <= deq_queue;
    end
  end

  // Register discards of admitted frames
  logic [NumPorts-1:0][CopyBits-1:0] cancel_copies_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_copies_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        cancel_copies_q[port] <= cancel_valid[port] ? cancel_copies[port] : CopyBits'(0);
      end
    end
  end

  // Count copies per answer
  logic [NumPorts-1:0][CopyBits-1:0] grant_copies;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      grant_copies[port] = (adm_rsp_valid[port] && adm_rsp[port].admit) ?
          CopyBits'($countones(adm_rsp[port].dest)) : CopyBits'(0);
    end
  end

  // Pool state
  logic [ThreshBits-1:0]                                   pool_free;
  logic                                                    pool_empty;
  logic [ThreshBits-1:0]                                   shared_total;
  logic [  NumPorts-1:0][ReserveSumBits-1:0]               reserve_sum;
  logic [  NumPorts-1:0]                                   shared_inc;
  logic [  NumPorts-1:0][ FreeCountBits-1:0]               shared_dec;

  // Status per port
  logic [  NumPorts-1:0][     NumGroups-1:0]               min_full;
  logic [  NumPorts-1:0][     NumGroups-1:0]               shared_full;
  logic [  NumPorts-1:0][   NumLossless-1:0]               headroom_full;
  logic [  NumPorts-1:0][ DescCountBits-1:0]               desc_spare;
  logic [  NumPorts-1:0]                                   repl_full;
  logic [  NumPorts-1:0][     NumQueues-1:0]               queue_full;

  // WRED settings, probabilities and outcomes
  logic [  NumPorts-1:0][     NumQueues-1:0]               wred_en;
  logic [  NumPorts-1:0][     NumQueues-1:0][ProbBits-1:0] wred_prob;
  logic [  NumPorts-1:0][      NumPorts-1:0]               wred_mark;
  logic [  NumPorts-1:0][      NumPorts-1:0]               wred_drop;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      wred_en[port] = port_cfg[port].wred_en;
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    krn_adm_group #(
        .Cfg      (Cfg),
        .PortIndex(port)
    ) u_group (
        .clk          (clk),
        .rst_n        (rst_n),
        .port_cfg     (port_cfg[port]),
        .pool_free    (pool_free),
        .pool_empty   (pool_empty),
        .charge_valid (charge_valid[port]),
        .charge_group (charge[port].group),
        .free_valid   (free_valid_q),
        .free_iport   (free_iport_q),
        .free_group   (free_group_q),
        .desc_free    (desc_free[port]),
        .repl_backlog (repl_backlog[port]),
        .grant_copies (grant_copies[port]),
        .enq_fire     (enq_fire[port]),
        .cancel_copies(cancel_copies_q[port]),
        .min_full     (min_full[port]),
        .shared_full  (shared_full[port]),
        .headroom_full(headroom_full[port]),
        .desc_spare   (desc_spare[port]),
        .repl_full    (repl_full[port]),
        .shared_inc   (shared_inc[port]),
        .shared_dec   (shared_dec[port]),
        .reserve_sum  (reserve_sum[port]),
        .xoff         (xoff[port]),
        .shared_use   (shared_use[port]),
        .headroom_use (headroom_use[port])
    );

    krn_adm_queue #(
        .Cfg       (Cfg),
        .PortIndex (port),
        .CancelBits(CancelBits)
    ) u_queue (
        .clk         (clk),
        .rst_n       (rst_n),
        .queue_limit (port_cfg[port].queue_limit),
        .charge_cells(queue_cells_q),
        .charge_dest (queue_dest_q),
        .charge_queue(queue_id_q),
        .cancel_cells(cancel_cells_q),
        .cancel_dest (cancel_dest_q),
        .cancel_queue(cancel_queue_q),
        .deq_valid   (deq_valid_q[port]),
        .deq_queue   (deq_queue_q[port]),
        .depth       (queue_depth[port]),
        .full        (queue_full[port])
    );

    krn_adm_wred_curve #(
        .ProbBits(ProbBits)
    ) u_wred_curve (
        .clk  (clk),
        .rst_n(rst_n),
        .depth(queue_depth[port]),
        .queue(wred_queue),
        .curve(wred_curve[port]),
        .prob (wred_prob[port])
    );

    krn_adm_wred_draw #(
        .Cfg      (Cfg),
        .PortIndex(port),
        .adm_req_t(adm_req_t),
        .ProbBits (ProbBits)
    ) u_wred_draw (
        .clk      (clk),
        .rst_n    (rst_n),
        .load     (seed_load),
        .seed     (seed[port]),
        .req_valid(adm_req_valid[port]),
        .req      (adm_req[port]),
        .wred_en  (wred_en),
        .prob     (wred_prob),
        .mark     (wred_mark[port]),
        .drop     (wred_drop[port])
    );
  end

  krn_adm_pool #(
      .Cfg(Cfg)
  ) u_pool (
      .clk           (clk),
      .rst_n         (rst_n),
      .global_reserve(glb_cfg.global_reserve),
      .free_cells    (free_cells),
      .reserve_sum   (reserve_sum),
      .shared_inc    (shared_inc),
      .shared_dec    (shared_dec),
      .pool_free     (pool_free),
      .pool_empty    (pool_empty),
      .shared_total  (shared_total)
  );

  krn_adm_decide #(
      .Cfg       (Cfg),
      .adm_req_t (adm_req_t),
      .adm_rsp_t (adm_rsp_t),
      .adm_qevt_t(adm_qevt_t)
  ) u_decide (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (adm_req_valid),
      .req          (adm_req),
      .rsp_valid    (adm_rsp_valid),
      .rsp          (adm_rsp),
      .evt          (evt),
      .qevt         (qevt),
      .wred_mark    (wred_mark),
      .wred_drop    (wred_drop),
      .min_full     (min_full),
      .shared_full  (shared_full),
      .headroom_full(headroom_full),
      .desc_spare   (desc_spare),
      .repl_full    (repl_full),
      .queue_full   (queue_full),
      .pool_free    (pool_free)
  );

  // Copy the free pool for the registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_free <= '0;
    end else begin
      shared_free <= pool_free;
    end
  end

  // Sink unused inputs
  logic unused_inputs;

  assign unused_inputs = ^shared_total;

endmodule
