// PFC frame requests and refresh

module krn_pfc_tx
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type pfc_frame_t = logic,
    parameter int unsigned StepBits = 5
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              pfc_tx_en,
    input  logic       [   NumPrios-1:0][2:0] prio_group,
    input  logic       [NumLossless-1:0]      lossless,
    input  logic       [           15:0]      pause_time,
    input  logic       [           15:0]      refresh,
    input  logic       [NumLossless-1:0]      xoff,
    input  logic       [   StepBits-1:0]      quanta_step,
    output logic                              pfc_valid,
    output pfc_frame_t                        pfc_frame,
    input  logic                              pfc_ready,
    output logic       [   NumPrios-1:0]      pfc_tx
);

  localparam int unsigned TimeBits = 16;
  localparam int unsigned QuantumBytes = 64;
  localparam int unsigned WireOverheadBytes = 20;
  localparam int unsigned MinFrameBytes = 64;
  localparam int unsigned PfcWireBytes = MinFrameBytes + WireOverheadBytes;
  localparam int unsigned MaxFrameQuanta =
      (Cfg.max_frame_bytes + WireOverheadBytes + QuantumBytes - 1) / QuantumBytes;
  localparam int unsigned PfcFrameQuanta = (PfcWireBytes + QuantumBytes - 1) / QuantumBytes;

  // A refresh can wait behind one maximum frame of our own and then needs
  // the PFC frame time, so it is requested that much before the last sent
  // pause expires at the peer (147 quanta in both builds). The same margin is the
  // shortest refresh interval, so PFC frames never run back to back.
  localparam logic [TimeBits-1:0] RefreshMargin = TimeBits'(MaxFrameQuanta + PfcFrameQuanta);

  logic       [NumPrios-1:0] prio_lossless;
  logic       [NumPrios-1:0] prio_xoff;
  logic       [NumPrios-1:0] lossless_q;
  logic       [NumPrios-1:0] xoff_q;
  logic       [NumPrios-1:0] sent_xoff;
  logic       [NumPrios-1:0] sent_xoff_next;
  logic       [NumPrios-1:0] frame_xoff;
  logic       [NumPrios-1:0] frame_xoff_next;
  logic       [NumPrios-1:0] listed_next;
  pfc_frame_t                frame_next;
  logic                      state_change;
  logic                      any_xoff;
  logic                      take;
  logic                      pending;
  logic       [  TimeBits:0] limit_less;
  logic       [TimeBits-1:0] refresh_limit;
  logic       [TimeBits-1:0] refresh_floor;
  logic       [TimeBits-1:0] refresh_interval;
  logic                      refresh_armed;
  logic       [TimeBits-1:0] refresh_count;
  logic       [  TimeBits:0] refresh_less;
  logic                      refresh_due;

  // Map group state to priorities
  always_comb begin
    for (int i = 0; i < NumPrios; i++) begin
      prio_lossless[i] = (prio_group[i] < GroupBits'(LossyGroup)) && lossless[prio_group[i][1:0]];
      prio_xoff[i] = prio_lossless[i] && xoff[prio_group[i][1:0]];
    end
  end

  assign state_change = (prio_lossless != lossless_q) || (prio_xoff != xoff_q);
  assign any_xoff = |xoff_q;
  assign take = pfc_valid && pfc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lossless_q <= '0;
      xoff_q     <= '0;
    end else begin
      lossless_q <= prio_lossless;
      xoff_q     <= prio_xoff;
    end
  end

  // Bound the refresh interval by the pause time less the margin and by the floor
  assign limit_less = {1'b0, pause_time} - {1'b0, RefreshMargin};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_limit    <= '0;
      refresh_floor    <= '0;
      refresh_interval <= '0;
    end else begin
      refresh_limit    <= (limit_less[TimeBits] || (limit_less[TimeBits-1:0] < RefreshMargin))
          ? RefreshMargin : limit_less[TimeBits-1:0];
      refresh_floor <= (refresh < RefreshMargin) ? RefreshMargin : refresh;
      refresh_interval <= (refresh_floor < refresh_limit) ? refresh_floor : refresh_limit;
    end
  end

  // Run the refresh timer from the start of each frame
  assign refresh_less = {1'b0, refresh_count} - (TimeBits + 1)'(quanta_step);
  assign refresh_due  = refresh_armed && (refresh_count == '0) && !take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_armed <= 1'b0;
      refresh_count <= '0;
    end else if (!pfc_tx_en) begin
      refresh_armed <= 1'b0;
      refresh_count <= '0;
    end else if (take) begin
      refresh_armed <= any_xoff;
      refresh_count <= refresh_interval;
    end else if (refresh_due) begin
      refresh_armed <= 1'b0;
    end else if (refresh_less[TimeBits]) begin
      refresh_count <= '0;
    end else begin
      refresh_count <= refresh_less[TimeBits-1:0];
    end
  end

  // Remember the priorities that the peer last saw in XOFF
  assign sent_xoff_next = take ? frame_xoff : sent_xoff;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_xoff <= '0;
    end else begin
      sent_xoff <= sent_xoff_next;
    end
  end

  // Request a frame on a change, a due refresh or an XOFF left without one. With sending
  // disabled, request one XON frame while the peer may still hold a pause from us.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (pfc_tx_en) begin
      pending <= (pending && !take) || state_change ||
                 (any_xoff && (refresh_due || (!refresh_armed && !pending)));
    end else begin
      pending <= sent_xoff_next != '0;
    end
  end

  assign pfc_valid       = pending;

  // Keep listing a priority that left the lossless groups while XOFF, so that the peer
  // gets a zero time for it instead of waiting out the pause.
  assign listed_next     = prio_lossless | sent_xoff_next;
  assign frame_xoff_next = pfc_tx_en ? prio_xoff : '0;

  always_comb begin
    frame_next = '0;
    frame_next.class_enable = listed_next;
    for (int i = 0; i < NumPrios; i++) begin
      frame_next.pause_time[i] = frame_xoff_next[i] ? pause_time : '0;
    end
  end

  // Register the contents from the state of the next cycle, so that the frame taken in a
  // cycle matches the XOFF state of that cycle and an XON is never followed by a stale XOFF.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfc_frame  <= '0;
      frame_xoff <= '0;
    end else begin
      pfc_frame  <= frame_next;
      frame_xoff <= frame_xoff_next;
    end
  end

  // Count frames sent per priority in XOFF
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfc_tx <= '0;
    end else begin
      pfc_tx <= take ? frame_xoff : '0;
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_request_held;
    @(posedge clk) disable iff (!rst_n) pfc_valid && !pfc_ready && pfc_tx_en |=> pfc_valid;
  endproperty
  property p_change_requests;
    @(posedge clk) disable iff (!rst_n) pfc_tx_en && state_change |=> pfc_valid;
  endproperty
  property p_xoff_refreshed;
    @(posedge clk) disable iff (!rst_n) pfc_tx_en && any_xoff && !pfc_valid && $past(
        pfc_tx_en && any_xoff && !pfc_valid
    ) |-> refresh_armed;
  endproperty
  property p_valid_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        pfc_valid
    );
  endproperty
  a_request_held :
  assert property (p_request_held);
  a_change_requests :
  assert property (p_change_requests);
  a_xoff_refreshed :
  assert property (p_xoff_refreshed);
  a_valid_known :
  assert property (p_valid_known);

  for (genvar i = 0; i < NumPrios; i++) begin : g_check
    property p_time_only_when_listed;
      @(posedge clk) disable iff (!rst_n)
        pfc_valid && (pfc_frame.pause_time[i] != '0) |-> pfc_frame.class_enable[i];
    endproperty
    a_time_only_when_listed :
    assert property (p_time_only_when_listed);
  end
`endif

endmodule
