// Release crossbar, sources to bank release units

module krn_rel_xbar #(
    parameter int unsigned NumSources = 32,
    parameter int unsigned NumBanks = 32,
    parameter int unsigned QueueDepth = 8,
    parameter type rel_t = logic,
    localparam int unsigned NumReq = 2 * NumSources,
    localparam int unsigned BankBits = (NumBanks <= 1) ? 1 : $clog2(NumBanks)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       enable,
    // sources
    input  logic [NumSources-1:0][1:0] rel_valid,
    input  rel_t [NumSources-1:0][1:0] rel,
    output logic [NumSources-1:0]      rel_ready,
    // one release per bank
    output logic [  NumBanks-1:0]      bank_valid,
    output rel_t [  NumBanks-1:0]      bank_rel
);

  logic [NumSources-1:0][1:0] pick_valid;
  rel_t [NumSources-1:0][1:0] pick_rel;
  logic [NumSources-1:0][1:0] pick_grant;
  logic [NumBanks-1:0][NumReq-1:0] bank_req;
  logic [NumBanks-1:0][NumReq-1:0] bank_gnt;
  logic [NumBanks-1:0][NumReq-1:0] above_last;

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

  // grant one per bank in round robin
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      logic [NumReq-1:0] upper;
      logic [NumReq-1:0] chosen;
      upper = bank_req[bank] & above_last[bank];
      chosen = (upper != '0) ? upper : bank_req[bank];
      bank_gnt[bank] = chosen & (~chosen + 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_last <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (bank_gnt[bank] != '0) begin
          above_last[bank] <= ~(bank_gnt[bank] | (bank_gnt[bank] - 1'b1));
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
  property p_one_grant_per_bank;
    @(posedge clk) disable iff (!rst_n) gnt_not_onehot == '0;
  endproperty
  a_one_grant_per_bank :
  assert property (p_one_grant_per_bank);
`endif

endmodule
