// Queue manager

module krn_qm
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type desc_t = logic,
    parameter type enq_t = logic,
    parameter type pop_req_t = logic,
    parameter type pop_rsp_t = logic
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    output logic                                                       init_done,
    // enqueues, one per ingress port
    input  logic     [Cfg.num_ports-1:0]                               enq_valid,
    input  enq_t     [Cfg.num_ports-1:0]                               enq,
    output logic     [Cfg.num_ports-1:0]                               enq_ready,
    // pops, one per egress port
    input  logic     [Cfg.num_ports-1:0]                               pop_valid,
    input  pop_req_t [Cfg.num_ports-1:0]                               pop_req,
    output logic     [Cfg.num_ports-1:0]                               pop_rsp_valid,
    output pop_rsp_t [Cfg.num_ports-1:0]                               pop_rsp,
    // length of each popped frame, in the cycle after its pop
    output logic     [Cfg.num_ports-1:0]                               pick_len_valid,
    output logic     [Cfg.num_ports-1:0][       krn_len_bits(Cfg)-1:0] pick_len,
    // queue state
    output logic     [Cfg.num_ports-1:0][               NumQueues-1:0] nonempty,
    output logic     [Cfg.num_ports-1:0][               NumQueues-1:0] pop_hold,
    output logic     [Cfg.num_ports-1:0][krn_desc_count_bits(Cfg)-1:0] desc_free
);

  `include "krn_params.svh"

  localparam int unsigned IndexBits = DescBits;
  localparam int unsigned ReadQueueDepth = Cfg.window_frames;
  localparam int unsigned ReadCountBits = $clog2(ReadQueueDepth + 1);

  typedef struct packed {
    logic [PortBits-1:0]  iport;
    logic [IndexBits-1:0] index;
    logic [QueueBits-1:0] queue_id;
    logic                 refill;
  } pool_rd_t;

  logic [NumPorts-1:0][StampBits-1:0] now;

  // per ingress pool
  logic [NumPorts-1:0] enq_fire;
  logic [NumPorts-1:0][IndexBits-1:0] enq_index;
  logic [NumPorts-1:0] link_wr_valid;
  logic [NumPorts-1:0][IndexBits-1:0] link_wr_index;
  logic [NumPorts-1:0] pool_rd_valid;
  pool_rd_t [NumPorts-1:0] pool_rd;
  desc_t [NumPorts-1:0] pool_rd_desc;
  logic [NumPorts-1:0][IndexBits-1:0] pool_rd_next;
  logic [NumPorts-1:0][StampBits-1:0] pool_rd_stamp;
  logic [NumPorts-1:0][LenBits-1:0] pool_rd_next_len;
  logic [NumPorts-1:0][NumPorts-1:0] pool_grant;

  // per crossing block, indexed [ingress][egress]
  logic [NumPorts-1:0][NumPorts-1:0] blk_link_wr_valid;
  logic [NumPorts-1:0][NumPorts-1:0][IndexBits-1:0] blk_link_wr_index;
  logic [NumPorts-1:0][NumPorts-1:0][NumQueues-1:0] head_ready;
  logic [NumPorts-1:0][NumPorts-1:0][NumQueues-1:0][IndexBits-1:0] head_index;
  logic [NumPorts-1:0][NumPorts-1:0][NumQueues-1:0][StampBits-1:0] head_stamp;
  logic [NumPorts-1:0][NumPorts-1:0][NumQueues-1:0][LenBits-1:0] head_len;
  logic [NumPorts-1:0][NumPorts-1:0][NumQueues-1:0] succ_ready;
  logic [NumPorts-1:0][NumPorts-1:0][NumQueues-1:0] deep;
  logic [NumPorts-1:0][NumPorts-1:0][NumQueues-1:0] filled;
  logic [NumPorts-1:0][NumPorts-1:0][NumQueues-1:0] filled_two;

  // per egress pop pipeline
  logic [NumPorts-1:0] pick_valid;
  logic [NumPorts-1:0][QueueBits-1:0] pick_queue;
  logic [NumPorts-1:0] pick_found;
  logic [NumPorts-1:0][PortBits-1:0] pick_winner;
  logic [NumPorts-1:0] pick_fire;
  pool_rd_t [NumPorts-1:0] pick_rd;
  logic [NumPorts-1:0] read_push_ready;
  logic [NumPorts-1:0] read_valid;
  pool_rd_t read_head[NumPorts];
  logic [NumPorts-1:0] read_pop;
  logic [NumPorts-1:0][ReadCountBits-1:0] read_count;
  logic [NumPorts-1:0] data_valid;
  pool_rd_t [NumPorts-1:0] data_rd;

  // Raise init_done one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  // Descriptor pools
  for (genvar i = 0; i < NumPorts; i++) begin : g_pool
    assign enq_fire[i] = enq_valid[i] && enq_ready[i];

    // Count cycles for the enqueue stamp, one counter per ingress port. Each copy drives only
    // the crossing blocks and the pool of its port, and keep stops synthesis from merging the
    // copies, which are equal in every cycle.
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        now[i] <= '0;
      end else begin
        now[i] <= now[i] + 1'b1;
      end
    end

    always_comb begin
      link_wr_valid[i] = |blk_link_wr_valid[i];
      link_wr_index[i] = blk_link_wr_index[i][enq[i].eport];
    end

    krn_qm_pool #(
        .Cfg   (Cfg),
        .desc_t(desc_t)
    ) u_pool (
        .clk          (clk),
        .rst_n        (rst_n),
        .enq_ready    (enq_ready[i]),
        .enq_fire     (enq_fire[i]),
        .enq_desc     (enq[i].desc),
        .enq_index    (enq_index[i]),
        .link_wr_valid(link_wr_valid[i]),
        .link_wr_index(link_wr_index[i]),
        .link_wr_next (enq_index[i]),
        .link_wr_stamp(now[i]),
        .link_wr_len  (enq[i].desc.len),
        .rd_valid     (pool_rd_valid[i]),
        .rd_index     (pool_rd[i].index),
        .rd_desc      (pool_rd_desc[i]),
        .rd_next      (pool_rd_next[i]),
        .rd_stamp     (pool_rd_stamp[i]),
        .rd_next_len  (pool_rd_next_len[i]),
        .desc_free    (desc_free[i])
    );

    // Pool read arbiter across egress ports
    logic [NumPorts-1:0] want;
    logic [PortBits-1:0] grant_port;

    always_comb begin
      for (int unsigned e = 0; e < NumPorts; e++) begin
        want[e] = read_valid[e] && (read_head[e].iport == PortBits'(i));
      end
    end

    krn_qm_rd_arb #(
        .NumReq(NumPorts)
    ) u_arb (
        .clk   (clk),
        .rst_n (rst_n),
        .req   (want),
        .valid (pool_rd_valid[i]),
        .grant (pool_grant[i]),
        .winner(grant_port)
    );

    assign pool_rd[i] = read_head[grant_port];
  end

  // Crossing blocks
  for (genvar i = 0; i < NumPorts; i++) begin : g_in
    for (genvar e = 0; e < NumPorts; e++) begin : g_out
      logic enq_here;
      logic pop_here;
      logic refill_here;

      assign enq_here = enq_fire[i] && (enq[i].eport == PortBits'(e));
      assign pop_here = pick_fire[e] && (pick_winner[e] == PortBits'(i));
      assign refill_here = data_valid[e] && data_rd[e].refill && (data_rd[e].iport == PortBits'(i));

      krn_qm_xblock #(
          .Cfg(Cfg)
      ) u_block (
          .clk          (clk),
          .rst_n        (rst_n),
          .enq_valid    (enq_here),
          .enq_queue    (enq[i].desc.queue_id),
          .enq_index    (enq_index[i]),
          .enq_stamp    (now[i]),
          .enq_len      (enq[i].desc.len),
          .pop_valid    (pop_here),
          .pop_queue    (pick_queue[e]),
          .refill_valid (refill_here),
          .refill_queue (data_rd[e].queue_id),
          .refill_index (pool_rd_next[i]),
          .refill_stamp (pool_rd_stamp[i]),
          .refill_len   (pool_rd_next_len[i]),
          .link_wr_valid(blk_link_wr_valid[i][e]),
          .link_wr_index(blk_link_wr_index[i][e]),
          .head_ready   (head_ready[i][e]),
          .head_index   (head_index[i][e]),
          .head_stamp   (head_stamp[i][e]),
          .head_len     (head_len[i][e]),
          .succ_ready   (succ_ready[i][e]),
          .deep         (deep[i][e]),
          .filled       (filled[i][e]),
          .filled_two   (filled_two[i][e])
      );
    end
  end

  // Egress pop pipeline
  for (genvar e = 0; e < NumPorts; e++) begin : g_pop
    logic [NumPorts-1:0]                cand_valid;
    logic [NumPorts-1:0][StampBits-1:0] cand_stamp;
    logic [NumPorts-1:0][IndexBits-1:0] cand_index;
    logic [NumPorts-1:0]                cand_deep;
    logic [NumPorts-1:0][  LenBits-1:0] cand_len;

    // Register the pop for the pick in the next cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pick_valid[e] <= 1'b0;
        pick_queue[e] <= '0;
      end else begin
        pick_valid[e] <= pop_valid[e];
        pick_queue[e] <= pop_req[e].queue_id;
      end
    end

    // Gather the heads of the picked queue
    // The index, refill and length of each head are chosen by the queue while the pick runs, so
    // only a choice among the ingress ports follows the winner.
    always_comb begin
      for (int unsigned i = 0; i < NumPorts; i++) begin
        cand_valid[i] = head_ready[i][e][pick_queue[e]];
        cand_stamp[i] = head_stamp[i][e][pick_queue[e]];
        cand_index[i] = head_index[i][e][pick_queue[e]];
        cand_deep[i]  = deep[i][e][pick_queue[e]];
        cand_len[i]   = head_len[i][e][pick_queue[e]];
      end
    end

    krn_qm_pick #(
        .NumCand  (NumPorts),
        .StampBits(StampBits)
    ) u_pick (
        .clk       (clk),
        .rst_n     (rst_n),
        .cand_valid(cand_valid),
        .cand_stamp(cand_stamp),
        .take      (pick_valid[e]),
        .found     (pick_found[e]),
        .winner    (pick_winner[e])
    );

    assign pick_fire[e]        = pick_valid[e] && pick_found[e];
    assign pick_rd[e].iport    = pick_winner[e];
    assign pick_rd[e].index    = cand_index[pick_winner[e]];
    assign pick_rd[e].queue_id = pick_queue[e];
    assign pick_rd[e].refill   = cand_deep[pick_winner[e]];
    assign pick_len_valid[e]   = pick_fire[e];
    assign pick_len[e]         = cand_len[pick_winner[e]];

    // Pool reads wait here for their pool
    krn_fifo #(
        .data_t(pool_rd_t),
        .Depth (ReadQueueDepth)
    ) u_read_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (pick_fire[e]),
        .in_ready (read_push_ready[e]),
        .in_data  (pick_rd[e]),
        .out_valid(read_valid[e]),
        .out_ready(read_pop[e]),
        .out_data (read_head[e]),
        .count    (read_count[e])
    );

    always_comb begin
      read_pop[e] = 1'b0;
      for (int unsigned i = 0; i < NumPorts; i++) begin
        read_pop[e] = read_pop[e] | pool_grant[i][e];
      end
    end

    // RAM output stage, then the registered response
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        data_valid[e]    <= 1'b0;
        pop_rsp_valid[e] <= 1'b0;
      end else begin
        data_valid[e]    <= read_pop[e];
        pop_rsp_valid[e] <= data_valid[e];
      end
    end

    always_ff @(posedge clk) begin
      if (read_pop[e]) begin
        data_rd[e] <= read_head[e];
      end
      if (data_valid[e]) begin
        pop_rsp[e].iport <= data_rd[e].iport;
        pop_rsp[e].desc  <= pool_rd_desc[data_rd[e].iport];
      end
    end

    // Queue state after the pick still pending on the queue
    // A pop is held while its pick could pass over a sub-list whose head is not yet known. The
    // winner of a pending pick is not known in time, so any sub-list of two frames or more
    // without a known successor holds the queue. Only registered state feeds the hold, to keep
    // the stamp compare off the scheduler's path.
    always_comb begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        logic [NumPorts-1:0] lists;
        logic                pending;
        logic                two_frames;
        logic                head_unknown;
        logic                succ_unknown;

        pending      = pick_valid[e] && (pick_queue[e] == QueueBits'(q));
        two_frames   = 1'b0;
        head_unknown = 1'b0;
        succ_unknown = 1'b0;
        for (int unsigned i = 0; i < NumPorts; i++) begin
          lists[i]     = filled[i][e][q];
          two_frames   = two_frames | filled_two[i][e][q];
          head_unknown = head_unknown | (filled[i][e][q] && !head_ready[i][e][q]);
          succ_unknown = succ_unknown | (filled_two[i][e][q] && !succ_ready[i][e][q]);
        end
        two_frames     = two_frames || ((lists & (lists - 1'b1)) != '0);
        nonempty[e][q] = pending ? two_frames : (lists != '0);
        pop_hold[e][q] = head_unknown || (pending && succ_unknown);
      end
    end
  end

`ifndef SYNTHESIS
  // Checks
  for (genvar p = 0; p < NumPorts; p++) begin : g_check
    logic heads_known;

    // Every sub-list of the picked queue that holds a frame shows its head
    always_comb begin
      heads_known = 1'b1;
      for (int unsigned i = 0; i < NumPorts; i++) begin
        if (filled[i][p][pick_queue[p]] && !head_ready[i][p][pick_queue[p]]) begin
          heads_known = 1'b0;
        end
      end
    end

    property p_pop_nonempty;
      @(posedge clk) disable iff (!rst_n) pop_valid[p] |-> nonempty[p][pop_req[p].queue_id];
    endproperty
    property p_pop_not_held;
      @(posedge clk) disable iff (!rst_n) pop_valid[p] |-> !pop_hold[p][pop_req[p].queue_id];
    endproperty
    property p_pick_found;
      @(posedge clk) disable iff (!rst_n) pick_valid[p] |-> pick_found[p];
    endproperty
    property p_pick_heads_known;
      @(posedge clk) disable iff (!rst_n) pick_valid[p] |-> heads_known;
    endproperty
    property p_read_queue_room;
      @(posedge clk) disable iff (!rst_n) pick_fire[p] |-> read_push_ready[p];
    endproperty
    property p_reads_within_window;
      @(posedge clk) disable iff (!rst_n) read_count[p] <= ReadCountBits'(Cfg.window_frames);
    endproperty
    a_pop_nonempty :
    assert property (p_pop_nonempty);
    a_pop_not_held :
    assert property (p_pop_not_held);
    a_pick_found :
    assert property (p_pick_found);
    a_pick_heads_known :
    assert property (p_pick_heads_known);
    a_read_queue_room :
    assert property (p_read_queue_room);
    a_reads_within_window :
    assert property (p_reads_within_window);
    a_link_write_one_block :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(blk_link_wr_valid[p]));

    // Track the pop cycle of every outstanding pop
    localparam int unsigned PopBound = NumPorts * Cfg.window_frames + 3;
    localparam int unsigned SlotBits = krn_clog2(ReadQueueDepth);
    localparam int unsigned PendBits = $clog2(ReadQueueDepth + 2);

    logic [StampBits-1:0] pop_cycle  [ReadQueueDepth];
    logic [ SlotBits-1:0] pop_wr;
    logic [ SlotBits-1:0] pop_rd;
    logic [ PendBits-1:0] pending;
    logic [StampBits-1:0] oldest_age;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pop_wr  <= '0;
        pop_rd  <= '0;
        pending <= '0;
      end else begin
        if (pop_valid[p]) begin
          pop_wr <= (pop_wr == SlotBits'(ReadQueueDepth - 1)) ? '0 : pop_wr + 1'b1;
        end
        if (pop_rsp_valid[p]) begin
          pop_rd <= (pop_rd == SlotBits'(ReadQueueDepth - 1)) ? '0 : pop_rd + 1'b1;
        end
        pending <= pending + PendBits'(pop_valid[p]) - PendBits'(pop_rsp_valid[p]);
      end
    end

    always_ff @(posedge clk) begin
      if (pop_valid[p]) begin
        pop_cycle[pop_wr] <= now[0];
      end
    end

    assign oldest_age = now[0] - pop_cycle[pop_rd];

    // At most a window of pops, each answered within the bound
    property p_pops_within_window;
      @(posedge clk) disable iff (!rst_n) pending <= PendBits'(ReadQueueDepth);
    endproperty
    property p_pop_latency_bounded;
      @(posedge clk) disable iff (!rst_n) (pending != '0) |-> (oldest_age <= StampBits'(PopBound));
    endproperty
    a_pops_within_window :
    assert property (p_pops_within_window);
    a_pop_latency_bounded :
    assert property (p_pop_latency_bounded);
  end

  // Check that the stamp copies agree
  for (genvar i = 1; i < NumPorts; i++) begin : g_now_check
    a_now_copies_equal :
    assert property (@(posedge clk) disable iff (!rst_n) now[i] == now[0]);
  end
`endif

endmodule
