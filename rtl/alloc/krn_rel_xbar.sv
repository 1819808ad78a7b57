// Release crossbar

module krn_rel_xbar #(
    parameter int unsigned NumSources = 32,
    parameter int unsigned NumIngress = NumSources / 2,
    parameter int unsigned NumBanks = 32,
    parameter int unsigned QueueDepth = 8,
    parameter type rel_t = logic,
    localparam int unsigned NumReq = 2 * NumSources,
    localparam int unsigned IngressReq = 2 * NumIngress,
    localparam int unsigned BankBits = (NumBanks <= 1) ? 1 : $clog2(NumBanks)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       enable,
    // sources
    input  logic [NumIngress-1:0]      urgent,
    input  logic [NumSources-1:0][1:0] rel_valid,
    input  rel_t [NumSources-1:0][1:0] rel,
    output logic [NumSources-1:0]      rel_ready,
    // one release per bank
    output logic [  NumBanks-1:0]      bank_valid,
    output rel_t [  NumBanks-1:0]      bank_rel
);

  logic [NumSources-1:0][       1:0] pick_valid;
  rel_t [NumSources-1:0][       1:0] pick_rel;
  logic [NumSources-1:0][       1:0] pick_grant;
  logic [  NumBanks-1:0][NumReq-1:0] bank_req;
  logic [  NumBanks-1:0][NumReq-1:0] bank_gnt;
  logic [  NumBanks-1:0][NumReq-1:0] ingress_req;
  logic [  NumBanks-1:0][NumReq-1:0] egress_req;
  logic [  NumBanks-1:0][NumReq-1:0] ingress_pick;
  logic [  NumBanks-1:0][NumReq-1:0] egress_pick;
  logic [  NumBanks-1:0]             serve_ingress;
  logic [  NumBanks-1:0][NumReq-1:0] above_ingress;
  logic [  NumBanks-1:0][NumReq-1:0] above_egress;
  logic [  NumBanks-1:0][       1:0] ingress_run;
  logic [NumIngress-1:0]                 urgent_held;
  logic [  NumBanks-1:0][NumIngress-1:0] urgent_req;
  logic [  NumBanks-1:0][NumIngress-1:0] urgent_pick;
  logic [  NumBanks-1:0][NumIngress-1:0] above_urgent;
  logic [  NumBanks-1:0][    NumReq-1:0] urgent_gnt;
  logic [  NumBanks-1:0]                 serve_urgent;

  localparam logic [1:0] IngressRunMax = 2'd3;

  function automatic logic [NumReq-1:0] ingress_lines();
    for (int unsigned line = 0; line < NumReq; line++) begin
      ingress_lines[line] = (line < IngressReq);
    end
  endfunction

  localparam logic [NumReq-1:0] IngressLines = ingress_lines();

  for (genvar source = 0; source < NumSources; source++) begin : g_source
    krn_rel_queue #(
        .rel_t(rel_t),
        .Depth(QueueDepth)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .enable    (enable),
        .in_valid  (rel_valid[source]),
        .in_rel    (rel[source]),
        .in_ready  (rel_ready[source]),
        .pick_valid(pick_valid[source]),
        .pick_rel  (pick_rel[source]),
        .pick_grant(pick_grant[source])
    );
  end

  // Register the urgent flags, which come from the ingress writers in another unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_held <= '0;
    end else begin
      urgent_held <= urgent;
    end
  end

  // sort picks by bank
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned source = 0; source < NumSources; source++) begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          bank_req[bank][2*source+lane] = pick_valid[source][lane] &&
              (pick_rel[source][lane].addr.bank == BankBits'(bank));
        end
      end
    end
  end

  // Grant one per bank, urgent discards first, then ingress discards
  // Urgent sources take turns per source, not per lane, so a source whose two lanes ask the
  // bank in turn cannot take two grants of a round. Other ingress sources win three of every
  // four cycles in which egress releases also wait. A late discard fills the ingress port's
  // record store and then its receive FIFO, which loses frames, while a late egress release
  // only delays the port's next frame.
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      logic [NumReq-1:0] upper;
      logic [NumReq-1:0] chosen;
      logic [NumIngress-1:0] upper_source;
      logic [NumIngress-1:0] chosen_source;
      ingress_req[bank] = bank_req[bank] & IngressLines;
      egress_req[bank] = bank_req[bank] & ~IngressLines;

      for (int unsigned source = 0; source < NumIngress; source++) begin
        urgent_req[bank][source] = urgent_held[source] &&
            (bank_req[bank][2*source] || bank_req[bank][2*source+1]);
      end
      upper_source = urgent_req[bank] & above_urgent[bank];
      chosen_source = (upper_source != '0) ? upper_source : urgent_req[bank];
      urgent_pick[bank] = chosen_source & (~chosen_source + 1'b1);
      urgent_gnt[bank] = '0;
      for (int unsigned source = 0; source < NumIngress; source++) begin
        urgent_gnt[bank][2*source] = urgent_pick[bank][source] && bank_req[bank][2*source];
        urgent_gnt[bank][2*source+1] = urgent_pick[bank][source] && !bank_req[bank][2*source];
      end
      serve_urgent[bank] = (urgent_req[bank] != '0);

      upper = ingress_req[bank] & above_ingress[bank];
      chosen = (upper != '0) ? upper : ingress_req[bank];
      ingress_pick[bank] = chosen & (~chosen + 1'b1);

      upper = egress_req[bank] & above_egress[bank];
      chosen = (upper != '0) ? upper : egress_req[bank];
      egress_pick[bank] = chosen & (~chosen + 1'b1);

      serve_ingress[bank] = (ingress_req[bank] != '0) &&
          ((egress_req[bank] == '0) || (ingress_run[bank] != IngressRunMax));
      if (serve_urgent[bank]) begin
        bank_gnt[bank] = urgent_gnt[bank];
      end else if (serve_ingress[bank]) begin
        bank_gnt[bank] = ingress_pick[bank];
      end else begin
        bank_gnt[bank] = egress_pick[bank];
      end
    end
  end

  // Move round robins, count ingress wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_urgent  <= '0;
      above_ingress <= '0;
      above_egress  <= '0;
      ingress_run   <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (serve_urgent[bank]) begin
          above_urgent[bank] <= ~(urgent_pick[bank] | (urgent_pick[bank] - 1'b1));
        end else if (serve_ingress[bank]) begin
          above_ingress[bank] <= ~(ingress_pick[bank] | (ingress_pick[bank] - 1'b1));
        end else if (egress_req[bank] != '0) begin
          above_egress[bank] <= ~(egress_pick[bank] | (egress_pick[bank] - 1'b1));
        end
        if (egress_req[bank] == '0) begin
          ingress_run[bank] <= '0;
        end else if (serve_ingress[bank] && !serve_urgent[bank]) begin
          ingress_run[bank] <= ingress_run[bank] + 1'b1;
        end else if (!serve_urgent[bank]) begin
          ingress_run[bank] <= '0;
        end
      end
    end
  end

  // return grants and forward the winners
  always_comb begin
    pick_grant = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      bank_valid[bank] = (bank_gnt[bank] != '0);
      bank_rel[bank]   = '0;
      for (int unsigned source = 0; source < NumSources; source++) begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          if (bank_gnt[bank][2*source+lane]) begin
            pick_grant[source][lane] = 1'b1;
            bank_rel[bank] = bank_rel[bank] | pick_rel[source][lane];
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // checks
  logic [NumBanks-1:0] gnt_not_onehot;
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      gnt_not_onehot[bank] = !$onehot0(bank_gnt[bank]) ||
          ((bank_gnt[bank] & ~bank_req[bank]) != '0);
    end
  end

  // two lanes of a source never ask one bank
  logic [NumBanks-1:0] lanes_share_bank;
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      lanes_share_bank[bank] = 1'b0;
      for (int unsigned source = 0; source < NumSources; source++) begin
        if (bank_req[bank][2*source] && bank_req[bank][2*source+1]) begin
          lanes_share_bank[bank] = 1'b1;
        end
      end
    end
  end

  property p_lanes_differ;
    @(posedge clk) disable iff (!rst_n) lanes_share_bank == '0;
  endproperty
  a_lanes_differ :
  assert property (p_lanes_differ);

  property p_one_grant_per_bank;
    @(posedge clk) disable iff (!rst_n) gnt_not_onehot == '0;
  endproperty
  a_one_grant_per_bank :
  assert property (p_one_grant_per_bank);

  initial begin
    assert (NumIngress <= NumSources)
    else $fatal(1, "krn_rel_xbar has more ingress sources than sources");
  end
`endif

endmodule
