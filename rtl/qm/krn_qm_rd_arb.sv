// Queue manager pool read arbiter

module krn_qm_rd_arb
  import krn_pkg::*;
#(
    parameter  int unsigned NumReq = 16,
    localparam int unsigned IdBits = krn_clog2(NumReq)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [NumReq-1:0] req,
    output logic              valid,
    output logic [NumReq-1:0] grant,
    output logic [IdBits-1:0] winner
);

  logic [IdBits-1:0] last;

  // Take the first request after the last winner
  always_comb begin
    logic [IdBits-1:0] cand;
    valid  = 1'b0;
    winner = '0;
    for (int unsigned offset = 1; offset <= NumReq; offset++) begin
      cand = IdBits'((32'(last) + offset) % NumReq);
      if (!valid && req[cand]) begin
        valid  = 1'b1;
        winner = cand;
      end
    end
  end

  always_comb begin
    grant = '0;
    grant[winner] = valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last <= IdBits'(NumReq - 1);
    end else if (valid) begin
      last <= winner;
    end
  end

`ifndef SYNTHESIS
  // Checks
  property p_grant_onehot;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        grant
    );
  endproperty
  property p_grant_requested;
    @(posedge clk) disable iff (!rst_n) (grant & ~req) == '0;
  endproperty
  a_grant_onehot :
  assert property (p_grant_onehot);
  a_grant_requested :
  assert property (p_grant_requested);

  // Count the cycles each requester has waited
  logic [NumReq-1:0][IdBits:0] waited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= '0;
    end else begin
      for (int unsigned r = 0; r < NumReq; r++) begin
        waited[r] <= (req[r] && !grant[r]) ? waited[r] + 1'b1 : '0;
      end
    end
  end

  // The rotation passes a held request at most once per other requester
  for (genvar r = 0; r < NumReq; r++) begin : g_wait
    property p_wait_bounded;
      @(posedge clk) disable iff (!rst_n) (req[r] && waited[r] == (IdBits + 1)'(NumReq - 1)) |-> grant[r];
    endproperty
    a_wait_bounded :
    assert property (p_wait_bounded);
  end
`endif

endmodule
