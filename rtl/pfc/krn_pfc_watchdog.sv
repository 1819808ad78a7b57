// PFC watchdog of one egress port

module krn_pfc_watchdog
  import krn_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // The settings struct is shared by every unit, and the watchdog reads only its own fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input  krn_port_cfg_t                  port_cfg,
    input  krn_pfc_evt_t                   pfc_evt,
    /* verilator lint_on UNUSEDSIGNAL */
    // received pause, before the drain mask
    input  logic           [ NumPrios-1:0] paused,
    // frames waiting per queue
    input  logic           [NumQueues-1:0] nonempty,
    input  logic           [NumQueues-1:0] held,
    // frame starts per priority
    input  logic           [ NumPrios-1:0] started,
    // drain and reports
    output logic           [ NumPrios-1:0] drain,
    output krn_wd_evt_t                    evt,
    output krn_wd_state_t                  state
);

  localparam int unsigned TimeBits = 32;
  localparam int unsigned UnitBits = 8;

  // registered inputs
  logic [NumPrios-1:0]               paused_q;
  logic [NumPrios-1:0]               stuck_q;
  logic [NumPrios-1:0]               started_q;
  logic [NumPrios-1:0]               notice_q;
  logic [NumPrios-1:0]               notice_qq;

  // detection and restore
  logic [TimeBits-1:0]               detect_time;
  logic [TimeBits-1:0]               restore_time;
  logic [NumPrios-1:0]               stuck;
  logic [NumPrios-1:0]               watch;
  logic [NumPrios-1:0]               xoff_seen;
  logic [NumPrios-1:0]               fire;
  logic [NumPrios-1:0]               restore;
  logic [NumPrios-1:0]               draining;
  logic [NumPrios-1:0][TimeBits-1:0] timer;

  // storm windows
  logic                              storm_on;
  logic [TimeBits-1:0]               window_cycles;
  logic [TimeBits-1:0]               window_count;
  logic                              window_end;
  logic [TimeBits-1:0]               storm_limit;
  logic [NumPrios-1:0][TimeBits-1:0] paused_count;
  logic [NumPrios-1:0]               storm_now;
  logic [NumPrios-1:0]               storm;
  logic [NumPrios-1:0]               storm_begin;

  // find priorities with waiting frames
  always_comb begin
    stuck = '0;
    for (int q = 0; q < NumQueues; q++) begin
      if (nonempty[q] || held[q]) begin
        stuck = stuck | port_cfg.queue_prios[q];
      end
    end
  end

  // register the inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      paused_q  <= '0;
      stuck_q   <= '0;
      started_q <= '0;
      notice_q  <= '0;
      notice_qq <= '0;
    end else begin
      paused_q  <= paused;
      stuck_q   <= stuck;
      started_q <= started;
      notice_q  <= (pfc_evt.pfc_rx & {NumPrios{port_cfg.pfc_rx_en}})
          | {NumPrios{pfc_evt.pause_rx}};
      notice_qq <= notice_q;
    end
  end

  // A received frame reaches the pause timers one cycle after its count event, so the pause
  // is sampled one cycle later to tell an XOFF from a zero time. PFC frames are counted
  // also while PFC_CTRL bit 0 is clear, so they are masked here to avoid taking an ignored
  // frame for an XOFF while a PAUSE holds the priority.
  assign xoff_seen    = notice_qq & paused_q;

  assign detect_time  = {port_cfg.wd_detect, UnitBits'(0)};
  assign restore_time = {port_cfg.wd_restore, UnitBits'(0)};
  assign watch        = {NumPrios{port_cfg.wd_en}} & paused_q & stuck_q & ~started_q & ~draining;

  // decide fire and restore
  always_comb begin
    for (int i = 0; i < NumPrios; i++) begin
      fire[i] = watch[i] && (timer[i] >= detect_time);
      restore[i] = draining[i]
          && (!port_cfg.wd_en || (!xoff_seen[i] && (timer[i] >= restore_time)));
    end
  end

  // time each priority
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining <= '0;
      timer    <= '0;
    end else begin
      for (int i = 0; i < NumPrios; i++) begin
        if (fire[i]) begin
          draining[i] <= 1'b1;
          timer[i]    <= '0;
        end else if (restore[i]) begin
          draining[i] <= 1'b0;
          timer[i]    <= '0;
        end else if (draining[i]) begin
          timer[i] <= xoff_seen[i] ? '0 : timer[i] + 1'b1;
        end else begin
          timer[i] <= watch[i] ? timer[i] + 1'b1 : '0;
        end
      end
    end
  end

  // step the storm window
  assign storm_on      = port_cfg.wd_storm_window != '0;
  assign window_cycles = {port_cfg.wd_storm_window, UnitBits'(0)};
  assign window_end    = storm_on && (window_count >= window_cycles);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count <= TimeBits'(1);
      storm_limit  <= '0;
    end else begin
      window_count <= (!storm_on || window_end) ? TimeBits'(1) : window_count + 1'b1;
      storm_limit  <= TimeBits'(port_cfg.wd_storm_share) * TimeBits'(port_cfg.wd_storm_window);
    end
  end

  // The count of this cycle is folded into the compare, which keeps the add out of the path.
  always_comb begin
    for (int i = 0; i < NumPrios; i++) begin
      storm_now[i] = (paused_count[i] > storm_limit)
          || (paused_q[i] && (paused_count[i] == storm_limit));
    end
  end

  // count paused cycles and judge each window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      paused_count <= '0;
      storm        <= '0;
    end else begin
      for (int i = 0; i < NumPrios; i++) begin
        if (!storm_on || window_end) begin
          paused_count[i] <= '0;
        end else begin
          paused_count[i] <= paused_count[i] + TimeBits'(paused_q[i]);
        end
        if (!storm_on) begin
          storm[i] <= 1'b0;
        end else if (window_end) begin
          storm[i] <= storm_now[i];
        end
      end
    end
  end

  assign storm_begin = window_end ? (storm_now & ~storm) : '0;

  // report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt.fire    <= fire;
      evt.restore <= restore;
      evt.storm   <= storm_begin;
    end
  end

  assign drain          = draining;
  assign state.draining = draining;
  assign state.storm    = storm;

`ifndef SYNTHESIS
  // checks
  property p_fire_restore_apart;
    @(posedge clk) disable iff (!rst_n) (fire & restore) == '0;
  endproperty
  property p_fire_idle;
    @(posedge clk) disable iff (!rst_n) (fire & draining) == '0;
  endproperty
  property p_drain_enabled;
    @(posedge clk) disable iff (!rst_n) !port_cfg.wd_en |=> (draining == '0);
  endproperty
  property p_storm_at_end;
    @(posedge clk) disable iff (!rst_n) storm_on && !window_end |=> $stable(storm);
  endproperty
  a_fire_restore_apart :
  assert property (p_fire_restore_apart);
  a_fire_idle :
  assert property (p_fire_idle);
  a_drain_enabled :
  assert property (p_drain_enabled);
  a_storm_at_end :
  assert property (p_storm_at_end);
`endif

endmodule
