// Event counters and watermarks

module krn_csr_counters
  import krn_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgLarge
) (
  input  logic                                                       clk,
  input  logic                                                       rst_n,
  // counter events
  input  krn_ingress_evt_t [Cfg.num_ports-1:0]                       ingress_evt,
  input  krn_adm_evt_t [Cfg.num_ports-1:0]                           adm_evt,
  input  krn_pfc_evt_t [Cfg.num_ports-1:0]                           pfc_evt,
  input  krn_egress_evt_t [Cfg.num_ports-1:0]                        egress_evt,
  // telemetry
  input  logic [Cfg.num_ports-1:0][NumQueues-1:0][ThreshBits-1:0]   queue_depth,
  input  logic [Cfg.num_ports-1:0][NumGroups-1:0][ThreshBits-1:0]   shared_use,
  input  logic [Cfg.num_ports-1:0][NumLossless-1:0][ThreshBits-1:0] headroom_use,
  // watermark clears
  input  logic                                                       clear_valid,
  input  logic [krn_port_bits(Cfg)-1:0]                              clear_port,
  input  logic [1:0]                                                 clear_kind,
  input  logic [QueueBits-1:0]                                       clear_index,
  // read port
  input  logic [krn_port_bits(Cfg)-1:0]                              read_port,
  input  logic [5:0]                                                 read_counter,
  output logic [Cfg.counter_bits-1:0]                                read_count,
  output logic [Cfg.num_ports-1:0][NumQueues-1:0][ThreshBits-1:0]   queue_peak,
  output logic [Cfg.num_ports-1:0][NumGroups-1:0][ThreshBits-1:0]   shared_peak,
  output logic [Cfg.num_ports-1:0][NumLossless-1:0][ThreshBits-1:0] headroom_peak
);

  `include "krn_params.svh"

  localparam int unsigned NumCounters = 48;

  // watermark kinds
  localparam logic [1:0] PeakQueue = 2'd0;
  localparam logic [1:0] PeakShared = 2'd1;
  localparam logic [1:0] PeakHeadroom = 2'd2;

  logic [NumPorts-1:0][NumCounters-1:0] increment;
  logic [CounterBits-1:0]               count [NumPorts][NumCounters];

  // map events to counter slots
  always_comb begin
    increment = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      increment[port][0]  = ingress_evt[port].rx_frame;
      increment[port][1]  = ingress_evt[port].disc_bad;
      increment[port][2]  = ingress_evt[port].disc_oversize;
      increment[port][3]  = ingress_evt[port].disc_runt;
      increment[port][4]  = ingress_evt[port].disc_empty;
      increment[port][5]  = ingress_evt[port].disc_alloc;
      increment[port][6]  = ingress_evt[port].ctrl_frame;
      increment[port][7]  = adm_evt[port].admit;
      increment[port][8]  = adm_evt[port].drop_shared;
      increment[port][9]  = adm_evt[port].drop_queue;
      increment[port][10] = adm_evt[port].drop_desc;
      increment[port][11] = adm_evt[port].drop_wred;
      increment[port][12] = adm_evt[port].drop_repl;
      increment[port][13] = adm_evt[port].drop_pfc;
      increment[port][14] = adm_evt[port].ecn_mark;
      increment[port][15] = pfc_evt[port].pause_rx;
      increment[port][16] = pfc_evt[port].ctrl_drop;
      increment[port][17] = egress_evt[port].tx_frame;
      increment[port][18] = egress_evt[port].underrun;
      increment[port][19] = egress_evt[port].returned;
      increment[port][20] = egress_evt[port].wd_drop;
      for (int unsigned prio = 0; prio < NumPrios; prio++) begin
        increment[port][32+prio] = pfc_evt[port].pfc_tx[prio];
        increment[port][40+prio] = pfc_evt[port].pfc_rx[prio];
      end
    end
  end

  // count events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned slot = 0; slot < NumCounters; slot++) begin
          count[port][slot] <= '0;
        end
      end
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned slot = 0; slot < NumCounters; slot++) begin
          if (increment[port][slot]) begin
            count[port][slot] <= count[port][slot] + 1'b1;
          end
        end
      end
    end
  end

  assign read_count = count[read_port][read_counter];

  // track peaks, a write clears one to the live value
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
