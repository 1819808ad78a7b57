// PFC control checks beside the scheduler bench

module tb_sched_pfc (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   failures
);
  import krn_pkg::*;

  localparam krn_cfg_t Cfg = KrnCfgBuild;
  `include "krn_params.svh"
  `include "krn_types.svh"

  localparam int unsigned FrameBytes = 60;
  localparam int unsigned Beats = (FrameBytes + KeepBits - 1) / KeepBits;
  localparam int unsigned Margin = 147;

  logic                            rst_n;
  krn_port_cfg_t                   port_cfg;
  logic                            ctrl_valid;
  ctrl_beat_t                      ctrl_beat;
  logic          [NumLossless-1:0] xoff;
  logic          [   NumPrios-1:0] paused;
  logic                            pfc_valid;
  pfc_frame_t                      pfc_frame;
  logic                            pfc_ready;
  krn_pfc_evt_t                    evt;

  krn_pfc_ctrl #(
      .Cfg        (Cfg),
      .ctrl_beat_t(ctrl_beat_t),
      .pfc_frame_t(pfc_frame_t)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .port_cfg  (port_cfg),
      .ctrl_valid(ctrl_valid),
      .ctrl_beat (ctrl_beat),
      .xoff      (xoff),
      .paused    (paused),
      .pfc_valid (pfc_valid),
      .pfc_frame (pfc_frame),
      .pfc_ready (pfc_ready),
      .evt       (evt)
  );

  // Sampled history, one entry per cycle
  longint        cycle;
  longint        last_beat;
  longint        cfg_cycle;
  krn_port_cfg_t cfg_seen;
  longint        paused_from [NumPrios];
  longint        paused_until[NumPrios];
  longint        sent_cycle  [       $];
  pfc_frame_t    sent_frame  [       $];

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle     <= 0;
      last_beat <= -1;
      cfg_cycle <= -1;
      cfg_seen  <= port_cfg;
      for (int r = 0; r < NumPrios; r++) begin
        paused_from[r]  <= -1;
        paused_until[r] <= -1;
      end
    end else begin
      cycle <= cycle + 1;
      cfg_seen <= port_cfg;
      if (port_cfg != cfg_seen) begin
        cfg_cycle <= cycle;
      end
      if (ctrl_valid && ctrl_beat.last) begin
        last_beat <= cycle;
      end
      for (int r = 0; r < NumPrios; r++) begin
        if (paused[r] && (paused_until[r] >= 0 || paused_from[r] < 0)) begin
          paused_from[r]  <= cycle;
          paused_until[r] <= -1;
        end else if (!paused[r] && paused_from[r] >= 0 && paused_until[r] < 0) begin
          paused_until[r] <= cycle;
        end
      end
      if (pfc_valid && pfc_ready) begin
        sent_cycle.push_back(cycle);
        sent_frame.push_back(pfc_frame);
      end
    end
  end

  task automatic fail(input string text);
    $display("ERROR: pfc: %s", text);
    failures++;
  endtask

  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic restart(input int unsigned inc);
    rst_n      <= 1'b0;
    ctrl_valid <= 1'b0;
    ctrl_beat  <= '0;
    xoff       <= '0;
    pfc_ready  <= 1'b1;
    port_cfg = '0;
    port_cfg.pfc_rx_en = 1'b1;
    port_cfg.pfc_tx_en = 1'b1;
    port_cfg.quanta_inc = 20'(inc);
    port_cfg.pause_time = 16'hFFFF;
    port_cfg.refresh = 16'h7FFF;
    for (int r = 0; r < NumPrios; r++) begin
      port_cfg.prio_group[r] = 3'(LossyGroup);
    end
    cycles(3);
    rst_n <= 1'b1;
    cycles(3);
    sent_cycle.delete();
    sent_frame.delete();
  endtask

  // Send one PFC frame with a class-enable vector and eight times
  task automatic send_pfc(input logic [7:0] enable, input logic [7:0][15:0] times);
    logic [FrameBytes-1:0][7:0] bytes;
    bytes = '0;
    for (int i = 0; i < 6; i++) begin
      bytes[i]   = 8'(48'h0180_C200_0001 >> (40 - 8 * i));
      bytes[6+i] = 8'h02;
    end
    bytes[12] = 8'h88;
    bytes[13] = 8'h08;
    bytes[14] = 8'h01;
    bytes[15] = 8'h01;
    bytes[17] = enable;
    for (int r = 0; r < NumPrios; r++) begin
      bytes[18+2*r] = times[r][15:8];
      bytes[19+2*r] = times[r][7:0];
    end
    for (int b = 0; b < Beats; b++) begin
      ctrl_beat_t beat;
      beat = '0;
      for (int k = 0; k < KeepBits; k++) begin
        if (b * KeepBits + k < FrameBytes) begin
          beat.data[8*k+:8] = bytes[b*KeepBits+k];
          beat.keep[k] = 1'b1;
        end
      end
      beat.last = (b == Beats - 1);
      ctrl_valid <= 1'b1;
      ctrl_beat  <= beat;
      @(posedge clk);
    end
    ctrl_valid <= 1'b0;
    ctrl_beat  <= '0;
  endtask

  function automatic logic [7:0][15:0] one_time(input int prio, input int unsigned quanta);
    logic [7:0][15:0] times = '0;
    times[prio] = 16'(quanta);
    return times;
  endfunction

  function automatic longint pause_cycles(input longint quanta_scaled, input int unsigned inc);
    return (quanta_scaled + longint'(inc) - 1) / longint'(inc);
  endfunction

  // A pause lasts ceil(T x 65,536 / QUANTA_INC) cycles from two cycles after the last beat
  task automatic pause_length(input int unsigned inc, input int prio, input int unsigned quanta);
    longint want = pause_cycles(longint'(quanta) * 65536, inc);
    longint start_want;
    restart(inc);
    send_pfc(8'(1) << prio, one_time(prio, quanta));
    cycles(int'(want) + 20);
    start_want = last_beat + 2;
    $display(
        "pfc: pause of %0d quanta at QUANTA_INC %0d, paused cycles %0d to %0d, want %0d from %0d",
        quanta, inc, paused_from[prio], paused_until[prio], want, start_want);
    if (paused_from[prio] != start_want || paused_until[prio] - paused_from[prio] != want) begin
      fail($sformatf(
           "pause of %0d quanta at QUANTA_INC %0d lasted %0d cycles from %0d",
           quanta,
           inc,
           paused_until[prio] - paused_from[prio],
           paused_from[prio]
           ));
    end
  endtask

  // A speed change times the rest of a pause at the new speed
  task automatic pause_speed_change();
    int unsigned inc_old = 4000;
    int unsigned inc_new = 40000;
    int unsigned quanta = 50;
    longint switch_cycle;
    longint rest;
    longint want_end;
    restart(inc_old);
    send_pfc(8'h20, one_time(5, quanta));
    cycles(100);
    port_cfg.quanta_inc = 20'(inc_new);
    cycles(500);
    switch_cycle = cfg_cycle;
    rest = longint'(quanta) * 65536 - (switch_cycle - paused_from[5]) * longint'(inc_old);
    want_end = switch_cycle + pause_cycles(rest, inc_new);
    $display("pfc: speed change at cycle %0d, pause ended at %0d, want %0d", switch_cycle,
             paused_until[5], want_end);
    if (paused_until[5] != want_end) begin
      fail("speed change in mid-pause did not time the rest at the new speed");
    end
  endtask

  // Clearing receive enable ends running pauses in the next cycle
  task automatic receive_off();
    longint off_cycle;
    restart(10000);
    send_pfc(8'h81, one_time(0, 1000) | one_time(7, 2000));
    cycles(50);
    port_cfg.pfc_rx_en = 1'b0;
    cycles(20);
    off_cycle = cfg_cycle;
    $display("pfc: receive disabled at cycle %0d, pauses ended at %0d and %0d", off_cycle,
             paused_until[0], paused_until[7]);
    if (paused_until[0] != off_cycle + 1 || paused_until[7] != off_cycle + 1) begin
      fail("clearing receive enable did not end the pauses in the next cycle");
    end
    send_pfc(8'h01, one_time(0, 1000));
    cycles(20);
    if (paused[0]) begin
      fail("a PFC frame paused a priority with receive disabled");
    end
  endtask

  // The refresh interval never drops below 146 quanta
  task automatic refresh_floor(input int unsigned pause_time, input int unsigned refresh);
    int unsigned inc = 10000;
    real quantum = 65536.0 / real'(inc);
    longint low;
    longint high;
    longint gap;
    restart(inc);
    port_cfg.prio_group[3] = 3'd0;
    port_cfg.lossless[0] = 1'b1;
    port_cfg.pause_time = 16'(pause_time);
    port_cfg.refresh = 16'(refresh);
    cycles(20);
    sent_cycle.delete();
    sent_frame.delete();
    xoff[0] <= 1'b1;
    cycles(int'(8.0 * real'(Margin) * quantum));
    low  = longint'(real'(Margin - 1) * quantum);
    high = longint'(real'(Margin) * quantum) + 4;
    if (sent_cycle.size() < 4) begin
      fail($sformatf(
           "refresh with PAUSE_TIME %0d REFRESH %0d: %0d frames",
           pause_time,
           refresh,
           sent_cycle.size()
           ));
    end
    for (int i = 2; i < sent_cycle.size(); i++) begin
      gap = sent_cycle[i] - sent_cycle[i-1];
      if (gap < low || gap > high) begin
        fail($sformatf(
             "refresh with PAUSE_TIME %0d REFRESH %0d after %0d cycles, want %0d to %0d",
             pause_time,
             refresh,
             gap,
             low,
             high
             ));
      end
    end
    $display("pfc: PAUSE_TIME %0d REFRESH %0d, %0d frames, last gap %0d cycles (%0d to %0d)",
             pause_time, refresh, sent_cycle.size(),
             sent_cycle[sent_cycle.size()-1] - sent_cycle[sent_cycle.size()-2], low, high);
    xoff[0] <= 1'b0;
    cycles(20);
  endtask

  // Clearing transmit enable in XOFF sends one zero-time frame, then nothing
  task automatic transmit_off();
    longint off_cycle;
    longint on_cycle;
    int count;
    restart(10000);
    port_cfg.prio_group[3] = 3'd0;
    port_cfg.prio_group[4] = 3'd0;
    port_cfg.lossless[0] = 1'b1;
    port_cfg.pause_time = 16'd1000;
    port_cfg.refresh = 16'd300;
    cycles(20);
    xoff[0] <= 1'b1;
    cycles(100);
    sent_cycle.delete();
    sent_frame.delete();
    port_cfg.pfc_tx_en = 1'b0;
    cycles(20000);
    off_cycle = cfg_cycle;
    count = sent_cycle.size();
    $display("pfc: transmit disabled at cycle %0d in XOFF, %0d frames after it", off_cycle, count);
    if (count != 1) begin
      fail($sformatf("%0d PFC frames after transmit was disabled, want one", count));
    end else begin
      if (sent_frame[0].class_enable != 8'h18 || sent_frame[0].pause_time != '0) begin
        fail($sformatf(
             "frame after disable lists 0x%02h with times %h",
             sent_frame[0].class_enable,
             sent_frame[0].pause_time
             ));
      end
      if (sent_cycle[0] > off_cycle + 8) begin
        fail("the zero-time frame came more than 8 cycles after the disable");
      end
    end
    sent_cycle.delete();
    sent_frame.delete();
    port_cfg.pfc_tx_en = 1'b1;
    cycles(50);
    on_cycle = cfg_cycle;
    if (sent_cycle.size() == 0 || sent_cycle[0] > on_cycle + 8
        || sent_frame[0].pause_time[3] != 16'd1000) begin
      fail("no XOFF frame within 8 cycles of enabling transmit again");
    end
    xoff[0] <= 1'b0;
    cycles(20);

    // A disable without XOFF sent sends nothing
    sent_cycle.delete();
    port_cfg.pfc_tx_en = 1'b0;
    cycles(3000);
    if (sent_cycle.size() != 0) begin
      fail($sformatf("%0d frames after disabling transmit in XON, want none", sent_cycle.size()));
    end
  endtask

  initial begin
    failures = 0;
    done = 1'b0;
    rst_n = 1'b0;
    wait (start);
    pause_length(4000, 3, 1);
    pause_length(4000, 3, 100);
    pause_length(10000, 0, 7);
    pause_length(40000, 6, 1);
    pause_length(40000, 6, 1000);
    pause_length(16000, 2, 333);
    pause_speed_change();
    receive_off();
    refresh_floor(200, 50);
    refresh_floor(100, 600);
    refresh_floor(600, 0);
    transmit_off();
    $display("pfc: checks done, %0d errors", failures);
    done = 1'b1;
  end

endmodule
