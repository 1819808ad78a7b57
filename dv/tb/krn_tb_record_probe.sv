// Record store and release probes

// The figures are a measurement for the release tests and check nothing.
// They are copied into krn_tb_pkg::record_probe and krn_tb_pkg::bank_probe each clock.
module krn_tb_record_probe #(
    parameter krn_pkg::krn_cfg_t Cfg = krn_pkg::KrnCfgBuild
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [Cfg.num_ports-1:0][8:0] level,
    input logic [Cfg.num_ports-1:0]  full,
    input logic [Cfg.num_banks-1:0]  write,
    input logic [Cfg.num_banks-1:0]  discard,
    input logic [Cfg.num_banks-1:0]  granted,
    input logic [Cfg.num_banks-1:0]  ingress_held,
    input logic [Cfg.num_banks-1:0][7:0] ingress_waiting
);
  always @(posedge clk) begin
    // clear on reset and on request
    if (!rst_n || krn_tb_pkg::probe_clear) begin
      foreach (krn_tb_pkg::record_probe[p]) krn_tb_pkg::record_probe[p] = '{default: 0};
      foreach (krn_tb_pkg::bank_probe[b]) krn_tb_pkg::bank_probe[b] = '{default: 0};
      krn_tb_pkg::probe_clear = 0;
    end else begin
      // keep the peak record level and count the full cycles
      for (int p = 0; p < Cfg.num_ports; p++) begin
        if (int'(level[p]) > krn_tb_pkg::record_probe[p].peak)
          krn_tb_pkg::record_probe[p].peak = int'(level[p]);
        if (full[p]) krn_tb_pkg::record_probe[p].full_cycles++;
      end

      // count writes, discard releases, other releases and held discards per bank
      for (int b = 0; b < Cfg.num_banks; b++) begin
        if (write[b]) krn_tb_pkg::bank_probe[b].writes++;
        if (granted[b] && discard[b]) krn_tb_pkg::bank_probe[b].discards++;
        if (granted[b] && !discard[b]) krn_tb_pkg::bank_probe[b].releases++;
        if (ingress_held[b]) krn_tb_pkg::bank_probe[b].held++;
        if (int'(ingress_waiting[b]) > krn_tb_pkg::bank_probe[b].most_waiting)
          krn_tb_pkg::bank_probe[b].most_waiting = int'(ingress_waiting[b]);
      end
    end
  end
endmodule
