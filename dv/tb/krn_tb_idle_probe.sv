// Idle-cycle probes of the egress path

// The counts are a measurement for the throughput tests and check nothing.
module krn_tb_idle_probe #(
    parameter krn_pkg::krn_cfg_t Cfg = krn_pkg::KrnCfgBuild
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic [Cfg.num_ports-1:0][krn_pkg::NumQueues-1:0]       nonempty,
    input logic [Cfg.num_ports-1:0]                               pop_valid,
    input logic [Cfg.num_ports-1:0]                               pop_rsp_valid,
    input logic [Cfg.num_ports-1:0][$clog2(Cfg.window_frames+1)-1:0] window_free,
    input logic [Cfg.num_ports-1:0]                               rd_frame_valid,
    input logic [Cfg.num_ports-1:0]                               beat_valid
);
  always @(posedge clk) begin
    for (int p = 0; p < Cfg.num_ports; p++) begin
      // count pops asked and answered from reset
      if (!rst_n) begin
        krn_tb_pkg::idle_probe[p].pops = 0;
        krn_tb_pkg::idle_probe[p].landed = 0;
      end else begin
        if (pop_valid[p]) krn_tb_pkg::idle_probe[p].pops++;
        if (pop_rsp_valid[p]) krn_tb_pkg::idle_probe[p].landed++;
      end

      // copy the levels
      krn_tb_pkg::idle_probe[p].queued = |nonempty[p];
      krn_tb_pkg::idle_probe[p].window_full = window_free[p] == '0;
      krn_tb_pkg::idle_probe[p].read_waiting = rd_frame_valid[p];
      krn_tb_pkg::idle_probe[p].beat_waiting = beat_valid[p];
    end
  end
endmodule
