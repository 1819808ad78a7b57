// One crossing block of the selected build's queue manager, every port behind a flop

module krn_pnr_qm_xblock
  import krn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic load_in,
  output logic load_out
);

  localparam krn_cfg_t Cfg = KrnCfgBuild;

  `include "krn_params.svh"

  typedef struct packed {
    logic                 enq_valid;
    logic [QueueBits-1:0] enq_queue;
    logic [DescBits-1:0]  enq_index;
    logic [StampBits-1:0] enq_stamp;
    logic [LenBits-1:0]   enq_len;
    logic                 pop_valid;
    logic [QueueBits-1:0] pop_queue;
    logic                 refill_valid;
    logic [QueueBits-1:0] refill_queue;
    logic [DescBits-1:0]  refill_index;
    logic [StampBits-1:0] refill_stamp;
    logic [LenBits-1:0]   refill_len;
  } inputs_t;

  typedef struct packed {
    logic                                link_wr_valid;
    logic [DescBits-1:0]                 link_wr_index;
    logic [NumQueues-1:0]                head_ready;
    logic [NumQueues-1:0][DescBits-1:0]  head_index;
    logic [NumQueues-1:0][StampBits-1:0] head_stamp;
    logic [NumQueues-1:0][LenBits-1:0]   head_len;
    logic [NumQueues-1:0]                succ_ready;
    logic [NumQueues-1:0]                deep;
    logic [NumQueues-1:0]                filled;
    logic [NumQueues-1:0]                filled_two;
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

  krn_qm_xblock #(
    .Cfg(Cfg)
  ) u_block (
    .clk          (clk),
    .rst_n        (rst_n),
    .enq_valid    (inputs.enq_valid),
    .enq_queue    (inputs.enq_queue),
    .enq_index    (inputs.enq_index),
    .enq_stamp    (inputs.enq_stamp),
    .enq_len      (inputs.enq_len),
    .pop_valid    (inputs.pop_valid),
    .pop_queue    (inputs.pop_queue),
    .refill_valid (inputs.refill_valid),
    .refill_queue (inputs.refill_queue),
    .refill_index (inputs.refill_index),
    .refill_stamp (inputs.refill_stamp),
    .refill_len   (inputs.refill_len),
    .link_wr_valid(outputs.link_wr_valid),
    .link_wr_index(outputs.link_wr_index),
    .head_ready   (outputs.head_ready),
    .head_index   (outputs.head_index),
    .head_stamp   (outputs.head_stamp),
    .head_len     (outputs.head_len),
    .succ_ready   (outputs.succ_ready),
    .deep         (outputs.deep),
    .filled       (outputs.filled),
    .filled_two   (outputs.filled_two)
  );

endmodule
