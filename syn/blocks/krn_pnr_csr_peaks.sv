// Watermarks of the selected build's CSR block, every port behind a flop

module krn_pnr_csr_peaks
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
    logic [NumPorts-1:0][NumQueues-1:0][ThreshBits-1:0]   queue_depth;
    logic [NumPorts-1:0][NumGroups-1:0][ThreshBits-1:0]   shared_use;
    logic [NumPorts-1:0][NumLossless-1:0][ThreshBits-1:0] headroom_use;
    logic                                                 clear_valid;
    logic [PortBits-1:0]                                  clear_port;
    logic [1:0]                                           clear_kind;
    logic [QueueBits-1:0]                                 clear_index;
  } inputs_t;

  typedef struct packed {
    logic [NumPorts-1:0][NumQueues-1:0][ThreshBits-1:0]   queue_peak;
    logic [NumPorts-1:0][NumGroups-1:0][ThreshBits-1:0]   shared_peak;
    logic [NumPorts-1:0][NumLossless-1:0][ThreshBits-1:0] headroom_peak;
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

  krn_csr_peaks #(
    .Cfg(Cfg)
  ) u_peaks (
    .clk          (clk),
    .rst_n        (rst_n),
    .queue_depth  (inputs.queue_depth),
    .shared_use   (inputs.shared_use),
    .headroom_use (inputs.headroom_use),
    .clear_valid  (inputs.clear_valid),
    .clear_port   (inputs.clear_port),
    .clear_kind   (inputs.clear_kind),
    .clear_index  (inputs.clear_index),
    .queue_peak   (outputs.queue_peak),
    .shared_peak  (outputs.shared_peak),
    .headroom_peak(outputs.headroom_peak)
  );

endmodule
