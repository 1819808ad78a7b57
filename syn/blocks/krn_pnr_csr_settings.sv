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
    logic                write_valid;
    logic [PortBits-1:0] write_port;
    logic [WordBits-1:0] write_word;
    logic [31:0]         write_data;
    logic [31:0]         write_mask;
    logic                commit;
    logic [WordBits-1:0] read_word;
  } inputs_t;

  typedef struct packed {
    logic [NumPorts-1:0][31:0]    read_value;
    krn_port_cfg_t [NumPorts-1:0] port_cfg;
  } outputs_t;

  inputs_t  inputs;
  outputs_t outputs;
  outputs_t captured;

  // shift the inputs in from one pin
  always_ff @(posedge clk) begin
    inputs <= {inputs[$bits(inputs_t)-2:0], load_in};
  end

  krn_csr_settings #(
    .Cfg(Cfg)
  ) u_settings (
    .clk        (clk),
    .rst_n      (rst_n),
    .write_valid(inputs.write_valid),
    .write_port (inputs.write_port),
    .write_word (inputs.write_word),
    .write_data (inputs.write_data),
    .write_mask (inputs.write_mask),
    .commit     (inputs.commit),
    .read_word  (inputs.read_word),
    .read_value (outputs.read_value),
    .port_cfg   (outputs.port_cfg)
  );

  // capture the outputs while load_in is high, and shift them out to one pin otherwise
  always_ff @(posedge clk) begin
    captured <= load_in ? outputs : outputs_t'(captured >> 1);
    load_out <= captured[0];
  end

endmodule
