// Enqueue sequencer and multicast replicator

module krn_mc_repl
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type frame_t = logic,
    parameter type enq_t = logic
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // frame ends
    input  logic                                  frame_valid,
    input  frame_t                                frame,
    output logic                                  frame_ready,
    // enqueues
    output logic                                  enq_valid,
    output enq_t                                  enq,
    input  logic                                  enq_ready,
    // copies waiting
    output logic   [krn_held_count_bits(Cfg)-1:0] backlog
);

  `include "krn_params.svh"

  localparam int unsigned QueueFrames = krn_repl_frames(Cfg);
  localparam int unsigned HeadFrames = 16;
  localparam int unsigned BacklogBits = krn_held_count_bits(Cfg);
  localparam int unsigned CountBits = $clog2(QueueFrames + 1);
  localparam int unsigned HeadCountBits = $clog2(HeadFrames + 1);

  logic                               queue_valid;
  // The replicator has no use for the cell count of a frame.
  /* verilator lint_off UNUSEDSIGNAL */
  frame_t                             queue_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               load;
  logic                               cur_valid;
  logic   [      $bits(enq.desc)-1:0] cur_desc;
  logic   [             NumPorts-1:0] cur_mark;
  logic   [            CountBits-1:0] queue_count;
  logic   [        HeadCountBits-1:0] head_count;
  logic                               head_push;
  frame_t                             head_in;
  logic                               head_ready;
  logic   [             NumPorts-1:0] pending;
  logic   [             PortBits-1:0] eport;
  logic   [             NumPorts-1:0] pending_next;
  logic                               fire;
  logic                               accept;

  // Count every frame waiting for replication
  assign frame_ready = (queue_count < CountBits'(QueueFrames));
  assign accept = frame_valid && frame_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else begin
      queue_count <= queue_count + CountBits'(accept) - CountBits'(load);
    end
  end

  // Frames next for replication, in flops
  krn_fifo #(
      .data_t(frame_t),
      .Depth (HeadFrames)
  ) u_frames (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (head_push),
      .in_ready (head_ready),
      .in_data  (head_in),
      .out_valid(queue_valid),
      .out_ready(load),
      .out_data (queue_head),
      .count    (head_count)
  );

  if (QueueFrames > HeadFrames) begin : g_spill
    localparam int unsigned SpillBits = $clog2(QueueFrames);

    logic [     SpillBits-1:0] wr_ptr;
    logic [     SpillBits-1:0] rd_ptr;
    logic [     CountBits-1:0] unread;
    logic                      direct;
    logic                      spill;
    logic                      read;
    logic                      read_q;
    logic [$bits(frame_t)-1:0] read_data;

    // Bypass the RAM while it holds nothing, so a short queue keeps the timing of the flops
    assign direct = (unread == '0) && !read_q && (head_count < HeadCountBits'(HeadFrames));
    assign spill  = accept && !direct;

    // Refill the head without looking at this cycle's load
    assign read   = (unread != '0) && ((32'(head_count) + 32'(read_q)) < HeadFrames);

    assign head_push = (accept && direct) || read_q;
    assign head_in   = read_q ? frame_t'(read_data) : frame;

    krn_ram_1r1w #(
        .Depth(QueueFrames),
        .Width($bits(frame_t))
    ) u_spill (
        .clk    (clk),
        .wr_en  (spill),
        .wr_addr(wr_ptr),
        .wr_data(frame),
        .rd_en  (read),
        .rd_addr(rd_ptr),
        .rd_data(read_data)
    );

    // Advance the RAM pointers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
        unread <= '0;
        read_q <= 1'b0;
      end else begin
        if (spill) begin
          wr_ptr <= (wr_ptr == SpillBits'(QueueFrames - 1)) ? '0 : wr_ptr + 1'b1;
        end
        if (read) begin
          rd_ptr <= (rd_ptr == SpillBits'(QueueFrames - 1)) ? '0 : rd_ptr + 1'b1;
        end
        unread <= unread + CountBits'(spill) - CountBits'(read);
        read_q <= read;
      end
    end

`ifndef SYNTHESIS
    // checks
    property p_spill_room;
      @(posedge clk) disable iff (!rst_n) spill |-> (32'(unread) < QueueFrames);
    endproperty
    property p_spill_in_count;
      @(posedge clk) disable iff (!rst_n)
        32'(queue_count) == 32'(head_count) + 32'(unread) + 32'(read_q);
    endproperty
    a_spill_room :
    assert property (p_spill_room);
    a_spill_in_count :
    assert property (p_spill_in_count);
`endif
  end else begin : g_flops
    assign head_push = accept;
    assign head_in   = frame;
  end

  // Pick the lowest destination still pending
  always_comb begin
    eport = '0;
    for (int port = NumPorts - 1; port >= 0; port--) begin
      if (pending[port]) begin
        eport = PortBits'(port);
      end
    end
    pending_next = pending;
    pending_next[eport] = 1'b0;
  end

  assign enq_valid = cur_valid;
  assign fire = enq_valid && enq_ready;
  assign load = queue_valid && (!cur_valid || (fire && (pending_next == '0)));

  always_comb begin
    enq.eport     = eport;
    enq.desc      = cur_desc;
    enq.desc.mark = cur_mark[eport];
  end

  // Step through the copies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      pending   <= '0;
    end else if (load) begin
      cur_valid <= 1'b1;
      pending   <= queue_head.dest;
    end else if (fire) begin
      cur_valid <= (pending_next != '0);
      pending   <= pending_next;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cur_desc <= queue_head.desc;
      cur_mark <= queue_head.mark;
    end
  end

  // Count copies not yet enqueued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog <= '0;
    end else begin
      backlog <= backlog + BacklogBits'(accept ? frame.desc.copies : '0) - BacklogBits'(fire);
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_frame_has_copies;
    @(posedge clk) disable iff (!rst_n)
      frame_valid |-> (frame.dest != '0) &&
          (32'(frame.desc.copies) == $countones(
        frame.dest
    ));
  endproperty
  property p_enq_held;
    @(posedge clk) disable iff (!rst_n) enq_valid && !enq_ready |=> enq_valid && $stable(
        enq
    );
  endproperty
  property p_pending_while_valid;
    @(posedge clk) disable iff (!rst_n) cur_valid |-> (pending != '0);
  endproperty
  property p_head_room;
    @(posedge clk) disable iff (!rst_n) head_push |-> head_ready;
  endproperty
  property p_head_in_count;
    @(posedge clk) disable iff (!rst_n) 32'(head_count) <= 32'(queue_count);
  endproperty
  property p_backlog_covers_frames;
    @(posedge clk) disable iff (!rst_n) 32'(backlog) >= 32'(queue_count) + 32'(cur_valid);
  endproperty
  a_frame_has_copies :
  assert property (p_frame_has_copies);
  a_enq_held :
  assert property (p_enq_held);
  a_pending_while_valid :
  assert property (p_pending_while_valid);
  a_head_room :
  assert property (p_head_room);
  a_head_in_count :
  assert property (p_head_in_count);
  a_backlog_covers_frames :
  assert property (p_backlog_covers_frames);
`endif

endmodule
