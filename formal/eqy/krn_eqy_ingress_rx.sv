// Ingress receive of the small build

// Ports are declared in the body so that they can take the types of krn_types.svh.
module krn_eqy_ingress_rx (
    clk,
    rst_n,
    init_done,
    prio_group,
    lossless,
    rx_tdata,
    rx_tkeep,
    rx_tlast,
    rx_tvalid,
    rx_tready,
    rx_tuser,
    ctrl_valid,
    ctrl_beat,
    cell_push,
    cell_entry,
    cell_room,
    end_push,
    end_rec,
    tok_valid,
    tok,
    rx_frame,
    ctrl_frame,
    lost_bad,
    lost_alloc
);
  import krn_pkg::*;

  localparam krn_cfg_t Cfg = KrnCfgSmall;

  `include "krn_params.svh"
  `include "krn_types.svh"

  `include "krn_ingress_types.svh"

  input logic clk;
  input logic rst_n;
  input logic init_done;
  input logic [NumPrios-1:0][2:0] prio_group;
  input logic [NumLossless-1:0] lossless;
  input logic [DataBits-1:0] rx_tdata;
  input logic [KeepBits-1:0] rx_tkeep;
  input logic rx_tlast;
  input logic rx_tvalid;
  output logic rx_tready;
  input rx_user_t rx_tuser;
  output logic ctrl_valid;
  output ctrl_beat_t ctrl_beat;
  output logic cell_push;
  output cell_entry_t cell_entry;
  input logic cell_room;
  output logic end_push;
  output end_rec_t end_rec;
  output logic tok_valid;
  output hdr_tok_t tok;
  output logic rx_frame;
  output logic ctrl_frame;
  output logic lost_bad;
  output logic lost_alloc;

  krn_ingress_rx #(
      .Cfg         (Cfg),
      .rx_user_t   (rx_user_t),
      .ctrl_beat_t (ctrl_beat_t),
      .cell_entry_t(cell_entry_t),
      .end_rec_t   (end_rec_t),
      .hdr_tok_t   (hdr_tok_t)
  ) u_rx (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .prio_group(prio_group),
      .lossless  (lossless),
      .rx_tdata  (rx_tdata),
      .rx_tkeep  (rx_tkeep),
      .rx_tlast  (rx_tlast),
      .rx_tvalid (rx_tvalid),
      .rx_tready (rx_tready),
      .rx_tuser  (rx_tuser),
      .ctrl_valid(ctrl_valid),
      .ctrl_beat (ctrl_beat),
      .cell_push (cell_push),
      .cell_entry(cell_entry),
      .cell_room (cell_room),
      .end_push  (end_push),
      .end_rec   (end_rec),
      .tok_valid (tok_valid),
      .tok       (tok),
      .rx_frame  (rx_frame),
      .ctrl_frame(ctrl_frame),
      .lost_bad  (lost_bad),
      .lost_alloc(lost_alloc)
  );

endmodule
