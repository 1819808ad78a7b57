// Queue manager oldest-stamp pick

module krn_qm_pick
  import krn_pkg::*;
#(
    parameter int unsigned NumCand = 16,
    parameter int unsigned StampBits = 24,
    localparam int unsigned IdBits = krn_clog2(NumCand)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [NumCand-1:0]                cand_valid,
    input  logic [NumCand-1:0][StampBits-1:0] cand_stamp,
    input  logic                              take,
    output logic                              found,
    output logic [ IdBits-1:0]                winner
);

  localparam int unsigned Leaves = 1 << IdBits;
  localparam int unsigned Nodes = 2 * Leaves - 1;

  typedef struct packed {
    logic                 valid;
    logic [StampBits-1:0] stamp;
    logic [IdBits-1:0]    rank;
    logic [IdBits-1:0]    id;
  } node_t;

  node_t [ Nodes-1:0] node;
  logic  [IdBits-1:0] last;

  // Wrap-aware age compare, then round-robin rank on a tie
  function automatic logic better(logic a_valid, logic [StampBits-1:0] a_stamp,
                                  logic [IdBits-1:0] a_rank, logic b_valid,
                                  logic [StampBits-1:0] b_stamp, logic [IdBits-1:0] b_rank);
    logic [StampBits-1:0] diff;
    diff = a_stamp - b_stamp;
    if (!b_valid) begin
      return a_valid;
    end
    if (!a_valid) begin
      return 1'b0;
    end
    if (diff == '0) begin
      return a_rank < b_rank;
    end
    return diff[StampBits-1];
  endfunction

  // Build the tournament tree
  always_comb begin
    node = '0;
    for (int unsigned i = 0; i < Leaves; i++) begin
      if (i < NumCand) begin
        node[Leaves-1+i].valid = cand_valid[i];
        node[Leaves-1+i].stamp = cand_stamp[i];
        node[Leaves-1+i].rank  = IdBits'(i) - last - 1'b1;
        node[Leaves-1+i].id    = IdBits'(i);
      end
    end
    for (int n = int'(Leaves) - 2; n >= 0; n--) begin
      node[n] = better(
        node[2*n+2].valid,
        node[2*n+2].stamp,
        node[2*n+2].rank,
        node[2*n+1].valid,
        node[2*n+1].stamp,
        node[2*n+1].rank
      ) ? node[2*n+2] : node[2*n+1];
    end
  end

  assign found  = node[0].valid;
  assign winner = node[0].id;

  // Move the tie pointer to each winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last <= IdBits'(NumCand - 1);
    end else if (take && found) begin
      last <= winner;
    end
  end

`ifndef SYNTHESIS
  // Checks
  property p_winner_valid;
    @(posedge clk) disable iff (!rst_n) found |-> cand_valid[winner];
  endproperty
  a_winner_valid :
  assert property (p_winner_valid);
`endif

endmodule
