// Port settings of the selected build's CSR block, every port behind a flop

module krn_pnr_csr_settings
  import krn_pkg::*;
  import krn_csr_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic load_in,
  output logic load_out
);

  localparam krn_cfg_t Cfg = KrnCfgBuild;

  `include "krn_params.svh"

  typedef struct packed {
    logic                merge_valid;
    logic [PortBits-1:0] merge_port;
    setting_word_t       merge_word;
    logic                write_valid;
    logic [PortBits-1:0] write_port;
    setting_word_t       write_word;
    logic [31:0]         write_data;
    logic [31:0]         write_mask;
    logic                commit;
    logic                read_valid;
    logic [PortBits-1:0] read_port;
    setting_word_t       read_word;
  } inputs_t;

  typedef struct packed {
    logic                           ready;
    logic                           busy;
    logic                           apply;
    logic                           read_grant;
    logic [31:0]                    read_data;
    krn_port_cfg_t [NumPorts-1:0]   port_cfg;
    logic [QueueBits-1:0]           wred_queue;
    krn_wred_curve_t [NumPorts-1:0] wred_curve;
    logic                           seed_load;
    logic [NumPorts-1:0][31:0]      seed;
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

  krn_csr_settings #(
    .Cfg(Cfg)
  ) u_settings (
    .clk        (clk),
    .rst_n      (rst_n),
    .merge_valid(inputs.merge_valid),
    .merge_port (inputs.merge_port),
    .merge_word (inputs.merge_word),
    .write_valid(inputs.write_valid),
    .write_port (inputs.write_port),
    .write_word (inputs.write_word),
    .write_data (inputs.write_data),
    .write_mask (inputs.write_mask),
    .commit     (inputs.commit),
    .ready      (outputs.ready),
    .busy       (outputs.busy),
    .apply      (outputs.apply),
    .read_valid (inputs.read_valid),
    .read_port  (inputs.read_port),
    .read_word  (inputs.read_word),
    .read_grant (outputs.read_grant),
    .read_data  (outputs.read_data),
    .port_cfg   (outputs.port_cfg),
    .wred_queue (outputs.wred_queue),
    .wred_curve (outputs.wred_curve),
    .seed_load  (outputs.seed_load),
    .seed       (outputs.seed)
  );

endmodule
