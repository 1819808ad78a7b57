// Release crossbar with the sizes and release type of the large build

module krn_syn_rel_xbar
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    localparam int unsigned NumSources = 2 * Cfg.num_ports,
    localparam int unsigned RelBits = krn_row_bits(Cfg) + $clog2(Cfg.num_banks) +
        krn_port_bits(Cfg) + 3 + $clog2(Cfg.num_ports + 1) + 1 + QueueBits
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   enable,
    input  logic [Cfg.num_ports-1:0]               urgent,
    input  logic [   NumSources-1:0][1:0]          rel_valid,
    input  logic [   NumSources-1:0][1:0][RelBits-1:0] rel,
    output logic [   NumSources-1:0]               rel_ready,
    output logic [Cfg.num_banks-1:0]               bank_valid,
    output logic [Cfg.num_banks-1:0][RelBits-1:0]  bank_rel
);

  `include "krn_params.svh"
  `include "krn_types.svh"

  if ($bits(rel_t) != RelBits) begin : g_bad_width
    $error("krn_syn_rel_xbar: the release type has %0d bits, not %0d", $bits(rel_t), RelBits);
  end

  krn_rel_xbar #(
      .NumSources(NumSources),
      .NumBanks  (NumBanks),
      .QueueDepth(8),
      .rel_t     (rel_t)
  ) u_xbar (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .urgent    (urgent),
      .rel_valid (rel_valid),
      .rel       (rel),
      .rel_ready (rel_ready),
      .bank_valid(bank_valid),
      .bank_rel  (bank_rel)
  );

endmodule
