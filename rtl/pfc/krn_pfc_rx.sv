// PFC receive parser and pause timers

module krn_pfc_rx
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type ctrl_beat_t = logic,
    parameter int unsigned IncBits = 20,
    parameter int unsigned FracBits = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      pfc_rx_en,
    input  logic                      link_pause,
    input  logic                      ctrl_valid,
    input  ctrl_beat_t                ctrl_beat,
    input  logic       [ IncBits-1:0] quanta_inc,
    output logic       [NumPrios-1:0] paused,
    output logic       [NumPrios-1:0] pfc_rx,
    output logic                      pause_rx,
    output logic                      ctrl_drop
);

  `include "krn_params.svh"

  localparam int unsigned HeaderBytes = 34;
  localparam int unsigned MinCtrlBytes = 60;
  localparam int unsigned MinBeat = (MinCtrlBytes - 1) / KeepBits;
  localparam int unsigned MinLane = (MinCtrlBytes - 1) % KeepBits;
  localparam int unsigned BeatCountBits = $clog2(MinBeat + 2);
  localparam int unsigned TimeBits = 16;
  localparam int unsigned TimerBits = TimeBits + FracBits;
  localparam logic [47:0] PfcDestAddr = 48'h0180_C200_0001;
  localparam logic [15:0] MacCtrlType = 16'h8808;
  localparam logic [15:0] OpcodePfc = 16'h0101;
  localparam logic [15:0] OpcodePause = 16'h0001;

  logic [  HeaderBytes-1:0][          7:0] header_q;
  logic [  HeaderBytes-1:0][          7:0] header;
  logic [BeatCountBits-1:0]                beat_index;
  logic [             47:0]                dest_addr;
  logic [             15:0]                ether_type;
  logic [             15:0]                opcode;
  logic [     NumPrios-1:0]                class_enable;
  logic [     NumPrios-1:0][ TimeBits-1:0] class_time;
  logic [     TimeBits-1:0]                link_time;
  logic                                    long_enough;
  logic                                    frame_good;
  logic                                    frame_end;
  logic                                    take_pfc;
  logic                                    take_pause;
  logic                                    load_valid;
  logic [     NumPrios-1:0]                load_mask;
  logic [     NumPrios-1:0][ TimeBits-1:0] load_time;
  logic [     NumPrios-1:0][TimerBits-1:0] timer;
  logic [     NumPrios-1:0][  TimerBits:0] timer_less;
  logic                                    rx_en_q;
  logic                                    rx_off;

  // Merge the current beat into the header bytes
  always_comb begin
    for (int i = 0; i < HeaderBytes; i++) begin
      header[i] = header_q[i];
      if (beat_index == BeatCountBits'(i / KeepBits)) begin
        header[i] = ctrl_beat.data[8*(i%KeepBits)+:8];
      end
    end
  end

  // Pick the header fields, byte 0 most significant
  always_comb begin
    dest_addr    = {header[0], header[1], header[2], header[3], header[4], header[5]};
    ether_type   = {header[12], header[13]};
    opcode       = {header[14], header[15]};
    class_enable = header[17];
    link_time    = {header[16], header[17]};
    for (int i = 0; i < NumPrios; i++) begin
      class_time[i] = {header[18+2*i], header[19+2*i]};
    end
  end

  // Classify the frame at its last beat
  assign long_enough = (beat_index > BeatCountBits'(MinBeat)) ||
                       ((beat_index == BeatCountBits'(MinBeat)) && ctrl_beat.keep[MinLane]);
  assign frame_good = !ctrl_beat.bad && long_enough &&
                      (dest_addr == PfcDestAddr) && (ether_type == MacCtrlType);
  assign frame_end = ctrl_valid && ctrl_beat.last;
  assign take_pfc = frame_end && frame_good && (opcode == OpcodePfc) && (class_enable != '0);
  assign take_pause = frame_end && frame_good && (opcode == OpcodePause) && link_pause;

  // Track the beat position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= '0;
    end else if (ctrl_valid) begin
      if (ctrl_beat.last) begin
        beat_index <= '0;
      end else if (beat_index <= BeatCountBits'(MinBeat)) begin
        beat_index <= beat_index + 1'b1;
      end
    end
  end

  // Hold header bytes across beats
  always_ff @(posedge clk) begin
    if (ctrl_valid) begin
      header_q <= header;
    end
  end

  // Register the timer load and the counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
      load_mask  <= '0;
      pfc_rx     <= '0;
      pause_rx   <= 1'b0;
      ctrl_drop  <= 1'b0;
    end else begin
      load_valid <= (take_pfc && pfc_rx_en) || take_pause;
      load_mask  <= take_pause ? '1 : class_enable;
      pfc_rx     <= take_pfc ? class_enable : '0;
      pause_rx   <= take_pause;
      ctrl_drop  <= frame_end && !take_pfc && !take_pause;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumPrios; i++) begin
      load_time[i] <= take_pause ? link_time : class_time[i];
    end
  end

  // Clear every running pause when receive is disabled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_en_q <= 1'b0;
    end else begin
      rx_en_q <= pfc_rx_en;
    end
  end

  assign rx_off = rx_en_q && !pfc_rx_en;

  // Count the pause timers down with the fraction restarted at each load, so that a pause
  // lasts its full time from the frame end instead of ending up to one quantum early.
  always_comb begin
    for (int i = 0; i < NumPrios; i++) begin
      timer_less[i] = {1'b0, timer[i]} - (TimerBits + 1)'(quanta_inc);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer <= '0;
    end else begin
      for (int i = 0; i < NumPrios; i++) begin
        if (rx_off) begin
          timer[i] <= '0;
        end else if (load_valid && load_mask[i]) begin
          timer[i] <= {load_time[i], FracBits'(0)};
        end else if (timer_less[i][TimerBits]) begin
          timer[i] <= '0;
        end else begin
          timer[i] <= timer_less[i][TimerBits-1:0];
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NumPrios; i++) begin
      paused[i] = (timer[i] != '0);
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_one_verdict;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        {|pfc_rx, pause_rx, ctrl_drop}
    );
  endproperty
  property p_paused_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        paused
    );
  endproperty
  a_one_verdict :
  assert property (p_one_verdict);
  a_paused_known :
  assert property (p_paused_known);

  for (genvar i = 0; i < NumPrios; i++) begin : g_check
    property p_zero_time_unpauses;
      @(posedge clk) disable iff (!rst_n)
        load_valid && load_mask[i] && (load_time[i] == '0) |=> !paused[i];
    endproperty
    property p_load_pauses;
      @(posedge clk) disable iff (!rst_n)
        load_valid && load_mask[i] && (load_time[i] != '0) && !rx_off |=> paused[i];
    endproperty
    property p_rx_off_clears;
      @(posedge clk) disable iff (!rst_n) rx_off |=> !paused[i];
    endproperty
    property p_timer_no_early_end;
      @(posedge clk) disable iff (!rst_n) paused[i] && !$past(
          paused[i]
      ) && !rx_off |-> timer[i][FracBits-1:0] == '0;
    endproperty
    a_zero_time_unpauses :
    assert property (p_zero_time_unpauses);
    a_load_pauses :
    assert property (p_load_pauses);
    a_rx_off_clears :
    assert property (p_rx_off_clears);
    a_timer_no_early_end :
    assert property (p_timer_no_early_end);
  end
`endif

endmodule
