// Receive-side queue charges

module krn_ingress_qcharge
  import krn_pkg::*;
#(
    parameter krn_cfg_t    Cfg         = KrnCfgLarge,
    parameter int unsigned Frames      = 16,
    parameter type         start_rec_t = logic,
    parameter type         verdict_t   = logic
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // cells entering the cell FIFO
    input  logic                                      cell_push,
    input  logic                                      cell_first,
    // frame records and admission answers, as they are queued
    input  logic                                      start_push,
    // Only the request, queue and copy fields of the records are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  start_rec_t                                start_rec,
    input  logic                                      verdict_push,
    input  verdict_t                                  verdict_in,
    /* verilator lint_on UNUSEDSIGNAL */
    // cells to add to the queues of the frame's kept copies
    output logic       [krn_frame_cell_bits(Cfg)-1:0] charge_cells,
    output logic       [           Cfg.num_ports-1:0] charge_dest,
    output logic       [               QueueBits-1:0] charge_queue
);

  `include "krn_params.svh"

  localparam int unsigned IndexBits = $clog2(Frames);

  typedef logic [IndexBits:0] frame_ptr_t;

  typedef struct packed {
    logic                 requested;
    logic [QueueBits-1:0] queue_id;
  } start_info_t;

  typedef struct packed {
    logic                admit;
    logic [NumPorts-1:0] dest;
  } verdict_info_t;

  // Frame pointers and per-frame cells not yet charged
  frame_ptr_t                                           rx_next;
  frame_ptr_t                                           resolved;
  frame_ptr_t                                           push_frame;
  frame_ptr_t                                           push_age;
  logic          [       Frames-1:0][FrameCellBits-1:0] held;

  // Queued records
  logic                                                 start_room;
  logic                                                 start_valid;
  start_info_t                                          start_info;
  start_info_t                                          start_head;
  logic                                                 verdict_room;
  logic                                                 verdict_valid;
  verdict_info_t                                        verdict_info;
  verdict_info_t                                        verdict_head;

  // This cycle
  logic                                                 resolve;
  logic                                                 admit;
  logic                                                 push_held;
  logic                                                 push_live;
  logic          [FrameCellBits-1:0]                    resolve_cells;

  // Last resolved frame
  logic                                                 live_admit;
  logic          [Cfg.num_ports-1:0]                    live_dest;
  logic          [    QueueBits-1:0]                    live_queue;

  // Queue the frame records and answers beside the writer's copies
  assign start_info.requested = start_rec.requested;
  assign start_info.queue_id  = start_rec.queue_id;
  assign verdict_info.admit   = verdict_in.admit;
  assign verdict_info.dest    = verdict_in.dest;

  krn_fifo #(
      .data_t(start_info_t),
      .Depth (Frames)
  ) u_starts (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (start_push),
      .in_ready (start_room),
      .in_data  (start_info),
      .out_valid(start_valid),
      .out_ready(resolve),
      .out_data (start_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  krn_fifo #(
      .data_t(verdict_info_t),
      .Depth (Frames)
  ) u_verdicts (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (verdict_push),
      .in_ready (verdict_room),
      .in_data  (verdict_info),
      .out_valid(verdict_valid),
      .out_ready(resolve && start_head.requested),
      .out_data (verdict_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Find the frame of a pushed cell
  assign push_frame = cell_first ? rx_next : rx_next - 1'b1;
  assign push_age = resolved - push_frame;
  assign push_live = cell_push && (push_age != '0) && (push_age <= frame_ptr_t'(Frames));
  assign push_held = cell_push && !push_live;

  // Resolve the oldest frame once its answer is known
  assign resolve = start_valid && (!start_head.requested || verdict_valid);
  assign admit = start_head.requested && verdict_head.admit;
  assign resolve_cells = held[resolved[IndexBits-1:0]] +
      FrameCellBits'(push_held && (push_frame == resolved));

  // Charge the resolved frame's held cells, or a cell of the frame already resolved
  // A frame resolves only after the last cell of the frame before it was pushed, so the two
  // never share a cycle.
  always_comb begin
    charge_cells = '0;
    charge_dest  = '0;
    charge_queue = '0;
    if (resolve) begin
      charge_cells = admit ? resolve_cells : '0;
      charge_dest  = verdict_head.dest;
      charge_queue = start_head.queue_id;
    end else if (push_live && live_admit) begin
      charge_cells = FrameCellBits'(1);
      charge_dest  = live_dest;
      charge_queue = live_queue;
    end
  end

  // Track pointers and held counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_next    <= '0;
      resolved   <= '0;
      held       <= '0;
      live_admit <= 1'b0;
      live_dest  <= '0;
      live_queue <= '0;
    end else begin
      if (cell_push && cell_first) begin
        rx_next <= rx_next + 1'b1;
      end
      if (push_held && !(resolve && (push_frame == resolved))) begin
        held[push_frame[IndexBits-1:0]] <= held[push_frame[IndexBits-1:0]] + 1'b1;
      end
      if (resolve) begin
        resolved                      <= resolved + 1'b1;
        held[resolved[IndexBits-1:0]] <= '0;
        live_admit                    <= admit;
        live_dest                     <= verdict_head.dest;
        live_queue                    <= start_head.queue_id;
      end
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_no_overlap;
    @(posedge clk) disable iff (!rst_n) !(resolve && push_live);
  endproperty
  property p_verdict_resolves;
    @(posedge clk) disable iff (!rst_n) verdict_push |=> resolve && start_head.requested;
  endproperty
  property p_start_room;
    @(posedge clk) disable iff (!rst_n) start_push |-> start_room;
  endproperty
  property p_verdict_room;
    @(posedge clk) disable iff (!rst_n) verdict_push |-> verdict_room;
  endproperty
  a_no_overlap :
  assert property (p_no_overlap);
  a_verdict_resolves :
  assert property (p_verdict_resolves);
  a_start_room :
  assert property (p_start_room);
  a_verdict_room :
  assert property (p_verdict_room);
`endif

endmodule
