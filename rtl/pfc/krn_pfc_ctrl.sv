// PFC MAC control

module krn_pfc_ctrl
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type ctrl_beat_t = logic,
    parameter type pfc_frame_t = logic
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  krn_port_cfg_t                   port_cfg,
    // received MAC control frames
    input  logic                            ctrl_valid,
    input  ctrl_beat_t                      ctrl_beat,
    // group state from admission
    input  logic          [NumLossless-1:0] xoff,
    // pause state to scheduler and gate
    output logic          [   NumPrios-1:0] paused,
    // PFC frames to egress
    output logic                            pfc_valid,
    output pfc_frame_t                      pfc_frame,
    input  logic                            pfc_ready,
    // counters
    output krn_pfc_evt_t                    evt
);

  localparam int unsigned IncBits = $bits(port_cfg.quanta_inc);
  localparam int unsigned FracBits = 16;
  localparam int unsigned StepBits = IncBits + 1 - FracBits;

  logic [   IncBits:0] quanta_sum;
  logic [FracBits-1:0] quanta_frac;
  logic [StepBits-1:0] quanta_step;
  logic [NumPrios-1:0] pfc_rx;
  logic [NumPrios-1:0] pfc_tx;
  logic                pause_rx;
  logic                ctrl_drop;
  logic                unused_port_cfg;

  // Sink settings of other units
  assign unused_port_cfg = ^port_cfg;

  // Accumulate quanta for the refresh timer
  assign quanta_sum = {1'b0, port_cfg.quanta_inc} + (IncBits + 1)'(quanta_frac);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quanta_frac <= '0;
      quanta_step <= '0;
    end else begin
      quanta_frac <= quanta_sum[FracBits-1:0];
      quanta_step <= quanta_sum[IncBits:FracBits];
    end
  end

  // Delay the group map and LOSSLESS by one cycle
  // Admission registers XOFF from the settings in force, so a commit reaches the XOFF
  // state in t + 87. Taking the map in the same cycle keeps a group made lossless past
  // its limit from sending a zero-time frame with an XOFF frame right behind it.
  logic [   NumPrios-1:0][GroupBits-1:0] prio_group_q;
  logic [NumLossless-1:0]                lossless_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prio_group_q <= {NumPrios{GroupBits'(LossyGroup)}};
      lossless_q   <= '0;
    end else begin
      prio_group_q <= port_cfg.prio_group;
      lossless_q   <= port_cfg.lossless;
    end
  end

  krn_pfc_rx #(
      .Cfg        (Cfg),
      .ctrl_beat_t(ctrl_beat_t),
      .IncBits    (IncBits),
      .FracBits   (FracBits)
  ) u_rx (
      .clk       (clk),
      .rst_n     (rst_n),
      .pfc_rx_en (port_cfg.pfc_rx_en),
      .link_pause(port_cfg.link_pause),
      .ctrl_valid(ctrl_valid),
      .ctrl_beat (ctrl_beat),
      .quanta_inc(port_cfg.quanta_inc),
      .paused    (paused),
      .pfc_rx    (pfc_rx),
      .pause_rx  (pause_rx),
      .ctrl_drop (ctrl_drop)
  );

  krn_pfc_tx #(
      .Cfg        (Cfg),
      .pfc_frame_t(pfc_frame_t),
      .StepBits   (StepBits)
  ) u_tx (
      .clk        (clk),
      .rst_n      (rst_n),
      .pfc_tx_en  (port_cfg.pfc_tx_en),
      .prio_group (prio_group_q),
      .lossless   (lossless_q),
      .pause_time (port_cfg.pause_time),
      .refresh    (port_cfg.refresh),
      .xoff       (xoff),
      .quanta_step(quanta_step),
      .pfc_valid  (pfc_valid),
      .pfc_frame  (pfc_frame),
      .pfc_ready  (pfc_ready),
      .pfc_tx     (pfc_tx)
  );

  // Gather the counter events
  always_comb begin
    evt           = '0;
    evt.pfc_tx    = pfc_tx;
    evt.pfc_rx    = pfc_rx;
    evt.pause_rx  = pause_rx;
    evt.ctrl_drop = ctrl_drop;
  end

`ifndef SYNTHESIS
  // checks
  property p_outputs_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {paused, pfc_valid, evt}
    );
  endproperty
  a_outputs_known :
  assert property (p_outputs_known);
`endif

endmodule
