// Round-robin arbiter with payload

module krn_rr_arb #(
  parameter type data_t = logic,
  parameter int unsigned NumReq = 4,
  localparam int unsigned IdxBits = (NumReq <= 1) ? 1 : $clog2(NumReq)
) (
  input  logic                clk,
  input  logic                rst_n,
  input  logic [NumReq-1:0]   req,
  input  data_t               req_data [NumReq],
  output logic [NumReq-1:0]   grant,
  output logic                out_valid,
  input  logic                out_ready,
  output data_t               out_data,
  output logic [IdxBits-1:0]  out_idx
);

  logic [IdxBits-1:0] last;
  logic               found;

  // pick the first request after the last winner
  always_comb begin
    found   = 1'b0;
    out_idx = '0;
    for (int unsigned offset = 1; offset <= NumReq; offset++) begin
      logic [IdxBits:0] cand;
      cand = (IdxBits + 1)'(last) + (IdxBits + 1)'(offset);
      if (cand >= (IdxBits + 1)'(NumReq)) begin
        cand = cand - (IdxBits + 1)'(NumReq);
      end
      if (!found && req[cand[IdxBits-1:0]]) begin
        found   = 1'b1;
        out_idx = cand[IdxBits-1:0];
      end
    end
  end

  assign out_valid = found;
  assign out_data  = req_data[out_idx];

  always_comb begin
    grant = '0;
    if (found && out_ready) begin
      grant[out_idx] = 1'b1;
    end
  end

  // move the pointer on acceptance
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last <= IdxBits'(NumReq - 1);
    end else if (found && out_ready) begin
      last <= out_idx;
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_grant_onehot;
    @(posedge clk) disable iff (!rst_n) $onehot0(grant);
  endproperty
  property p_grant_requested;
    @(posedge clk) disable iff (!rst_n) (grant & ~req) == '0;
  endproperty
  a_grant_onehot: assert property (p_grant_onehot);
  a_grant_requested: assert property (p_grant_requested);
`endif

endmodule
