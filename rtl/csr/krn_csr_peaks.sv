// Watermarks

module krn_csr_peaks
  import krn_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgLarge
) (
  input  logic                                                       clk,
  input  logic                                                       rst_n,
  // live use
  input  logic [Cfg.num_ports-1:0][NumQueues-1:0][ThreshBits-1:0]   queue_depth,
  input  logic [Cfg.num_ports-1:0][NumGroups-1:0][ThreshBits-1:0]   shared_use,
  input  logic [Cfg.num_ports-1:0][NumLossless-1:0][ThreshBits-1:0] headroom_use,
  // watermark clears
  input  logic                                                       clear_valid,
  input  logic [krn_port_bits(Cfg)-1:0]                              clear_port,
  input  logic [1:0]                                                 clear_kind,
  input  logic [QueueBits-1:0]                                       clear_index,
  // peaks
  output logic [Cfg.num_ports-1:0][NumQueues-1:0][ThreshBits-1:0]   queue_peak,
  output logic [Cfg.num_ports-1:0][NumGroups-1:0][ThreshBits-1:0]   shared_peak,
  output logic [Cfg.num_ports-1:0][NumLossless-1:0][ThreshBits-1:0] headroom_peak
);

  `include "krn_params.svh"

  // watermark kinds
  localparam logic [1:0] PeakQueue = 2'd0;
  localparam logic [1:0] PeakShared = 2'd1;
  localparam logic [1:0] PeakHeadroom = 2'd2;

  // track peaks, a write restarts one from the live value
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_peak    <= '0;
      shared_peak   <= '0;
      headroom_peak <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned queue_index = 0; queue_index < NumQueues; queue_index++) begin
          if (clear_valid && clear_kind == PeakQueue && int'(clear_port) == port
              && int'(clear_index) == queue_index) begin
            queue_peak[port][queue_index] <= queue_depth[port][queue_index];
          end else if (queue_depth[port][queue_index] > queue_peak[port][queue_index]) begin
            queue_peak[port][queue_index] <= queue_depth[port][queue_index];
          end
        end
        for (int unsigned group = 0; group < NumGroups; group++) begin
          if (clear_valid && clear_kind == PeakShared && int'(clear_port) == port
              && int'(clear_index) == group) begin
            shared_peak[port][group] <= shared_use[port][group];
          end else if (shared_use[port][group] > shared_peak[port][group]) begin
            shared_peak[port][group] <= shared_use[port][group];
          end
        end
        for (int unsigned group = 0; group < NumLossless; group++) begin
          if (clear_valid && clear_kind == PeakHeadroom && int'(clear_port) == port
              && int'(clear_index) == group) begin
            headroom_peak[port][group] <= headroom_use[port][group];
          end else if (headroom_use[port][group] > headroom_peak[port][group]) begin
            headroom_peak[port][group] <= headroom_use[port][group];
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // checks
  for (genvar port = 0; port < NumPorts; port++) begin : g_check
    for (genvar group = 0; group < NumLossless; group++) begin : g_group
      a_headroom_peak: assert property (@(posedge clk) disable iff (!rst_n)
        $past(clear_valid) || (headroom_peak[port][group] >= $past(headroom_use[port][group])));
    end
  end
`endif

endmodule
