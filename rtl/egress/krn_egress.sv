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
  localparam int unsigned GateBytes = Cfg.gate_cells * Cfg.cell_bytes;
  localparam int unsigned PfcBytes = 60;
  localparam int unsigned PfcBeats = (PfcBytes + KeepBits - 1) / KeepBits;
  localparam int unsigned PfcBeatBits = krn_clog2(PfcBeats);
  localparam int unsigned RelDepth = 256;
  localparam int unsigned RelCountBits = $clog2(RelDepth + 1);
  localparam int unsigned CellShift = $clog2(Cfg.cell_bytes);
  localparam int unsigned LeadBytes = 1024;
  localparam int unsigned LeadDepth = LeadBytes / KeepBits;
  localparam int unsigned LeadBits = $clog2(LeadDepth);
  localparam int unsigned LeadCountBits = $clog2(LeadDepth + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);
  localparam int unsigned LevelBits = LeadCountBits + 1;
  localparam int unsigned NearLevel = 2;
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
  logic                                           at_gate;
  logic                                           head_paused;
  logic                                           head_draining;
  logic                                           stale;
  logic                                           behind;
  logic                                           short_frame;
  logic                                           buffered;
  logic                                           return_due;
  logic                                           gate_return;
  logic                                           gate_start;
  logic                                           gate_drain;
  logic                                           gate_ready;
  logic                                           start_room;
  logic                                           rel_fits;
  logic                                           append;
  logic                                           restart;
  logic                                           remove;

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
  logic                                           lead_room;
  logic                                           run_ahead;
  logic                                           out_push;
  out_beat_t                                      out_in;

  // lead buffer
  logic          [    LeadBits-1:0]               lead_wr_ptr;
  logic          [    LeadBits-1:0]               lead_rd_ptr;
  logic          [LeadCountBits-1:0]              lead_count;
  logic                                           lead_write;
  logic                                           lead_read;
  logic                                           lead_inflight;
  logic                                           lead_direct;
  out_beat_t                                      lead_rd_data;
  logic          [   LevelBits-1:0]               level;
  logic                                           out_in_valid;
  out_beat_t                                      out_in_data;
  // The stage always has room for what the lead buffer sends it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                           out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [OutCountBits-1:0]               out_count;
  logic                                           out_valid;
  logic                                           out_ready;
  out_beat_t                                      out_beat;
  logic                                           tx_fire;
  logic                                           tx_open;
  logic                                           gap;
  logic                                           tx_end;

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
  logic                                           pfc_start;
  logic                                           pfc_busy;
  logic          [ PfcBeatBits-1:0]               pfc_beat;
  logic                                           pfc_emit;
  pfc_frame_t                                     pfc_hold;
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

  // classify the head frame
  assign head_queue = head_entry.frame.desc.queue_id;
  assign at_gate = head_valid && rd_stat.head_valid && !frame_open;
  assign head_paused = |(port_cfg.queue_prios[head_queue] & paused);
  assign head_draining = |(port_cfg.queue_prios[head_queue] & drain);
  // A copy is current only while its entry is the oldest of its queue.
  assign stale = head_entry.copy
      && !(store_held[head_queue] && (head_entry.slot == store_head[head_queue]));
  assign behind = !head_entry.copy && store_held[head_queue];
  assign short_frame = head_entry.frame.desc.len <= LenBits'(GateBytes);
  assign buffered = rd_stat.head_all
      || (!short_frame && (rd_stat.head_cells >= FrameCellBits'(Cfg.gate_cells)));

  // A frame claims release room for all of its cells before it starts, so releases never
  // hold back a started frame. A draining frame is dropped ahead of pause and return order.
  assign rel_fits = RelCountBits'(head_entry.cells) <= rel_room;
  assign gate_ready = at_gate && !stale && init_done && beat_valid && rel_fits;
  assign return_due = at_gate && !stale && !head_draining && (behind || head_paused);
  // A frame that finds its queue region full waits at the gate rather than overwrite an entry.
  assign gate_return = return_due && (head_entry.copy || !store_full[head_queue]);

  // A sent frame starts only when at most one beat waits ahead of it, so a pause stops the
  // next start on the wire as soon as before. A drained frame bypasses the lead buffer and
  // runs while the tail of the previous frame is still sent from it.
  assign start_room = near_room;
  assign gate_start = gate_ready && start_room && !pfc_busy && !pfc_valid && !head_draining
      && !behind && !head_paused && buffered;
  assign gate_drain = gate_ready && drop_room && head_draining;
  assign head_drop = at_gate && (stale || gate_return);
  assign head_take = head_drop || gate_start || gate_drain;
  assign append = gate_return && !head_entry.copy;
  assign restart = gate_return && head_entry.copy;
  assign remove = (gate_start || gate_drain) && head_entry.copy;

  // accept beats
  assign beat_ready = gate_start || gate_drain || (frame_open && (frame_sink || out_room));
  assign beat_fire = beat_valid && beat_ready;
  assign sink_fire = beat_fire && (frame_open ? frame_sink : gate_drain);
  assign send_fire = beat_fire && !sink_fire;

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

  // sequence PFC frames between sent frames, also while a frame drains
  assign pfc_start = init_done && !(frame_open && !frame_sink) && !pfc_busy && pfc_valid
      && near_room;
  assign pfc_ready = pfc_start;
  assign pfc_emit  = pfc_start || (pfc_busy && near_room);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfc_busy <= 1'b0;
      pfc_beat <= '0;
      pfc_hold <= '0;
    end else begin
      if (pfc_start) begin
        pfc_hold <= pfc_frame;
      end
      if (pfc_emit) begin
        pfc_busy <= !pfc_last;
        pfc_beat <= pfc_last ? '0 : pfc_beat + PfcBeatBits'(1);
      end
    end
  end

  krn_pfc_builder #(
      .Cfg        (Cfg),
      .pfc_frame_t(pfc_frame_t)
  ) u_pfc_builder (
      .station(port_cfg.station),
      .frame  (pfc_busy ? pfc_hold : pfc_frame),
      .beat   (pfc_beat),
      .data   (pfc_data),
      .keep   (pfc_keep),
      .last   (pfc_last)
  );

  // fill the lead buffer with PFC beats and beats of sent frames
  always_comb begin
    out_in = '0;
    if (pfc_emit) begin
      out_in.data = pfc_data;
      out_in.keep = pfc_keep;
      out_in.last = pfc_last;
      out_in.sof  = pfc_start;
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

  assign out_push = pfc_emit || send_fire;
  // Outside a drain at most two beats wait for the wire. When the next frame drains, the open
  // frame runs ahead into the lead buffer, so its tail covers the drain on the wire.
  assign near_room = level < LevelBits'(NearLevel);
  assign lead_room = lead_count < LeadCountBits'(LeadDepth);
  assign run_ahead = head_valid && head_draining;
  assign out_room  = run_ahead ? lead_room : near_room;

  // A beat goes straight to the output stage when nothing waits ahead of it, which keeps the
  // start of a frame as early as without the lead buffer.
  assign lead_direct = out_push && (lead_count == '0) && !lead_inflight
      && (out_count < OutCountBits'(OutDepth));
  assign lead_write = out_push && !lead_direct;
  assign lead_read = (lead_count != '0)
      && ((out_count + OutCountBits'(lead_inflight)) < OutCountBits'(OutDepth));
  assign level = LevelBits'(lead_count) + LevelBits'(lead_inflight) + LevelBits'(out_count);

  krn_ram_1r1w #(
      .Depth(LeadDepth),
      .Width($bits(out_beat_t))
  ) u_lead (
      .clk    (clk),
      .wr_en  (lead_write),
      .wr_addr(lead_wr_ptr),
      .wr_data(out_in),
      .rd_en  (lead_read),
      .rd_addr(lead_rd_ptr),
      .rd_data(lead_rd_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_wr_ptr   <= '0;
      lead_rd_ptr   <= '0;
      lead_count    <= '0;
      lead_inflight <= 1'b0;
    end else begin
      if (lead_write) begin
        lead_wr_ptr <= lead_wr_ptr + 1'b1;
      end
      if (lead_read) begin
        lead_rd_ptr <= lead_rd_ptr + 1'b1;
      end
      lead_count    <= lead_count + LeadCountBits'(lead_write) - LeadCountBits'(lead_read);
      lead_inflight <= lead_read;
    end
  end

  assign out_in_valid = lead_inflight || lead_direct;
  assign out_in_data  = lead_inflight ? lead_rd_data : out_in;

  krn_fifo #(
      .data_t(out_beat_t),
      .Depth (OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (out_in_valid),
      .in_ready (out_in_ready),
      .in_data  (out_in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_beat),
      .count    (out_count)
  );

  // transmit stream
  assign out_ready = tx_tready;
  assign tx_tvalid = out_valid;
  assign tx_tdata  = out_beat.data;
  assign tx_tkeep  = out_beat.keep;
  assign tx_tlast  = out_beat.last;
  assign tx_tuser  = out_beat.sof;
  assign tx_fire   = tx_tvalid && tx_tready;

  // Release each cell once its last beat is taken from the read engine. The data is copied
  // by then, and releases stay in read order whether the frame is sent or drained.
  assign rel_push  = beat_fire && beat.cell_end;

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

  // count frames and gaps on the wire
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_open <= 1'b0;
      gap     <= 1'b0;
    end else begin
      if (tx_fire && out_beat.data_frame) begin
        tx_open <= !out_beat.last;
      end
      gap <= tx_open && !tx_tvalid;
    end
  end

  assign tx_end = tx_fire && out_beat.data_frame && out_beat.last;

  always_comb begin
    evt          = '0;
    evt.tx_frame = tx_end;
    evt.wd_drop  = drop_pop;
    evt.underrun = tx_open && !tx_tvalid && !gap;
    evt.returned = gate_return;
    evt.queue_id = tx_end ? out_beat.queue_id : drop_out.queue_id;
    evt.len      = tx_end ? 14'(out_beat.len) : 14'(drop_out.len);
  end

`ifndef SYNTHESIS
  // checks
  property p_tx_stable;
    @(posedge clk) disable iff (!rst_n) tx_tvalid && !tx_tready |=> tx_tvalid && $stable(
        tx_tdata
    ) && $stable(
        tx_tlast
    ) && $stable(
        tx_tkeep
    ) && $stable(
        tx_tuser
    );
  endproperty
  property p_no_start_paused;
    @(posedge clk) disable iff (!rst_n) gate_start |-> !head_paused;
  endproperty
  property p_no_start_draining;
    @(posedge clk) disable iff (!rst_n) gate_start |-> !head_draining;
  endproperty
  property p_pfc_apart;
    @(posedge clk) disable iff (!rst_n) !(pfc_emit && send_fire);
  endproperty
  property p_stage_room;
    @(posedge clk) disable iff (!rst_n) out_in_valid |-> out_in_ready;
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
  property p_store_room;
    @(posedge clk) disable iff (!rst_n) return_due && !head_entry.copy |-> !store_full[head_queue];
  endproperty
  property p_quiet_before_init;
    @(posedge clk) disable iff (!rst_n) !init_done |-> !tx_tvalid;
  endproperty
  property p_sof_first;
    @(posedge clk) disable iff (!rst_n)
      tx_tvalid && out_beat.data_frame |-> (out_beat.sof == !tx_open);
  endproperty
  property p_pfc_between_frames;
    @(posedge clk) disable iff (!rst_n) pfc_ready |-> !frame_open || frame_sink;
  endproperty
  a_tx_stable :
  assert property (p_tx_stable);
  a_no_start_paused :
  assert property (p_no_start_paused)
  else $error("egress %0d started a paused frame", Port);
  a_no_start_draining :
  assert property (p_no_start_draining);
  a_pfc_apart :
  assert property (p_pfc_apart);
  a_stage_room :
  assert property (p_stage_room);
  a_drop_room :
  assert property (p_drop_room);
  a_open_never_held :
  assert property (p_open_never_held);
  a_drop_before_start :
  assert property (p_drop_before_start);
  a_store_room :
  assert property (p_store_room)
  else $error("egress %0d return store full in queue %0d", Port, head_queue);
  a_quiet_before_init :
  assert property (p_quiet_before_init);
  a_sof_first :
  assert property (p_sof_first);
  a_pfc_between_frames :
  assert property (p_pfc_between_frames);
`endif

endmodule
