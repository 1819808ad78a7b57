// Egress port

module krn_egress
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter int unsigned Port = 0,
    parameter type desc_t = logic,
    parameter type pop_rsp_t = logic,
    parameter type rd_frame_t = logic,
    parameter type rd_beat_t = logic,
    parameter type rd_stat_t = logic,
    parameter type rel_t = logic,
    parameter type pfc_frame_t = logic
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             init_done,
    // The settings struct is shared by every unit, and the egress reads only its own fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input  krn_port_cfg_t                                    port_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // pops
    input  logic                                             pop_rsp_valid,
    input  pop_rsp_t                                         pop_rsp,
    // scheduler
    input  logic                                             serve_valid,
    input  logic            [                 QueueBits-1:0] serve_queue,
    output logic                                             served_valid,
    output logic            [         krn_len_bits(Cfg)-1:0] served_len,
    output logic            [                 QueueBits-1:0] served_queue,
    output logic            [                 NumQueues-1:0] ret_pending,
    output logic            [krn_window_count_bits(Cfg)-1:0] window_free,
    // read engine
    output logic                                             rd_frame_valid,
    output rd_frame_t                                        rd_frame,
    input  logic                                             rd_frame_ready,
    output logic                                             head_drop,
    input  logic                                             beat_valid,
    input  rd_beat_t                                         beat,
    output logic                                             beat_ready,
    output logic                                             cell_skip,
    input  rd_stat_t                                         rd_stat,
    // pause state
    input  logic            [                  NumPrios-1:0] paused,
    input  logic            [                  NumPrios-1:0] drain,
    // watchdog
    output logic            [                  NumPrios-1:0] started,
    output logic            [                 NumQueues-1:0] queue_held,
    // PFC frames
    input  logic                                             pfc_valid,
    input  pfc_frame_t                                       pfc_frame,
    output logic                                             pfc_ready,
    // transmit stream
    output logic            [        Cfg.port_data_bits-1:0] tx_tdata,
    output logic            [      Cfg.port_data_bits/8-1:0] tx_tkeep,
    output logic                                             tx_tlast,
    output logic                                             tx_tvalid,
    input  logic                                             tx_tready,
    output logic                                             tx_tuser,
    // releases
    output logic            [                           1:0] rel_valid,
    output rel_t            [                           1:0] rel,
    input  logic                                             rel_ready,
    // counters
    output krn_egress_evt_t                                  evt
);

  `include "krn_params.svh"

  localparam int unsigned SlotBits = krn_clog2(Cfg.window_frames);
  localparam int unsigned RelDepth = 256;
  localparam int unsigned RelCountBits = $clog2(RelDepth + 1);
  localparam int unsigned CellShift = $clog2(Cfg.cell_bytes);
  localparam int unsigned DropDepth = 4;

  // A started frame is never held back by releases only if one maximum frame fits.
  if (RelDepth < MaxFrameCells) begin : g_rel_depth_check
    $error("the release queue must hold one maximum frame");
  end

  typedef struct packed {
    pop_rsp_t                 frame;
    logic                     copy;
    logic [SlotBits-1:0]      slot;
    logic [FrameCellBits-1:0] cells;
  } window_entry_t;

  typedef struct packed {
    logic [DataBits-1:0]  data;
    logic [KeepBits-1:0]  keep;
    logic                 last;
    logic                 sof;
    logic                 data_frame;
    logic [LenBits-1:0]   len;
    logic [QueueBits-1:0] queue_id;
  } out_beat_t;

  typedef struct packed {
    logic [LenBits-1:0]   len;
    logic [QueueBits-1:0] queue_id;
  } drop_evt_t;

  // window and return store
  window_entry_t                                  copy_entry;
  window_entry_t                                  pop_entry;
  // The read engine takes the descriptor alone.
  /* verilator lint_off UNUSEDSIGNAL */
  window_entry_t                                  send_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  window_entry_t                                  head_entry;
  logic                                           head_valid;
  logic                                           head_take;
  logic                                           copy_valid;
  pop_rsp_t                                       copy_frame;
  logic          [   QueueBits-1:0]               copy_queue;
  logic          [    SlotBits-1:0]               copy_slot;
  logic          [   NumQueues-1:0]               store_held;
  logic          [   NumQueues-1:0][SlotBits-1:0] store_head;
  logic          [   NumQueues-1:0]               store_full;

  // gate
  logic          [   QueueBits-1:0]               head_queue;
  logic                                           head_draining;
  logic                                           gate_return;
  logic                                           gate_start;
  logic                                           gate_drain;
  logic                                           append;
  logic                                           restart;
  logic                                           remove;
  logic                                           rel_wait;
  logic                                           wait_held;

  // transmit
  logic                                           edit_mark;
  logic          [             1:0]               edit_vlans;
  logic          [             1:0]               edit_ip_ver;
  logic          [    DataBits-1:0]               edited;
  logic                                           frame_open;
  logic                                           frame_sink;
  logic          [     LenBits-1:0]               frame_len;
  rel_t                                           frame_info;
  rel_t                                           head_info;
  logic                                           beat_fire;
  logic                                           sink_fire;
  logic                                           send_fire;
  logic                                           out_room;
  logic                                           near_room;
  logic                                           run_ahead;
  logic                                           out_push;
  out_beat_t                                      out_in;
  // The counters take the length and queue of a frame's last beat on the wire.
  /* verilator lint_off UNUSEDSIGNAL */
  out_beat_t                                      tx_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           tx_end;
  logic                                           underrun;

  // drained frame events
  logic                                           drop_push;
  drop_evt_t                                      drop_in;
  logic                                           drop_room;
  logic                                           drop_valid;
  drop_evt_t                                      drop_out;
  logic                                           drop_pop;
  // One drained frame is open at a time, so room at its start is enough.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [             2:0]               drop_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // PFC frames
  logic                                           pfc_busy;
  logic                                           pfc_emit;
  logic                                           pfc_first;
  logic          [    DataBits-1:0]               pfc_data;
  logic          [    KeepBits-1:0]               pfc_keep;
  logic                                           pfc_last;

  // releases
  logic          [RelCountBits-1:0]               rel_room;
  logic                                           rel_push;
  rel_t                                           rel_in;

  // return store
  krn_ret_store #(
      .Cfg      (Cfg),
      .pop_rsp_t(pop_rsp_t)
  ) u_ret_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .serve_valid  (serve_valid),
      .serve_queue  (serve_queue),
      .copy_valid   (copy_valid),
      .copy_frame   (copy_frame),
      .copy_queue   (copy_queue),
      .copy_slot    (copy_slot),
      .append_valid (append),
      .append_frame (head_entry.frame),
      .restart_valid(restart),
      .restart_queue(head_queue),
      .remove_valid (remove),
      .remove_queue (head_queue),
      .held         (store_held),
      .head_slot    (store_head),
      .full         (store_full),
      .ret_pending  (ret_pending)
  );

  assign served_valid = copy_valid;
  assign served_len   = copy_frame.desc.len;
  assign served_queue = copy_queue;

  // window arrivals with their cell counts
  function automatic logic [FrameCellBits-1:0] cells_of(input logic [LenBits-1:0] len);
    logic [LenBits:0] sum;
    sum = {1'b0, len} + (LenBits + 1)'(Cfg.cell_bytes - 1);
    return FrameCellBits'(sum >> CellShift);
  endfunction

  always_comb begin
    copy_entry       = '0;
    copy_entry.frame = copy_frame;
    copy_entry.copy  = 1'b1;
    copy_entry.slot  = copy_slot;
    copy_entry.cells = cells_of(copy_frame.desc.len);
    pop_entry        = '0;
    pop_entry.frame  = pop_rsp;
    pop_entry.cells  = cells_of(pop_rsp.desc.len);
  end

  krn_egress_window #(
      .Cfg    (Cfg),
      .entry_t(window_entry_t)
  ) u_window (
      .clk       (clk),
      .rst_n     (rst_n),
      .copy_valid(copy_valid),
      .copy_entry(copy_entry),
      .pop_valid (pop_rsp_valid),
      .pop_entry (pop_entry),
      .send_valid(rd_frame_valid),
      .send_entry(send_entry),
      .send_ready(rd_frame_ready),
      .head_valid(head_valid),
      .head_entry(head_entry),
      .head_take (head_take),
      .free      (window_free)
  );

  always_comb begin
    rd_frame      = '0;
    rd_frame.desc = send_entry.frame.desc;
  end

  // start gate
  assign head_queue = head_entry.frame.desc.queue_id;

  krn_egress_gate #(
      .Cfg         (Cfg),
      .Port        (Port),
      .entry_t     (window_entry_t),
      .rd_stat_t   (rd_stat_t),
      .RelCountBits(RelCountBits)
  ) u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .queue_prios  (port_cfg.queue_prios),
      .head_valid   (head_valid),
      .head_entry   (head_entry),
      .rd_stat      (rd_stat),
      .beat_valid   (beat_valid),
      .frame_open   (frame_open),
      .paused       (paused),
      .drain        (drain),
      .store_held   (store_held),
      .store_head   (store_head),
      .store_full   (store_full),
      .rel_room     (rel_room),
      .near_room    (near_room),
      .drop_room    (drop_room),
      .pfc_busy     (pfc_busy),
      .pfc_valid    (pfc_valid),
      .head_draining(head_draining),
      .gate_start   (gate_start),
      .gate_drain   (gate_drain),
      .gate_return  (gate_return),
      .head_drop    (head_drop),
      .head_take    (head_take),
      .append       (append),
      .restart      (restart),
      .remove       (remove),
      .rel_wait     (rel_wait)
  );

  // accept beats
  assign beat_ready = gate_start || gate_drain || (frame_open && (frame_sink || out_room));
  assign beat_fire = beat_valid && beat_ready;
  assign sink_fire = beat_fire && (frame_open ? frame_sink : gate_drain);
  assign send_fire = beat_fire && !sink_fire;
  assign cell_skip = frame_open ? frame_sink : head_draining;

  // report starts and waiting frames to the watchdog
  assign started = gate_start ? port_cfg.queue_prios[head_queue] : '0;
  assign queue_held = store_held;

  always_comb begin
    head_info          = '0;
    head_info.iport    = head_entry.frame.iport;
    head_info.group    = head_entry.frame.desc.group;
    head_info.copies   = head_entry.frame.desc.copies;
    head_info.queue_id = head_entry.frame.desc.queue_id;
  end

  // track the open frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open  <= 1'b0;
      frame_sink  <= 1'b0;
      frame_len   <= '0;
      frame_info  <= '0;
      edit_mark   <= 1'b0;
      edit_vlans  <= '0;
      edit_ip_ver <= '0;
    end else begin
      if (gate_start || gate_drain) begin
        frame_sink  <= gate_drain;
        frame_len   <= head_entry.frame.desc.len;
        frame_info  <= head_info;
        edit_mark   <= head_entry.frame.desc.mark;
        edit_vlans  <= head_entry.frame.desc.vlans;
        edit_ip_ver <= head_entry.frame.desc.ip_ver;
      end
      if (beat_fire) begin
        frame_open <= !beat.last;
      end
    end
  end

  // Outside a frame the only beat that can be taken is the head's first, so the edit settings
  // and the output fields select on the registered frame_open rather than the deeper gate_start.
  krn_ecn_edit #(
      .Cfg(Cfg)
  ) u_ecn_edit (
      .clk     (clk),
      .rst_n   (rst_n),
      .fire    (beat_fire),
      .first   (!frame_open),
      .last    (beat.last),
      .mark    (frame_open ? edit_mark : head_entry.frame.desc.mark),
      .vlans   (frame_open ? edit_vlans : head_entry.frame.desc.vlans),
      .ip_ver  (frame_open ? edit_ip_ver : head_entry.frame.desc.ip_ver),
      .data_in (beat.data),
      .data_out(edited)
  );

  // PFC frames between sent frames, also while a frame drains
  krn_egress_pfc #(
      .Cfg        (Cfg),
      .pfc_frame_t(pfc_frame_t)
  ) u_pfc (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .station   (port_cfg.station),
      .pfc_valid (pfc_valid),
      .pfc_frame (pfc_frame),
      .pfc_ready (pfc_ready),
      .frame_busy(frame_open && !frame_sink),
      .near_room (near_room),
      .busy      (pfc_busy),
      .emit      (pfc_emit),
      .first     (pfc_first),
      .data      (pfc_data),
      .keep      (pfc_keep),
      .last      (pfc_last)
  );

  // fill the lead buffer with PFC beats and beats of sent frames
  always_comb begin
    out_in = '0;
    if (pfc_emit) begin
      out_in.data = pfc_data;
      out_in.keep = pfc_keep;
      out_in.last = pfc_last;
      out_in.sof  = pfc_first;
    end else begin
      out_in.data       = edited;
      out_in.keep       = beat.keep;
      out_in.last       = beat.last;
      out_in.sof        = !frame_open;
      out_in.data_frame = 1'b1;
      out_in.len        = frame_open ? frame_len : head_entry.frame.desc.len;
      out_in.queue_id   = frame_open ? frame_info.queue_id : head_queue;
    end
  end

  assign out_push  = pfc_emit || send_fire;
  assign run_ahead = head_valid && head_draining;

  krn_egress_lead #(
      .Cfg   (Cfg),
      .beat_t(out_beat_t)
  ) u_lead (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (out_push),
      .push_beat(out_in),
      .run_ahead(run_ahead),
      .near_room(near_room),
      .out_room (out_room),
      .tx_tdata (tx_tdata),
      .tx_tkeep (tx_tkeep),
      .tx_tlast (tx_tlast),
      .tx_tvalid(tx_tvalid),
      .tx_tready(tx_tready),
      .tx_tuser (tx_tuser),
      .tx_end   (tx_end),
      .tx_beat  (tx_beat),
      .underrun (underrun)
  );

  // Release each cell once its last beat is taken from the read engine. The data is copied
  // by then, and releases stay in read order whether the frame is sent or drained.
  assign rel_push = beat_fire && beat.cell_end;

  always_comb begin
    rel_in      = frame_open ? frame_info : head_info;
    rel_in.addr = beat.cell_addr;
  end

  krn_tx_rel_queue #(
      .rel_t    (rel_t),
      .Depth    (RelDepth),
      .ClaimBits(FrameCellBits)
  ) u_rel_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .claim_valid(gate_start || gate_drain),
      .claim_cells(head_entry.cells),
      .room       (rel_room),
      .push       (rel_push),
      .push_rel   (rel_in),
      .rel_valid  (rel_valid),
      .rel        (rel),
      .rel_ready  (rel_ready)
  );

  // Hold drained frame events while a sent frame ends, because the counters take one queue
  // per cycle.
  assign drop_push        = sink_fire && beat.last;
  assign drop_in.len      = frame_open ? frame_len : head_entry.frame.desc.len;
  assign drop_in.queue_id = frame_open ? frame_info.queue_id : head_queue;
  assign drop_pop         = drop_valid && !tx_end;

  krn_fifo #(
      .data_t(drop_evt_t),
      .Depth (DropDepth)
  ) u_drop_evt (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (drop_push),
      .in_ready (drop_room),
      .in_data  (drop_in),
      .out_valid(drop_valid),
      .out_ready(drop_pop),
      .out_data (drop_out),
      .count    (drop_count)
  );

  // Count a wait for release room in UNDERRUN a cycle late when a gap on the wire starts in
  // the same cycle. Neither can start again in the next cycle, so no event is lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_held <= 1'b0;
    end else begin
      wait_held <= rel_wait && underrun;
    end
  end

  // count events
  always_comb begin
    evt          = '0;
    evt.tx_frame = tx_end;
    evt.wd_drop  = drop_pop;
    evt.underrun = underrun || rel_wait || wait_held;
    evt.returned = gate_return;
    evt.queue_id = tx_end ? tx_beat.queue_id : drop_out.queue_id;
    evt.len      = tx_end ? 14'(tx_beat.len) : 14'(drop_out.len);
  end

`ifndef SYNTHESIS
  // checks
  property p_pfc_apart;
    @(posedge clk) disable iff (!rst_n) !(pfc_emit && send_fire);
  endproperty
  property p_drop_room;
    @(posedge clk) disable iff (!rst_n) drop_push |-> drop_room;
  endproperty
  property p_open_never_held;
    @(posedge clk) disable iff (!rst_n) frame_open && beat_valid && out_room |-> beat_ready;
  endproperty
  property p_drop_before_start;
    @(posedge clk) disable iff (!rst_n) head_drop |-> !frame_open && !beat_fire;
  endproperty
  property p_quiet_before_init;
    @(posedge clk) disable iff (!rst_n) !init_done |-> !tx_tvalid;
  endproperty
  property p_wait_alone;
    @(posedge clk) disable iff (!rst_n) wait_held |-> !underrun && !rel_wait;
  endproperty
  a_pfc_apart :
  assert property (p_pfc_apart);
  a_wait_alone :
  assert property (p_wait_alone);
  a_drop_room :
  assert property (p_drop_room);
  a_open_never_held :
  assert property (p_open_never_held);
  a_drop_before_start :
  assert property (p_drop_before_start);
  a_quiet_before_init :
  assert property (p_quiet_before_init);
`endif

endmodule
