// Enqueue sequencer and multicast replicator

module krn_mc_repl
  import krn_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgLarge,
  parameter type frame_t = logic,
  parameter type enq_t = logic
) (
  input  logic                                     clk,
  input  logic                                     rst_n,
  // frame ends
  input  logic                                     frame_valid,
  input  frame_t                                   frame,
  output logic                                     frame_ready,
  // enqueues
  output logic                                     enq_valid,
  output enq_t                                     enq,
  input  logic                                     enq_ready,
  // copies waiting
  output logic [krn_desc_count_bits(Cfg)-1:0]      backlog
);

  `include "krn_params.svh"

endmodule
