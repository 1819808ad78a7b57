// Egress start gate

module krn_egress_gate
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter int unsigned Port = 0,
    parameter type entry_t = logic,
    parameter type rd_stat_t = logic,
    parameter int unsigned RelCountBits = 9,
    localparam int unsigned SlotBits = krn_clog2(Cfg.window_frames)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      init_done,
    input  logic     [   NumQueues-1:0][NumPrios-1:0] queue_prios,
    // head of the window
    input  logic                                      head_valid,
    input  entry_t                                    head_entry,
    input  rd_stat_t                                  rd_stat,
    input  logic                                      beat_valid,
    input  logic                                      frame_open,
    // pause state
    input  logic     [    NumPrios-1:0]               paused,
    input  logic     [    NumPrios-1:0]               drain,
    // return store
    input  logic     [   NumQueues-1:0]               store_held,
    input  logic     [   NumQueues-1:0][SlotBits-1:0] store_head,
    input  logic     [   NumQueues-1:0]               store_full,
    // room downstream
    input  logic     [RelCountBits-1:0]               rel_room,
    input  logic                                      near_room,
    input  logic                                      drop_room,
    input  logic                                      pfc_busy,
    input  logic                                      pfc_valid,
    // decisions
    output logic                                      head_draining,
    output logic                                      gate_start,
    output logic                                      gate_drain,
    output logic                                      gate_return,
    output logic                                      head_drop,
    output logic                                      head_take,
    output logic                                      append,
    output logic                                      restart,
    output logic                                      remove,
    output logic                                      rel_wait
);

  `include "krn_params.svh"

  localparam int unsigned GateBytes = Cfg.gate_cells * Cfg.cell_bytes;

  logic [QueueBits-1:0] head_queue;
  logic                 at_gate;
  logic                 head_paused;
  logic                 stale;
  logic                 behind;
  logic                 short_frame;
  logic                 buffered;
  logic                 return_due;
  logic                 gate_ready;
  logic                 start_due;
  logic                 drain_due;
  logic                 rel_fits;
  logic                 rel_blocked;
  logic                 rel_blocked_q;

  // classify the head frame
  assign head_queue = head_entry.frame.desc.queue_id;
  assign at_gate = head_valid && rd_stat.head_valid && !frame_open;
  assign head_paused = |(queue_prios[head_queue] & paused);
  assign head_draining = |(queue_prios[head_queue] & drain);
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
  assign gate_ready = at_gate && !stale && init_done && beat_valid;
  assign return_due = at_gate && !stale && !head_draining && (behind || head_paused);
  // A frame that finds its queue region full waits at the gate rather than overwrite an entry.
  assign gate_return = return_due && (head_entry.copy || !store_full[head_queue]);

  // A sent frame starts only when at most one beat waits ahead of it, so a pause stops the
  // next start on the wire as soon as before.
  assign start_due = gate_ready && near_room && !pfc_busy && !pfc_valid && !head_draining
      && !behind && !head_paused && buffered;
  assign drain_due = gate_ready && drop_room && head_draining;
  assign gate_start = start_due && rel_fits;
  assign gate_drain = drain_due && rel_fits;
  assign head_drop = at_gate && (stale || gate_return);
  assign head_take = head_drop || gate_start || gate_drain;
  assign append = gate_return && !head_entry.copy;
  assign restart = gate_return && head_entry.copy;
  assign remove = (gate_start || gate_drain) && head_entry.copy;

  // flag the first cycle of each wait for release room
  assign rel_blocked = (start_due || drain_due) && !rel_fits;
  assign rel_wait = rel_blocked && !rel_blocked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_blocked_q <= 1'b0;
    end else begin
      rel_blocked_q <= rel_blocked;
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_no_start_paused;
    @(posedge clk) disable iff (!rst_n) gate_start |-> !head_paused;
  endproperty
  property p_no_start_draining;
    @(posedge clk) disable iff (!rst_n) gate_start |-> !head_draining;
  endproperty
  property p_store_room;
    @(posedge clk) disable iff (!rst_n) return_due && !head_entry.copy |-> !store_full[head_queue];
  endproperty
  property p_one_decision;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        {head_drop, gate_start, gate_drain}
    );
  endproperty
  a_no_start_paused :
  assert property (p_no_start_paused)
  else $error("egress %0d started a paused frame", Port);
  a_no_start_draining :
  assert property (p_no_start_draining);
  a_store_room :
  assert property (p_store_room)
  else $error("egress %0d return store full in queue %0d", Port, head_queue);
  a_one_decision :
  assert property (p_one_decision);
`endif

endmodule
