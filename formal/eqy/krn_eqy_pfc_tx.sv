// PFC frame generator of the small build

module krn_eqy_pfc_tx
  import krn_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         pfc_tx_en,
    input  logic [   NumPrios-1:0][2:0]  prio_group,
    input  logic [NumLossless-1:0]       lossless,
    input  logic [           15:0]       pause_time,
    input  logic [           15:0]       refresh,
    input  logic [NumLossless-1:0]       xoff,
    input  logic [            4:0]       quanta_step,
    output logic                         pfc_valid,
    output logic [NumPrios*17-1:0]       pfc_frame,
    input  logic                         pfc_ready,
    output logic [   NumPrios-1:0]       pfc_tx
);

  typedef struct packed {
    logic [NumPrios-1:0]       class_enable;
    logic [NumPrios-1:0][15:0] pause_time;
  } pfc_frame_t;

  pfc_frame_t frame;

  assign pfc_frame = frame;

  krn_pfc_tx #(
      .Cfg        (KrnCfgSmall),
      .pfc_frame_t(pfc_frame_t)
  ) u_tx (
      .clk        (clk),
      .rst_n      (rst_n),
      .pfc_tx_en  (pfc_tx_en),
      .prio_group (prio_group),
      .lossless   (lossless),
      .pause_time (pause_time),
      .refresh    (refresh),
      .xoff       (xoff),
      .quanta_step(quanta_step),
      .pfc_valid  (pfc_valid),
      .pfc_frame  (frame),
      .pfc_ready  (pfc_ready),
      .pfc_tx     (pfc_tx)
  );

endmodule
