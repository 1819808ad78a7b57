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

  typedef logic [NumCand-1:0] cand_vec_t;

  cand_vec_t              beats   [NumCand];
  cand_vec_t              wins;
  cand_vec_t              lowest;
  logic      [IdBits-1:0] win_id;
  logic      [IdBits-1:0] low_id;
  logic      [IdBits-1:0] last;

  // Compare every pair at once, wrap-aware age first, then round robin after last on a tie
  always_comb begin
    for (int unsigned i = 0; i < NumCand; i++) begin
      beats[i]    = '0;
      beats[i][i] = 1'b1;
    end
    for (int unsigned i = 0; i < NumCand; i++) begin
      for (int unsigned j = i + 1; j < NumCand; j++) begin
        logic [StampBits-1:0] diff;
        logic                 same;
        logic                 i_first;
        logic                 i_older;
        diff    = cand_stamp[i] - cand_stamp[j];
        same    = (cand_stamp[i] == cand_stamp[j]);
        i_first = !((IdBits'(i) <= last) && (last < IdBits'(j)));
        i_older = same ? i_first : diff[StampBits-1];
        beats[i][j] = !cand_valid[j] || i_older;
        beats[j][i] = !cand_valid[i] || !i_older;
      end
    end
  end

  // Keep the candidate that beats all others
  always_comb begin
    for (int unsigned i = 0; i < NumCand; i++) begin
      wins[i] = cand_valid[i] && (&beats[i]);
    end
  end

  // Fall back to the lowest valid candidate. Stamps more than half the stamp range apart do
  // not order, so no candidate may beat all others, and a pop must still find a head.
  assign lowest = cand_valid & (~cand_valid + cand_vec_t'(1));

  always_comb begin
    win_id = '0;
    low_id = '0;
    for (int unsigned i = 0; i < NumCand; i++) begin
      win_id |= wins[i] ? IdBits'(i) : '0;
      low_id |= lowest[i] ? IdBits'(i) : '0;
    end
  end

  assign found  = (cand_valid != '0);
  assign winner = (wins != '0) ? win_id : low_id;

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
  property p_one_winner;
    @(posedge clk) disable iff (!rst_n) $onehot0(wins);
  endproperty
  a_winner_valid :
  assert property (p_winner_valid);
  a_one_winner :
  assert property (p_one_winner);
`endif

endmodule
