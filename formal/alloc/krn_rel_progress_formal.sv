// Release crossbar progress harness

module krn_rel_progress_formal
  import krn_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [1:0]           rel_urgent,
    input logic [3:0][1:0]      rel_pick,
    input logic [3:0][1:0][1:0] rel_bank
);

  localparam krn_cfg_t Cfg = '{
      num_ports: 2,
      port_data_bits: 8,
      cell_bytes: 1,
      num_cells: 16,
      num_banks: 4,
      bank_rows: 4,
      descs_per_port: 16,
      uc_queues: 8,
      mc_queues: 4,
      cnp_queues: 1,
      num_prios: 8,
      lossless_groups: 4,
      max_frame_bytes: 64,
      stamp_bits: 8,
      window_frames: 4,
      prefetch_cells: 4,
      gate_cells: 2,
      counter_bits: 8,
      bank_read_latency: 2
  };

  `include "krn_params.svh"
  `include "krn_types.svh"

  localparam int unsigned NumSources = 2 * NumPorts;

  // An ingress release can wait for each lane of the other ingress source and one egress turn.
  // Egress releases get every fourth cycle in which both kinds wait, and each lane of the other
  // egress source can take one of those turns ahead of the oldest. These limits hold only while
  // no source is urgent. An urgent source waits only for the other urgent sources.
  localparam int unsigned IngressLimit = 2 * NumPorts;
  localparam int unsigned EgressLimit = 4 * (2 * NumPorts - 1);
  localparam int unsigned UrgentLimit = NumPorts - 1;
  localparam int unsigned WaitBits = $clog2(EgressLimit + 1);

  logic [NumSources-1:0][1:0] rel_valid;
  rel_t [NumSources-1:0][1:0] rel;
  logic [NumSources-1:0]      rel_ready;
  logic [  NumBanks-1:0]      bank_valid;
  rel_t [  NumBanks-1:0]      bank_rel;

  krn_rel_xbar #(
      .NumSources(NumSources),
      .NumBanks  (NumBanks),
      .QueueDepth(8),
      .rel_t     (rel_t)
  ) u_xbar (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (1'b1),
      .urgent    (rel_urgent),
      .rel_valid (rel_valid),
      .rel       (rel),
      .rel_ready (rel_ready),
      .bank_valid(bank_valid),
      .bank_rel  (bank_rel)
  );

`ifdef FORMAL
  // Reset in the first cycle only
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb assume (rst_n == !first);
`endif

  // Offer releases to any bank from every source
  always_comb begin
    for (int unsigned source = 0; source < NumSources; source++) begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        rel_valid[source][lane]     = rel_pick[source][lane];
        rel[source][lane]           = '0;
        rel[source][lane].addr.bank = BankBits'(rel_bank[source][lane]);
        rel[source][lane].iport     = PortBits'(source % NumPorts);
        rel[source][lane].copies    = CopyBits'(1);
      end
    end
  end

  // Count the cycles the oldest release of each source waits for its bank
  logic [NumSources-1:0][WaitBits-1:0] waited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= '0;
    end else begin
      for (int unsigned source = 0; source < NumSources; source++) begin
        if (u_xbar.pick_valid[source][0] && !u_xbar.pick_grant[source][0]) begin
          waited[source] <= waited[source] + 1'b1;
        end else begin
          waited[source] <= '0;
        end
      end
    end
  end

  // Count the cycles the oldest release of each urgent source waits
  logic [NumPorts-1:0][WaitBits-1:0] urgent_waited;
  logic                              urgent_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_waited <= '0;
      urgent_seen   <= 1'b0;
    end else begin
      for (int unsigned source = 0; source < NumPorts; source++) begin
        if (u_xbar.urgent_held[source] && u_xbar.pick_valid[source][0] &&
            !u_xbar.pick_grant[source][0]) begin
          urgent_waited[source] <= urgent_waited[source] + 1'b1;
        end else begin
          urgent_waited[source] <= '0;
        end
      end
      if (u_xbar.urgent_held != '0) begin
        urgent_seen <= 1'b1;
      end
    end
  end

  // Properties
  logic oldest_served;
  logic urgent_served;

  always_comb begin
    oldest_served = 1'b1;
    for (int unsigned source = 0; source < NumSources; source++) begin
      if (waited[source] >= WaitBits'((source < NumPorts) ? IngressLimit : EgressLimit)) begin
        oldest_served = 1'b0;
      end
    end
  end

  always_comb begin
    urgent_served = 1'b1;
    for (int unsigned source = 0; source < NumPorts; source++) begin
      if (urgent_waited[source] > WaitBits'(UrgentLimit)) begin
        urgent_served = 1'b0;
      end
    end
  end

  a_oldest_served :
  assert property (@(posedge clk) !rst_n || urgent_seen || oldest_served);
  a_urgent_served :
  assert property (@(posedge clk) !rst_n || urgent_served);

endmodule
