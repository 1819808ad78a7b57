// Egress lead buffer and transmit stream

module krn_egress_lead
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type beat_t = logic
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // beats to send
    input  logic                             push,
    input  beat_t                            push_beat,
    input  logic                             run_ahead,
    output logic                             near_room,
    output logic                             out_room,
    // transmit stream
    output logic  [  Cfg.port_data_bits-1:0] tx_tdata,
    output logic  [Cfg.port_data_bits/8-1:0] tx_tkeep,
    output logic                             tx_tlast,
    output logic                             tx_tvalid,
    input  logic                             tx_tready,
    output logic                             tx_tuser,
    // frames on the wire
    output logic                             tx_end,
    output beat_t                            tx_beat,
    output logic                             underrun
);

  `include "krn_params.svh"

  localparam int unsigned LeadBytes = 1024;
  localparam int unsigned LeadDepth = LeadBytes / KeepBits;
  localparam int unsigned LeadBits = $clog2(LeadDepth);
  localparam int unsigned LeadCountBits = $clog2(LeadDepth + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);
  localparam int unsigned LevelBits = LeadCountBits + 1;
  localparam int unsigned NearLevel = 2;

  logic  [     LeadBits-1:0] lead_wr_ptr;
  logic  [     LeadBits-1:0] lead_rd_ptr;
  logic  [LeadCountBits-1:0] lead_count;
  logic                      lead_write;
  logic                      lead_read;
  logic                      lead_inflight;
  logic                      lead_direct;
  logic                      lead_room;
  beat_t                     lead_rd_data;
  logic  [    LevelBits-1:0] level;
  logic                      out_in_valid;
  beat_t                     out_in_data;
  // The stage always has room for what the lead buffer sends it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [ OutCountBits-1:0] out_count;
  logic                      out_valid;
  logic                      out_ready;
  beat_t                     out_beat;
  logic                      tx_fire;
  logic                      tx_open;
  logic                      gap;

  // Outside a drain at most two beats wait for the wire. When the next frame drains, the open
  // frame runs ahead into the lead buffer, so its tail covers the drain on the wire.
  assign near_room = level < LevelBits'(NearLevel);
  assign lead_room = lead_count < LeadCountBits'(LeadDepth);
  assign out_room = run_ahead ? lead_room : near_room;

  // A beat goes straight to the output stage when nothing waits ahead of it, which keeps the
  // start of a frame as early as without the lead buffer.
  assign lead_direct = push && (lead_count == '0) && !lead_inflight
      && (out_count < OutCountBits'(OutDepth));
  assign lead_write = push && !lead_direct;
  assign lead_read = (lead_count != '0)
      && ((out_count + OutCountBits'(lead_inflight)) < OutCountBits'(OutDepth));
  assign level = LevelBits'(lead_count) + LevelBits'(lead_inflight) + LevelBits'(out_count);

  krn_ram_1r1w #(
      .Depth(LeadDepth),
      .Width($bits(beat_t))
  ) u_lead (
      .clk    (clk),
      .wr_en  (lead_write),
      .wr_addr(lead_wr_ptr),
      .wr_data(push_beat),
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

  // feed the output stage
  assign out_in_valid = lead_inflight || lead_direct;
  assign out_in_data  = lead_inflight ? lead_rd_data : push_beat;

  krn_fifo #(
      .data_t(beat_t),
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

  // drive the stream
  assign out_ready = tx_tready;
  assign tx_tvalid = out_valid;
  assign tx_tdata  = out_beat.data;
  assign tx_tkeep  = out_beat.keep;
  // Hold the control bits low between beats. The FIFO store is not reset, so they would
  // leave reset unknown.
  assign tx_tlast  = out_valid && out_beat.last;
  assign tx_tuser  = out_valid && out_beat.sof;
  assign tx_fire   = tx_tvalid && tx_tready;
  assign tx_beat   = out_beat;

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

  assign tx_end   = tx_fire && out_beat.data_frame && out_beat.last;
  assign underrun = tx_open && !tx_tvalid && !gap;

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
  property p_stage_room;
    @(posedge clk) disable iff (!rst_n) out_in_valid |-> out_in_ready;
  endproperty
  property p_lead_room;
    @(posedge clk) disable iff (!rst_n) lead_write |-> lead_room;
  endproperty
  property p_sof_first;
    @(posedge clk) disable iff (!rst_n)
      tx_tvalid && out_beat.data_frame |-> (out_beat.sof == !tx_open);
  endproperty
  a_tx_stable :
  assert property (p_tx_stable);
  a_stage_room :
  assert property (p_stage_room);
  a_lead_room :
  assert property (p_lead_room);
  a_sof_first :
  assert property (p_sof_first);
`endif

endmodule
