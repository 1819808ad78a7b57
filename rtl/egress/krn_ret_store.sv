// Egress return store

module krn_ret_store
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type pop_rsp_t = logic,
    localparam int unsigned SlotBits = krn_clog2(Cfg.window_frames)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // serve requests
    input  logic                                   serve_valid,
    input  logic     [QueueBits-1:0]               serve_queue,
    // copies read out for the window
    output logic                                   copy_valid,
    output pop_rsp_t                               copy_frame,
    output logic     [QueueBits-1:0]               copy_queue,
    output logic     [ SlotBits-1:0]               copy_slot,
    // gate actions
    input  logic                                   append_valid,
    input  pop_rsp_t                               append_frame,
    input  logic                                   restart_valid,
    input  logic     [QueueBits-1:0]               restart_queue,
    input  logic                                   remove_valid,
    input  logic     [QueueBits-1:0]               remove_queue,
    // queue state
    output logic     [NumQueues-1:0]               held,
    output logic     [NumQueues-1:0][SlotBits-1:0] head_slot,
    output logic     [NumQueues-1:0]               full,
    output logic     [NumQueues-1:0]               ret_pending
);

  localparam int unsigned Slots = 2 ** SlotBits;
  localparam int unsigned CountBits = SlotBits + 1;
  localparam int unsigned AddrBits = QueueBits + SlotBits;
  localparam int unsigned Depth = NumQueues * Slots;
  localparam int unsigned FrameBits = $bits(pop_rsp_t);

  logic [NumQueues-1:0][ SlotBits-1:0] head;
  logic [NumQueues-1:0][CountBits-1:0] count;
  logic [NumQueues-1:0][CountBits-1:0] served;
  logic [NumQueues-1:0]                appended;
  logic [NumQueues-1:0]                removed;
  logic [NumQueues-1:0]                serving;
  logic [NumQueues-1:0]                restarted;
  logic [QueueBits-1:0]                append_queue;
  logic [ SlotBits-1:0]                append_slot;
  logic [ SlotBits-1:0]                serve_slot;
  logic [FrameBits-1:0]                read_data;

  assign append_queue = append_frame.desc.queue_id;
  assign append_slot  = head[append_queue] + SlotBits'(count[append_queue]);
  assign serve_slot   = head[serve_queue] + SlotBits'(served[serve_queue]);

  // entries in queue regions
  krn_ram_1r1w #(
      .Depth(Depth),
      .Width(FrameBits)
  ) u_ram (
      .clk    (clk),
      .wr_en  (append_valid),
      .wr_addr(AddrBits'({append_queue, append_slot})),
      .wr_data(append_frame),
      .rd_en  (serve_valid),
      .rd_addr(AddrBits'({serve_queue, serve_slot})),
      .rd_data(read_data)
  );

  assign copy_frame = pop_rsp_t'(read_data);

  // copy out one cycle after the serve
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid <= 1'b0;
      copy_queue <= '0;
      copy_slot  <= '0;
    end else begin
      copy_valid <= serve_valid;
      copy_queue <= serve_queue;
      copy_slot  <= serve_slot;
    end
  end

  // decode actions per queue
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      appended[q]  = append_valid && (append_queue == QueueBits'(q));
      removed[q]   = remove_valid && (remove_queue == QueueBits'(q));
      serving[q]   = serve_valid && (serve_queue == QueueBits'(q));
      restarted[q] = restart_valid && (restart_queue == QueueBits'(q));
    end
  end

  // per-queue pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head   <= '0;
      count  <= '0;
      served <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        head[q]  <= head[q] + SlotBits'(removed[q]);
        count[q] <= count[q] + CountBits'(appended[q]) - CountBits'(removed[q]);
        // A restart sends serving back to the oldest entry, and copies already out turn stale.
        if (restarted[q]) begin
          served[q] <= '0;
        end else begin
          served[q] <= served[q] + CountBits'(serving[q]) - CountBits'(removed[q]);
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      held[q]        = count[q] != '0;
      head_slot[q]   = head[q];
      full[q]        = count[q] == CountBits'(Slots);
      ret_pending[q] = served[q] != count[q];
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_append_room;
    @(posedge clk) disable iff (!rst_n) append_valid |-> !full[append_queue];
  endproperty
  property p_serve_pending;
    @(posedge clk) disable iff (!rst_n) serve_valid |-> ret_pending[serve_queue];
  endproperty
  property p_remove_served;
    @(posedge clk) disable iff (!rst_n) remove_valid |-> (served[remove_queue] != '0);
  endproperty
  property p_one_action;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        {append_valid, restart_valid, remove_valid}
    );
  endproperty
  a_append_room :
  assert property (p_append_room);
  a_serve_pending :
  assert property (p_serve_pending);
  a_remove_served :
  assert property (p_remove_served);
  a_one_action :
  assert property (p_one_action);

  for (genvar q = 0; q < NumQueues; q++) begin : g_check
    property p_served_bounded;
      @(posedge clk) disable iff (!rst_n) served[q] <= count[q];
    endproperty
    a_served_bounded :
    assert property (p_served_bounded);
  end
`endif

endmodule
