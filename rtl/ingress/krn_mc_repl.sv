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
    output logic   [krn_desc_count_bits(Cfg)-1:0] backlog
);

  `include "krn_params.svh"

  localparam int unsigned QueueFrames = 16;

  logic                               queue_valid;
  // The replicator has no use for the cell count of a frame.
  /* verilator lint_off UNUSEDSIGNAL */
  frame_t                             queue_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               load;
  logic                               cur_valid;
  logic   [      $bits(enq.desc)-1:0] cur_desc;
  logic   [             NumPorts-1:0] cur_mark;
  logic   [$clog2(QueueFrames+1)-1:0] queue_count;
  logic   [             NumPorts-1:0] pending;
  logic   [             PortBits-1:0] eport;
  logic   [             NumPorts-1:0] pending_next;
  logic                               fire;
  logic                               accept;

  // Hold frames waiting for replication
  krn_fifo #(
      .data_t(frame_t),
      .Depth (QueueFrames)
  ) u_frames (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (frame_valid),
      .in_ready (frame_ready),
      .in_data  (frame),
      .out_valid(queue_valid),
      .out_ready(load),
      .out_data (queue_head),
      .count    (queue_count)
  );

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
  assign accept = frame_valid && frame_ready;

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
      backlog <= backlog + DescCountBits'(accept ? frame.desc.copies : '0) - DescCountBits'(fire);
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
  property p_backlog_covers_frames;
    @(posedge clk) disable iff (!rst_n) 32'(backlog) >= 32'(queue_count) + 32'(cur_valid);
  endproperty
  a_frame_has_copies :
  assert property (p_frame_has_copies);
  a_enq_held :
  assert property (p_enq_held);
  a_pending_while_valid :
  assert property (p_pending_while_valid);
  a_backlog_covers_frames :
  assert property (p_backlog_covers_frames);
`endif

endmodule
