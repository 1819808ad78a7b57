// Crossing block proof harness
// Stimulus is made legal by construction rather than by assumptions, so the same
// harness runs under Verilator with random inputs. The pool's link RAM and its
// pending reads are modelled here, with any refill latency of one cycle or more.
// Requests go to queues 0 and 1 only, because the solver does not get far with
// all 13. Every queue runs the same logic, and the two share the link write port.

module krn_xblock_formal
  import krn_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       enq_try,
    input logic       enq_queue_in,
    input logic [1:0] enq_pick,
    input logic [1:0] enq_stamp_in,
    input logic       pop_try,
    input logic       pop_queue_in,
    input logic       refill_go
);

  localparam krn_cfg_t Cfg = '{
      num_ports: 2,
      port_data_bits: 8,
      cell_bytes: 1,
      num_cells: 32,
      num_banks: 4,
      bank_rows: 8,
      descs_per_port: 4,
      uc_queues: 8,
      mc_queues: 4,
      cnp_queues: 1,
      num_prios: 8,
      lossless_groups: 4,
      max_frame_bytes: 64,
      stamp_bits: 2,
      window_frames: 4,
      prefetch_cells: 4,
      gate_cells: 2,
      counter_bits: 8,
      bank_read_latency: 2
  };

  localparam int unsigned ActiveQueues = 2;
  localparam int unsigned NumDescs = Cfg.descs_per_port;
  localparam int unsigned IndexBits = krn_clog2(NumDescs);
  localparam int unsigned StampBits = Cfg.stamp_bits;
  localparam int unsigned LenBits = $clog2(NumDescs + 1);
  localparam int unsigned FrameLenBits = krn_len_bits(Cfg);
  localparam int unsigned ReadDepth = Cfg.window_frames;
  localparam int unsigned ReadCountBits = $clog2(ReadDepth + 1);

  typedef struct packed {
    logic [IndexBits-1:0] index;
    logic [StampBits-1:0] stamp;
  } link_t;

  typedef struct packed {
    logic [QueueBits-1:0] queue;
    logic [IndexBits-1:0] index;
  } read_t;

  logic                                enq_valid;
  logic [QueueBits-1:0]                enq_queue;
  logic [IndexBits-1:0]                enq_index;
  logic [StampBits-1:0]                enq_stamp;
  logic                                pop_valid;
  logic [QueueBits-1:0]                pop_queue;
  logic                                refill_valid;
  logic [QueueBits-1:0]                refill_queue;
  logic [IndexBits-1:0]                refill_index;
  logic [StampBits-1:0]                refill_stamp;
  logic                                link_wr_valid;
  logic [IndexBits-1:0]                link_wr_index;
  logic [NumQueues-1:0]                head_ready;
  logic [NumQueues-1:0][IndexBits-1:0] head_index;
  logic [NumQueues-1:0][StampBits-1:0] head_stamp;
  logic [NumQueues-1:0][FrameLenBits-1:0] head_len;
  logic                                len_right;
  logic [NumQueues-1:0]                succ_ready;
  logic [NumQueues-1:0]                deep;
  logic [NumQueues-1:0]                filled;
  logic [NumQueues-1:0]                filled_two;

  krn_qm_xblock #(
      .Cfg(Cfg)
  ) u_block (
      .clk          (clk),
      .rst_n        (rst_n),
      .enq_valid    (enq_valid),
      .enq_queue    (enq_queue),
      .enq_index    (enq_index),
      .enq_stamp    (enq_stamp),
      .enq_len      (FrameLenBits'(enq_index)),
      .pop_valid    (pop_valid),
      .pop_queue    (pop_queue),
      .refill_valid (refill_valid),
      .refill_queue (refill_queue),
      .refill_index (refill_index),
      .refill_stamp (refill_stamp),
      .refill_len   (FrameLenBits'(refill_index)),
      .link_wr_valid(link_wr_valid),
      .link_wr_index(link_wr_index),
      .head_ready   (head_ready),
      .head_index   (head_index),
      .head_stamp   (head_stamp),
      .head_len     (head_len),
      .succ_ready   (succ_ready),
      .deep         (deep),
      .filled       (filled),
      .filled_two   (filled_two)
  );

`ifdef FORMAL
  // Reset in the first cycle only
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb assume (rst_n == !first);
`endif

  // Shadow of every descriptor: its queue, its place from the head, its stamp
  logic  [     NumDescs-1:0]                listed;
  logic  [     NumDescs-1:0]                held;
  logic  [     NumDescs-1:0][QueueBits-1:0] owner;
  logic  [     NumDescs-1:0][IndexBits-1:0] place;
  logic  [     NumDescs-1:0][StampBits-1:0] stamp;
  logic  [     NumDescs-1:0]                uncached;
  logic  [    NumQueues-1:0][  LenBits-1:0] length;

  // Pool link RAM and the pool reads still in flight
  link_t [     NumDescs-1:0]                link;
  read_t [    ReadDepth-1:0]                reads;
  logic  [ReadCountBits-1:0]                read_count;

  // Pick a free descriptor at or after the offered index
  logic  [     NumDescs-1:0]                free;
  logic                                     free_found;

  always_comb begin
    free       = ~(listed | held);
    free_found = 1'b0;
    enq_index  = '0;
    for (int unsigned step = 0; step < NumDescs; step++) begin
      logic [IndexBits-1:0] candidate;
      candidate = enq_pick + IndexBits'(step);
      if (!free_found && free[candidate]) begin
        free_found = 1'b1;
        enq_index  = candidate;
      end
    end
  end

  // Drive the block with legal requests only
  logic read_room;

  always_comb begin
    refill_valid = refill_go && (read_count != '0);
    refill_queue = reads[0].queue;
    refill_index = link[reads[0].index].index;
    refill_stamp = link[reads[0].index].stamp;

    read_room = (read_count < ReadCountBits'(ReadDepth)) || refill_valid;
    pop_queue = QueueBits'(pop_queue_in);
    pop_valid = pop_try && head_ready[pop_queue] && (!deep[pop_queue] || read_room);

    enq_queue = QueueBits'(enq_queue_in);
    enq_stamp = enq_stamp_in;
    enq_valid = enq_try && free_found;
  end

  // Shadow after the pop of this cycle
  // A pop of a deep list leaves the new second frame uncached until its refill
  logic [NumQueues-1:0][  LenBits-1:0] length_mid;
  logic [ NumDescs-1:0][IndexBits-1:0] place_mid;
  logic [ NumDescs-1:0]                uncached_mid;
  logic                                deep_pop;
  logic [IndexBits-1:0]                popped;

  always_comb begin
    length_mid   = length;
    place_mid    = place;
    uncached_mid = uncached;
    deep_pop     = pop_valid && deep[pop_queue];
    popped       = head_index[pop_queue];
    if (pop_valid) begin
      length_mid[pop_queue] = length[pop_queue] - 1'b1;
      for (int unsigned index = 0; index < NumDescs; index++) begin
        if (listed[index] && owner[index] == pop_queue) begin
          place_mid[index] = place[index] - 1'b1;
          if (deep_pop && place[index] == IndexBits'(2)) uncached_mid[index] = 1'b1;
        end
      end
    end
  end

  // Advance the shadow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed     <= '0;
      held       <= '0;
      uncached   <= '0;
      length     <= '0;
      read_count <= '0;
    end else begin
      logic [ReadCountBits-1:0] count_next;

      length   <= length_mid;
      place    <= place_mid;
      uncached <= uncached_mid;
      count_next = read_count;

      if (pop_valid) begin
        listed[popped] <= 1'b0;
        held[popped]   <= deep_pop;
      end

      if (refill_valid) begin
        held[reads[0].index]   <= 1'b0;
        uncached[refill_index] <= 1'b0;
        for (int unsigned slot = 0; slot + 1 < ReadDepth; slot++) begin
          reads[slot] <= reads[slot+1];
        end
        count_next = count_next - 1'b1;
      end

      if (deep_pop) begin
        reads[count_next] <= '{queue: pop_queue, index: popped};
        count_next = count_next + 1'b1;
      end
      read_count <= count_next;

      if (enq_valid) begin
        listed[enq_index] <= 1'b1;
        uncached[enq_index] <= 1'b0;
        owner[enq_index] <= enq_queue;
        place[enq_index] <= IndexBits'(length_mid[enq_queue]);
        stamp[enq_index] <= enq_stamp;
        length[enq_queue] <= length_mid[enq_queue] + 1'b1;
      end

      if (link_wr_valid) begin
        link[link_wr_index] <= '{index: enq_index, stamp: enq_stamp};
      end
    end
  end

  // Properties
  logic [NumQueues-1:0] head_oldest;
  logic [NumQueues-1:0] head_shown;
  logic [NumQueues-1:0] succ_shown;
  logic [NumQueues-1:0] deep_matches;
  logic [NumQueues-1:0] fill_matches;
  logic                 link_write_right;
  logic                 refill_right;

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      logic [IndexBits-1:0] head;
      logic                 head_cached;
      logic                 succ_cached;
      head        = head_index[q];
      head_cached = 1'b0;
      succ_cached = 1'b0;
      for (int unsigned index = 0; index < NumDescs; index++) begin
        if (listed[index] && owner[index] == QueueBits'(q) && !uncached[index]) begin
          if (place[index] == IndexBits'(0)) head_cached = 1'b1;
          if (place[index] == IndexBits'(1)) succ_cached = 1'b1;
        end
      end
      head_oldest[q] = !head_ready[q] ||
                       (listed[head] && owner[head] == QueueBits'(q) && place[head] == '0 &&
                        stamp[head] == head_stamp[q]);
      head_shown[q] = (head_ready[q] == head_cached);
      succ_shown[q] = (succ_ready[q] == succ_cached);
      deep_matches[q] = (deep[q] == (length[q] >= LenBits'(3)));
      fill_matches[q] = (filled[q] == (length[q] != '0)) &&
                        (filled_two[q] == (length[q] >= LenBits'(2)));
    end

    // the link of an append goes into the frame two ahead of it
    link_write_right = 1'b1;
    if (link_wr_valid != (enq_valid && length_mid[enq_queue] >= LenBits'(2))) begin
      link_write_right = 1'b0;
    end
    if (link_wr_valid &&
        !(listed[link_wr_index] && owner[link_wr_index] == enq_queue &&
          (!pop_valid || pop_queue != enq_queue || link_wr_index != popped) &&
          LenBits'(place_mid[link_wr_index]) == length_mid[enq_queue] - LenBits'(2))) begin
      link_write_right = 1'b0;
    end

    // a refill brings the oldest uncached frame of its queue
    refill_right = 1'b1;
    if (refill_valid) begin
      if (!(listed[refill_index] && owner[refill_index] == refill_queue &&
            uncached_mid[refill_index] && stamp[refill_index] == refill_stamp)) begin
        refill_right = 1'b0;
      end
      for (int unsigned index = 0; index < NumDescs; index++) begin
        if (listed[index] && owner[index] == refill_queue && uncached_mid[index] &&
            place_mid[index] < place_mid[refill_index]) begin
          refill_right = 1'b0;
        end
      end
    end
  end

  // Invariants that close the induction
  // These read the block's state by hierarchical name, so they tie every cached
  // index, the tail, the frame before it and each link to a place in the shadow.
  logic [NumQueues-1:0] block_state_right;
  logic [NumQueues-1:0] places_right;
  logic [NumQueues-1:0] links_right;
  logic                 reads_right;

  always_comb begin
    for (int unsigned q = 0; q < NumQueues; q++) begin
      logic [  LenBits-1:0] members;
      logic [  LenBits-1:0] waiting_frames;
      logic [  LenBits-1:0] waiting_reads;
      logic [IndexBits-1:0] succ;
      logic [IndexBits-1:0] tail;
      logic [IndexBits-1:0] pretail;

      succ = u_block.succ_q[q].index;
      tail = u_block.tail_q[q];
      pretail = u_block.pretail_q[q];
      block_state_right[q] = (u_block.count_q[q] == length[q]) &&
          (!u_block.succ_q[q].known ||
           (listed[succ] && owner[succ] == QueueBits'(q) && place[succ] == IndexBits'(1) &&
            stamp[succ] == u_block.succ_q[q].stamp)) &&
          (length[q] < LenBits'(1) ||
           (listed[tail] && owner[tail] == QueueBits'(q) &&
            LenBits'(place[tail]) == length[q] - LenBits'(1))) &&
          (length[q] < LenBits'(2) ||
           (listed[pretail] && owner[pretail] == QueueBits'(q) &&
            LenBits'(place[pretail]) == length[q] - LenBits'(2)));

      members = '0;
      waiting_frames = '0;
      places_right[q] = 1'b1;
      links_right[q] = 1'b1;
      for (int unsigned index = 0; index < NumDescs; index++) begin
        if (listed[index] && owner[index] == QueueBits'(q)) begin
          logic [IndexBits-1:0] next;
          next    = link[index].index;
          members = members + 1'b1;
          if (uncached[index]) waiting_frames = waiting_frames + 1'b1;
          if (LenBits'(place[index]) >= length[q]) places_right[q] = 1'b0;
          if (uncached[index] && place[index] > IndexBits'(1)) places_right[q] = 1'b0;
          for (int unsigned other = 0; other < NumDescs; other++) begin
            if (other != index && listed[other] && owner[other] == QueueBits'(q) &&
                place[other] == place[index]) begin
              places_right[q] = 1'b0;
            end
          end
          if (LenBits'(place[index]) + LenBits'(2) < length[q] &&
              !(listed[next] && owner[next] == QueueBits'(q) &&
                place[next] == place[index] + IndexBits'(2) && stamp[next] == link[index].stamp)) begin
            links_right[q] = 1'b0;
          end
        end
      end
      waiting_reads = '0;
      for (int unsigned slot = 0; slot < ReadDepth; slot++) begin
        if (ReadCountBits'(slot) < read_count && reads[slot].queue == QueueBits'(q)) begin
          waiting_reads = waiting_reads + 1'b1;
        end
      end
      if (members != length[q] || waiting_frames != waiting_reads) places_right[q] = 1'b0;
    end

    // every read in flight is of a held frame whose link names an uncached frame
    reads_right = (read_count <= ReadCountBits'(ReadDepth)) && ((listed & held) == '0) &&
                  ((listed & uncached) == uncached);
    for (int unsigned index = 0; index < NumDescs; index++) begin
      logic [ReadCountBits-1:0] found;
      if (listed[index] && owner[index] >= QueueBits'(ActiveQueues)) reads_right = 1'b0;
      found = '0;
      for (int unsigned slot = 0; slot < ReadDepth; slot++) begin
        if (ReadCountBits'(slot) < read_count && reads[slot].index == IndexBits'(index)) begin
          found = found + 1'b1;
        end
      end
      if (found != ReadCountBits'(held[index])) reads_right = 1'b0;
    end
    for (int unsigned slot = 0; slot < ReadDepth; slot++) begin
      if (ReadCountBits'(slot) < read_count) begin
        logic [IndexBits-1:0] target;
        target = link[reads[slot].index].index;
        if (reads[slot].queue >= QueueBits'(ActiveQueues)) reads_right = 1'b0;
        if (!(listed[target] && owner[target] == reads[slot].queue && uncached[target] &&
              stamp[target] == link[reads[slot].index].stamp)) begin
          reads_right = 1'b0;
        end
        for (int unsigned later = slot + 1; later < ReadDepth; later++) begin
          if (ReadCountBits'(later) < read_count && reads[later].queue == reads[slot].queue &&
              place[link[reads[later].index].index] <= place[target]) begin
            reads_right = 1'b0;
          end
        end
      end
    end
  end

  a_block_state_right :
  assert property (@(posedge clk) !rst_n || block_state_right == '1);
  a_places_right :
  assert property (@(posedge clk) !rst_n || places_right == '1);
  a_links_right :
  assert property (@(posedge clk) !rst_n || links_right == '1);
  a_reads_right :
  assert property (@(posedge clk) !rst_n || reads_right);

  a_head_oldest :
  assert property (@(posedge clk) !rst_n || head_oldest == '1);
  a_head_shown :
  assert property (@(posedge clk) !rst_n || head_shown == '1);
  a_succ_shown :
  assert property (@(posedge clk) !rst_n || succ_shown == '1);
  a_deep_matches :
  assert property (@(posedge clk) !rst_n || deep_matches == '1);
  a_fill_matches :
  assert property (@(posedge clk) !rst_n || fill_matches == '1);
  a_link_write_right :
  assert property (@(posedge clk) !rst_n || link_write_right);
  a_refill_right :
  assert property (@(posedge clk) !rst_n || refill_right);


  // Every length is written with its index, so a known head or successor carries the length
  // of its index. The successor is included because it becomes the head at a pop.
  always_comb begin
    len_right = 1'b1;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (head_ready[q] && head_len[q] != FrameLenBits'(head_index[q])) begin
        len_right = 1'b0;
      end
      if (u_block.succ_known_q[q]
          && u_block.succ_data_q[q].len != FrameLenBits'(u_block.succ_data_q[q].index)) begin
        len_right = 1'b0;
      end
    end
  end

  assert property (@(posedge clk) !rst_n || len_right);
endmodule
