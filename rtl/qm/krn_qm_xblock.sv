// Queue manager crossing block

module krn_qm_xblock
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    localparam int unsigned IndexBits = krn_clog2(Cfg.descs_per_port),
    localparam int unsigned StampBits = Cfg.stamp_bits,
    localparam int unsigned LenBits = krn_len_bits(Cfg)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // enqueue from the ingress port of this block
    input  logic                                enq_valid,
    input  logic [QueueBits-1:0]                enq_queue,
    input  logic [IndexBits-1:0]                enq_index,
    input  logic [StampBits-1:0]                enq_stamp,
    input  logic [  LenBits-1:0]                enq_len,
    // pop from the egress port of this block
    input  logic                                pop_valid,
    input  logic [QueueBits-1:0]                pop_queue,
    // link returned by the pool read of an earlier pop
    input  logic                                refill_valid,
    input  logic [QueueBits-1:0]                refill_queue,
    input  logic [IndexBits-1:0]                refill_index,
    input  logic [StampBits-1:0]                refill_stamp,
    input  logic [  LenBits-1:0]                refill_len,
    // next-but-one link write into the ingress pool
    output logic                                link_wr_valid,
    output logic [IndexBits-1:0]                link_wr_index,
    // sub-list heads
    output logic [NumQueues-1:0]                head_ready,
    output logic [NumQueues-1:0][IndexBits-1:0] head_index,
    output logic [NumQueues-1:0][StampBits-1:0] head_stamp,
    output logic [NumQueues-1:0][  LenBits-1:0] head_len,
    output logic [NumQueues-1:0]                succ_ready,
    output logic [NumQueues-1:0]                deep,
    // sub-list holds one frame or more, two frames or more
    output logic [NumQueues-1:0]                filled,
    output logic [NumQueues-1:0]                filled_two
);

  localparam int unsigned CountBits = $clog2(Cfg.descs_per_port + 1);

  typedef struct packed {
    logic                 known;
    logic [IndexBits-1:0] index;
    logic [StampBits-1:0] stamp;
    logic [LenBits-1:0]   len;
  } cached_t;

  typedef struct packed {
    logic [IndexBits-1:0] index;
    logic [StampBits-1:0] stamp;
    logic [LenBits-1:0]   len;
  } entry_t;

  logic    [NumQueues-1:0]                head_known_q;
  logic    [NumQueues-1:0]                succ_known_q;
  entry_t  [NumQueues-1:0]                head_data_q;
  entry_t  [NumQueues-1:0]                succ_data_q;
  logic    [NumQueues-1:0][CountBits-1:0] count_q;
  logic    [NumQueues-1:0][CountBits-1:0] count_d;
  cached_t [NumQueues-1:0]                head_q;
  cached_t [NumQueues-1:0]                head_d;
  cached_t [NumQueues-1:0]                succ_q;
  cached_t [NumQueues-1:0]                succ_d;
  logic    [NumQueues-1:0][IndexBits-1:0] pretail_q;
  logic    [NumQueues-1:0][IndexBits-1:0] pretail_d;
  logic    [NumQueues-1:0][IndexBits-1:0] tail_q;
  logic    [NumQueues-1:0][IndexBits-1:0] tail_d;
  logic    [NumQueues-1:0]                slot_waiting;
  cached_t                                enq_entry;
  cached_t                                refill_entry;

  assign enq_entry    = '{known: 1'b1, index: enq_index, stamp: enq_stamp, len: enq_len};
  assign refill_entry = '{
      known: 1'b1,
      index: refill_index,
      stamp: refill_stamp,
      len: refill_len
  };

  // Resolve pop, refill and enqueue in that order
  always_comb begin
    count_d       = count_q;
    head_d        = head_q;
    succ_d        = succ_q;
    pretail_d     = pretail_q;
    tail_d        = tail_q;
    link_wr_valid = 1'b0;
    link_wr_index = '0;
    slot_waiting  = '0;

    for (int unsigned q = 0; q < NumQueues; q++) begin
      // Move the successor up at a pop, a deeper list waiting for its link
      if (pop_valid && pop_queue == QueueBits'(q)) begin
        head_d[q]       = succ_q[q];
        succ_d[q].known = 1'b0;
        count_d[q]      = count_q[q] - 1'b1;
      end

      // Fill the first slot that waits for a link
      slot_waiting[q] = ((count_d[q] != '0) && !head_d[q].known) ||
                        ((count_d[q] >= CountBits'(2)) && !succ_d[q].known);
      if (refill_valid && refill_queue == QueueBits'(q)) begin
        if (!head_d[q].known) begin
          head_d[q] = refill_entry;
        end else begin
          succ_d[q] = refill_entry;
        end
      end

      // Append, or make the head of a list the pop just emptied
      if (enq_valid && enq_queue == QueueBits'(q)) begin
        if (count_d[q] == '0) begin
          head_d[q] = enq_entry;
        end else if (count_d[q] == CountBits'(1)) begin
          succ_d[q] = enq_entry;
        end else begin
          link_wr_valid = 1'b1;
          link_wr_index = pretail_q[q];
        end
        if (count_d[q] != '0) begin
          pretail_d[q] = tail_q[q];
        end
        tail_d[q]  = enq_index;
        count_d[q] = count_d[q] + 1'b1;
      end
    end
  end

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= '0;
      head_known_q <= '0;
      succ_known_q <= '0;
    end else begin
      count_q <= count_d;
      for (int unsigned q = 0; q < NumQueues; q++) begin
        head_known_q[q] <= head_d[q].known;
        succ_known_q[q] <= succ_d[q].known;
      end
    end
  end

  // Indices and stamps, qualified by the known bits and the count
  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      head_data_q[q] <= '{index: head_d[q].index, stamp: head_d[q].stamp, len: head_d[q].len};
      succ_data_q[q] <= '{index: succ_d[q].index, stamp: succ_d[q].stamp, len: succ_d[q].len};
    end
    pretail_q <= pretail_d;
    tail_q    <= tail_d;
  end

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      head_q[q] = '{
          known: head_known_q[q],
          index: head_data_q[q].index,
          stamp: head_data_q[q].stamp,
          len: head_data_q[q].len
      };
      succ_q[q] = '{
          known: succ_known_q[q],
          index: succ_data_q[q].index,
          stamp: succ_data_q[q].stamp,
          len: succ_data_q[q].len
      };
    end
  end

  // Head view and fill of each sub-list
  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      head_ready[q] = head_q[q].known;
      head_index[q] = head_q[q].index;
      head_stamp[q] = head_q[q].stamp;
      head_len[q]   = head_q[q].len;
      succ_ready[q] = succ_q[q].known;
      deep[q]       = (count_q[q] >= CountBits'(3));
      filled[q]     = (count_q[q] != '0);
      filled_two[q] = (count_q[q] >= CountBits'(2));
    end
  end

`ifndef SYNTHESIS
  // Checks
  for (genvar q = 0; q < NumQueues; q++) begin : g_check
    property p_pop_ready;
      @(posedge clk) disable iff (!rst_n) (pop_valid && pop_queue == QueueBits'(q)) |-> head_q[q].known;
    endproperty
    property p_refill_pending;
      @(posedge clk) disable iff (!rst_n)
        (refill_valid && refill_queue == QueueBits'(q)) |-> slot_waiting[q];
    endproperty
    property p_known_in_list;
      @(posedge clk) disable iff (!rst_n)
        (!head_q[q].known || count_q[q] >= CountBits'(1)) && (!succ_q[q].known || count_q[q] >= CountBits'(2));
    endproperty
    property p_count_bounded;
      @(posedge clk) disable iff (!rst_n) count_q[q] <= CountBits'(Cfg.descs_per_port);
    endproperty
    a_pop_ready :
    assert property (p_pop_ready);
    a_refill_pending :
    assert property (p_refill_pending);
    a_known_in_list :
    assert property (p_known_in_list);
    a_count_bounded :
    assert property (p_count_bounded);
  end
`endif

endmodule
