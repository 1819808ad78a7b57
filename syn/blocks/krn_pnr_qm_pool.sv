// Descriptor pool of one ingress port of the selected build's queue manager, every port
// behind a flop

module krn_pnr_qm_pool
  import krn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic load_in,
  output logic load_out
);

  localparam krn_cfg_t Cfg = KrnCfgBuild;

  `include "krn_params.svh"
  `include "krn_types.svh"

  typedef struct packed {
    logic                 enq_fire;
    desc_t                enq_desc;
    logic                 link_wr_valid;
    logic [DescBits-1:0]  link_wr_index;
    logic [DescBits-1:0]  link_wr_next;
    logic [StampBits-1:0] link_wr_stamp;
    logic [LenBits-1:0]   link_wr_len;
    logic                 rd_valid;
    logic [DescBits-1:0]  rd_index;
  } inputs_t;

  typedef struct packed {
    logic                     enq_ready;
    logic [DescBits-1:0]      enq_index;
    desc_t                    rd_desc;
    logic [DescBits-1:0]      rd_next;
    logic [StampBits-1:0]     rd_stamp;
    logic [LenBits-1:0]       rd_next_len;
    logic [DescCountBits-1:0] desc_free;
  } outputs_t;

  inputs_t  inputs;
  outputs_t outputs;

  // shift the inputs in and the captured outputs out
  krn_pnr_frame #(
    .inputs_t (inputs_t),
    .outputs_t(outputs_t)
  ) u_frame (
    .clk         (clk),
    .load_in     (load_in),
    .load_out    (load_out),
    .unit_inputs (inputs),
    .unit_outputs(outputs)
  );

  krn_qm_pool #(
    .Cfg   (Cfg),
    .desc_t(desc_t)
  ) u_pool (
    .clk          (clk),
    .rst_n        (rst_n),
    .enq_ready    (outputs.enq_ready),
    .enq_fire     (inputs.enq_fire),
    .enq_desc     (inputs.enq_desc),
    .enq_index    (outputs.enq_index),
    .link_wr_valid(inputs.link_wr_valid),
    .link_wr_index(inputs.link_wr_index),
    .link_wr_next (inputs.link_wr_next),
    .link_wr_stamp(inputs.link_wr_stamp),
    .link_wr_len  (inputs.link_wr_len),
    .rd_valid     (inputs.rd_valid),
    .rd_index     (inputs.rd_index),
    .rd_desc      (outputs.rd_desc),
    .rd_next      (outputs.rd_next),
    .rd_stamp     (outputs.rd_stamp),
    .rd_next_len  (outputs.rd_next_len),
    .desc_free    (outputs.desc_free)
  );

endmodule
