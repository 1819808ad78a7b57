// Counter set of the selected build's CSR block, every port behind a flop

module krn_pnr_csr_counters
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
  `include "krn_types.svh"

  localparam int unsigned SlotBits = $clog2(NumCountSlots);

  typedef struct packed {
    krn_ingress_evt_t [NumPorts-1:0] ingress_evt;
    krn_adm_evt_t [NumPorts-1:0]     adm_evt;
    krn_pfc_evt_t [NumPorts-1:0]     pfc_evt;
    krn_egress_evt_t [NumPorts-1:0]  egress_evt;
    adm_qevt_t [NumPorts-1:0]        adm_qevt;
    krn_wd_evt_t [NumPorts-1:0]      wd_evt;
    logic                            read_req;
    logic [PortBits-1:0]             read_port;
    logic [SlotBits-1:0]             read_slot;
  } inputs_t;

  typedef struct packed {
    logic                   ready;
    logic                   read_valid;
    logic [CounterBits-1:0] read_count;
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

  krn_csr_counters #(
    .Cfg       (Cfg),
    .adm_qevt_t(adm_qevt_t)
  ) u_counters (
    .clk        (clk),
    .rst_n      (rst_n),
    .ingress_evt(inputs.ingress_evt),
    .adm_evt    (inputs.adm_evt),
    .pfc_evt    (inputs.pfc_evt),
    .egress_evt (inputs.egress_evt),
    .adm_qevt   (inputs.adm_qevt),
    .wd_evt     (inputs.wd_evt),
    .ready      (outputs.ready),
    .read_req   (inputs.read_req),
    .read_port  (inputs.read_port),
    .read_slot  (inputs.read_slot),
    .read_valid (outputs.read_valid),
    .read_count (outputs.read_count)
  );

endmodule
