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

  localparam int unsigned SetSize = 4;
  localparam int unsigned NumSets = (NumCand + SetSize - 1) / SetSize;
  localparam int unsigned KeyBits = StampBits + IdBits;

  typedef logic [KeyBits-1:0] key_t;

  // Whether key a is older than key b, wrap-aware on the stamp
  // The rank sits below the stamp in one compare, so a tie needs no equality compare. Two
  // stamps exactly half the stamp range apart are each older than the other, and this form
  // then takes the one later in round-robin order.
  function automatic logic older(input key_t a, input key_t b);
    return a[KeyBits-1] ^ b[KeyBits-1] ^ (a[KeyBits-2:0] < b[KeyBits-2:0]);
  endfunction

  logic [ IdBits-1:0]              last;
  key_t [NumCand-1:0]              key;
  logic [NumSets-1:0]              set_valid;
  key_t [NumSets-1:0]              set_key;
  logic [NumSets-1:0][ IdBits-1:0] set_id;
  logic [NumSets-1:0][NumSets-1:0] final_beats;
  logic [NumSets-1:0]              wins;
  logic [NumCand-1:0]              lowest;
  logic [ IdBits-1:0]              win_id;
  logic [ IdBits-1:0]              low_id;

  // Key each candidate by stamp, then by round-robin rank after last
  always_comb begin
    for (int unsigned i = 0; i < NumCand; i++) begin
      key[i] = {cand_stamp[i], IdBits'(IdBits'(i) - last - 1'b1)};
    end
  end

  // Pick within each set of four, every pair at once
  for (genvar g = 0; g < NumSets; g++) begin : g_set
    localparam int unsigned Base = g * SetSize;
    localparam int unsigned Size = (NumCand - Base < SetSize) ? NumCand - Base : SetSize;

    logic [  Size-1:0] beats         [Size];
    logic [  Size-1:0] member_valid;
    logic [  Size-1:0] member_wins;
    logic [  Size-1:0] member_lowest;
    logic [IdBits-1:0] pick_id;

    assign member_valid = cand_valid[Base+:Size];

    always_comb begin
      for (int unsigned i = 0; i < Size; i++) begin
        beats[i]    = '0;
        beats[i][i] = 1'b1;
      end
      for (int unsigned i = 0; i < Size; i++) begin
        for (int unsigned j = i + 1; j < Size; j++) begin
          logic i_older;
          i_older = older(key[Base+i], key[Base+j]);
          beats[i][j] = !member_valid[j] || i_older;
          beats[j][i] = !member_valid[i] || !i_older;
        end
      end
      for (int unsigned i = 0; i < Size; i++) begin
        member_wins[i] = member_valid[i] && (&beats[i]);
      end
    end

    // Fall back to the lowest valid member
    assign member_lowest = member_valid & (~member_valid + Size'(1));

    always_comb begin
      pick_id = IdBits'(Base);
      for (int unsigned i = 0; i < Size; i++) begin
        if ((member_wins != '0) ? member_wins[i] : member_lowest[i]) begin
          pick_id = IdBits'(Base + i);
        end
      end
    end

    assign set_valid[g] = (member_valid != '0);
    assign set_id[g]    = pick_id;
    assign set_key[g]   = key[pick_id];
  end

  // Pick among the set picks, every pair at once
  always_comb begin
    for (int unsigned g = 0; g < NumSets; g++) begin
      final_beats[g]    = '0;
      final_beats[g][g] = 1'b1;
    end
    for (int unsigned g = 0; g < NumSets; g++) begin
      for (int unsigned h = g + 1; h < NumSets; h++) begin
        logic g_older;
        g_older = older(set_key[g], set_key[h]);
        final_beats[g][h] = !set_valid[h] || g_older;
        final_beats[h][g] = !set_valid[g] || !g_older;
      end
    end
    for (int unsigned g = 0; g < NumSets; g++) begin
      wins[g] = set_valid[g] && (&final_beats[g]);
    end
  end

  // Fall back to the lowest valid candidate. Stamps more than half the stamp range apart do
  // not order, so no set pick may beat all others, and a pop must still find a head.
  assign lowest = cand_valid & (~cand_valid + NumCand'(1));

  always_comb begin
    win_id = '0;
    low_id = '0;
    for (int unsigned g = 0; g < NumSets; g++) begin
      win_id |= wins[g] ? set_id[g] : '0;
    end
    for (int unsigned i = 0; i < NumCand; i++) begin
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
