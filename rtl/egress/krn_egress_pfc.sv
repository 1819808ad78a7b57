// Egress PFC frame insertion

module krn_egress_pfc
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type pfc_frame_t = logic
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  init_done,
    input  logic       [                    47:0] station,
    // PFC frames
    input  logic                                  pfc_valid,
    input  pfc_frame_t                            pfc_frame,
    output logic                                  pfc_ready,
    // sent frame in progress and room ahead of the wire
    input  logic                                  frame_busy,
    input  logic                                  near_room,
    // beats
    output logic                                  busy,
    output logic                                  emit,
    output logic                                  first,
    output logic       [  Cfg.port_data_bits-1:0] data,
    output logic       [Cfg.port_data_bits/8-1:0] keep,
    output logic                                  last
);

  `include "krn_params.svh"

  localparam int unsigned PfcBytes = 60;
  localparam int unsigned PfcBeats = (PfcBytes + KeepBits - 1) / KeepBits;
  localparam int unsigned PfcBeatBits = krn_clog2(PfcBeats);

  logic                         start;
  logic       [PfcBeatBits-1:0] beat;
  pfc_frame_t                   hold;

  // sequence PFC frames between sent frames, also while a frame drains
  assign start     = init_done && !frame_busy && !busy && pfc_valid && near_room;
  assign pfc_ready = start;
  assign emit      = start || (busy && near_room);
  assign first     = start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      beat <= '0;
      hold <= '0;
    end else begin
      if (start) begin
        hold <= pfc_frame;
      end
      if (emit) begin
        busy <= !last;
        beat <= last ? '0 : beat + PfcBeatBits'(1);
      end
    end
  end

  krn_pfc_builder #(
      .Cfg        (Cfg),
      .pfc_frame_t(pfc_frame_t)
  ) u_pfc_builder (
      .station(station),
      .frame  (busy ? hold : pfc_frame),
      .beat   (beat),
      .data   (data),
      .keep   (keep),
      .last   (last)
  );

`ifndef SYNTHESIS
  // checks
  property p_between_frames;
    @(posedge clk) disable iff (!rst_n) pfc_ready |-> !frame_busy;
  endproperty
  property p_busy_held;
    @(posedge clk) disable iff (!rst_n) busy && !near_room |=> busy;
  endproperty
  a_between_frames :
  assert property (p_between_frames);
  a_busy_held :
  assert property (p_busy_held);
`endif

endmodule
