// PFC frame beats

module krn_pfc_builder
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type pfc_frame_t = logic,
    localparam int unsigned DataBits = Cfg.port_data_bits,
    localparam int unsigned KeepBits = Cfg.port_data_bits / 8,
    localparam int unsigned FrameBytes = 60,
    localparam int unsigned Beats = (FrameBytes + KeepBits - 1) / KeepBits,
    localparam int unsigned BeatBits = krn_clog2(Beats)
) (
    input  logic       [        47:0] station,
    input  pfc_frame_t                frame,
    input  logic       [BeatBits-1:0] beat,
    output logic       [DataBits-1:0] data,
    output logic       [KeepBits-1:0] keep,
    output logic                      last
);

  localparam int unsigned PaddedBytes = Beats * KeepBits;
  localparam logic [47:0] PfcDest = 48'h0180_C200_0001;
  localparam logic [15:0] MacControl = 16'h8808;
  localparam logic [15:0] PfcOpcode = 16'h0101;

  logic [PaddedBytes-1:0][7:0] bytes;

  // lay out the frame, first byte on the wire in byte 0
  always_comb begin
    bytes = '0;
    for (int i = 0; i < 6; i++) begin
      bytes[i]   = PfcDest[8*(5-i)+:8];
      bytes[6+i] = station[8*(5-i)+:8];
    end
    bytes[12] = MacControl[15:8];
    bytes[13] = MacControl[7:0];
    bytes[14] = PfcOpcode[15:8];
    bytes[15] = PfcOpcode[7:0];
    bytes[16] = 8'h00;
    bytes[17] = frame.class_enable;
    for (int prio = 0; prio < NumPrios; prio++) begin
      bytes[18+2*prio] = frame.pause_time[prio][15:8];
      bytes[19+2*prio] = frame.pause_time[prio][7:0];
    end
  end

  // slice one beat
  always_comb begin
    data = bytes[int'(beat)*KeepBits+:KeepBits];
    for (int i = 0; i < KeepBits; i++) begin
      keep[i] = (int'(beat) * KeepBits + i) < FrameBytes;
    end
    last = int'(beat) == Beats - 1;
  end

endmodule
