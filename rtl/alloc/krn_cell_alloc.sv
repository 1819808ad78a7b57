// Cell allocator

module krn_cell_alloc
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type cell_addr_t = logic,
    parameter type alloc_req_t = logic,
    parameter type alloc_rsp_t = logic
) (
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    output logic                                                             init_done,
    // per-port allocation
    input  alloc_req_t [           Cfg.num_ports-1:0]                        alloc_req,
    output alloc_rsp_t [           Cfg.num_ports-1:0]                        alloc_rsp,
    // freed rows from the release units
    input  logic       [           Cfg.num_banks-1:0]                        free_valid,
    input  logic       [           Cfg.num_banks-1:0][krn_row_bits(Cfg)-1:0] free_row,
    // free cells, to admission
    output logic       [krn_cell_count_bits(Cfg)-1:0]                        free_cells
);

  `include "krn_params.svh"

  localparam int unsigned HalfRows = Cfg.bank_rows / 2;
  localparam int unsigned HalfRowBits = RowBits - 1;
  localparam int unsigned NumHalves = 2 * NumBanks;
  localparam int unsigned HalfBits = BankBits + 1;
  localparam int unsigned ListCountBits = $clog2(HalfRows + 1);
  localparam int unsigned BankCountBits = $clog2(Cfg.bank_rows + 1);
  localparam int unsigned PushNumBits = $clog2(NumBanks + 1);
  localparam int unsigned PopNumBits = $clog2(NumPorts + 1);

  // Free lists
  logic                                                    fill_active;
  logic [HalfRowBits-1:0]                                  fill_index;
  logic [  NumHalves-1:0]                                  list_push;
  logic [  NumHalves-1:0][  HalfRowBits-1:0]               list_push_entry;
  logic [  NumHalves-1:0]                                  list_pop;
  logic [  NumHalves-1:0]                                  list_head_valid;
  logic [  NumHalves-1:0][  HalfRowBits-1:0]               list_head_entry;
  logic [  NumHalves-1:0][ListCountBits-1:0]               list_count;
  logic [   NumBanks-1:0][BankCountBits-1:0]               bank_free;

  // Offer and choice
  logic [   BankBits-1:0]                                  offset;
  logic [   NumPorts-1:0][     PortBits-1:0]               offer_pair;
  logic [   NumPorts-1:0][              1:0][BankBits-1:0] offer_bank;
  logic [   NumPorts-1:0][              1:0][         1:0] half_ok;
  logic [   NumPorts-1:0][              1:0]               offer_ok;
  logic [   NumPorts-1:0][              1:0]               offer_par;
  logic [   NumPorts-1:0]                                  pick;
  logic [   NumPorts-1:0]                                  grant;
  logic [   NumPorts-1:0][     HalfBits-1:0]               grant_half;

  // Pairs lent to ports whose own pair is empty
  logic [   NumPorts-1:0]                                  asked;
  logic [   NumPorts-1:0]                                  pair_free;
  logic [   PortBits-1:0]                                  turn;
  logic [   NumPorts-1:0]                                  moved;
  logic [   NumPorts-1:0][     PortBits-1:0]               moved_pair;
  logic [   NumPorts-1:0]                                  lent;
  logic [   BankBits-1:0]                                  offset_next;
  logic [   NumPorts-1:0]                                  needy;
  logic [   NumPorts-1:0]                                  spare;
  logic [   NumPorts-1:0][       PortBits:0]               needy_rank;
  logic [   NumPorts-1:0][       PortBits:0]               spare_rank;
  logic [     PortBits:0]                                  needy_count;
  logic [     PortBits:0]                                  spare_count;
  logic [   NumPorts-1:0]                                  moved_next;
  logic [   NumPorts-1:0][     PortBits-1:0]               moved_pair_next;
  logic [   NumPorts-1:0]                                  lent_next;
  logic [   PortBits-1:0]                                  turn_next;

  // Link-half ownership
  logic [   NumPorts-1:0][              1:0]               slot_valid;
  logic [   NumPorts-1:0][              1:0][HalfBits-1:0] slot_half;
  logic [   NumPorts-1:0][    NumHalves-1:0]               own_mask;
  logic [  NumHalves-1:0]                                  owned_any;

  // Free cell count
  logic [PushNumBits-1:0]                                  push_num;
  logic [ PopNumBits-1:0]                                  pop_num;

  // Fill the lists after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_active <= 1'b1;
      fill_index  <= '0;
      init_done   <= 1'b0;
    end else if (fill_active) begin
      fill_index <= fill_index + 1'b1;
      if (fill_index == HalfRowBits'(HalfRows - 1)) begin
        fill_active <= 1'b0;
        init_done   <= 1'b1;
      end
    end
  end

  // Route freed rows to the list of their parity
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned par = 0; par < 2; par++) begin
        list_push[2*bank+par] = fill_active || (free_valid[bank] && (free_row[bank][0] == 1'(par)));
        list_push_entry[2*bank+par] = fill_active ? fill_index : free_row[bank][RowBits-1:1];
      end
    end
  end

  for (genvar half = 0; half < NumHalves; half++) begin : g_list
    krn_free_list #(
        .Depth(HalfRows)
    ) u_list (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (list_push[half]),
        .push_entry(list_push_entry[half]),
        .pop       (list_pop[half]),
        .head_valid(list_head_valid[half]),
        .head_entry(list_head_entry[half]),
        .count     (list_count[half])
    );
  end

  // Count free rows per bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_free <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        bank_free[bank] <= bank_free[bank]
            + BankCountBits'(list_push[2*bank]) + BankCountBits'(list_push[2*bank+1])
            - BankCountBits'(list_pop[2*bank]) - BankCountBits'(list_pop[2*bank+1]);
      end
    end
  end

  // Rotate the offer every cycle
  assign offset_next = offset + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset <= '0;
    end else begin
      offset <= offset_next;
    end
  end

  // Note the ports that asked and the pairs with free rows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked     <= '0;
      pair_free <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        asked[port] <= alloc_req[port].want;
      end
      for (int unsigned pair = 0; pair < NumPorts; pair++) begin
        pair_free[pair] <= |{list_head_valid[2*pair+1-:2], list_head_valid[2*(pair+NumPorts)+1-:2]};
      end
    end
  end

  // Match ports without free rows in their next pair to free pairs whose port did not ask
  // The match is taken from last cycle's requests and registered, so it adds no logic between
  // a request and its grant. A wrong guess only leaves a pair unused for a cycle.
  always_comb begin
    logic [NumPorts-1:0]               needy_order;
    logic [NumPorts-1:0]               spare_order;
    logic [NumPorts-1:0][PortBits:0]   needy_before;
    logic [NumPorts-1:0][PortBits:0]   spare_before;
    logic [PortBits-1:0]               last_matched;

    // find needy ports and spare pairs of the next cycle
    for (int unsigned port = 0; port < NumPorts; port++) begin
      needy[port] = asked[port] && !pair_free[PortBits'(port) + offset_next[PortBits-1:0]];
    end
    for (int unsigned pair = 0; pair < NumPorts; pair++) begin
      spare[pair] = pair_free[pair] && !asked[PortBits'(pair) - offset_next[PortBits-1:0]];
    end

    // rank needy ports from the turn and spare pairs from the offset
    needy_count  = '0;
    spare_count  = '0;
    last_matched = turn;
    for (int unsigned index = 0; index < NumPorts; index++) begin
      needy_order[index]  = needy[PortBits'(index) + turn];
      spare_order[index]  = spare[PortBits'(index) + offset_next[PortBits-1:0]];
      needy_before[index] = needy_count;
      spare_before[index] = spare_count;
      needy_count         = needy_count + (PortBits + 1)'(needy_order[index]);
      spare_count         = spare_count + (PortBits + 1)'(spare_order[index]);
    end
    for (int unsigned index = 0; index < NumPorts; index++) begin
      needy_rank[index] = needy_before[PortBits'(index) - turn];
      spare_rank[index] = spare_before[PortBits'(index) - offset_next[PortBits-1:0]];
    end

    // pair the ranks
    for (int unsigned port = 0; port < NumPorts; port++) begin
      logic [PortBits-1:0] home;
      home                  = PortBits'(port) + offset_next[PortBits-1:0];
      moved_next[port]      = needy[port] && (needy_rank[port] < spare_count);
      moved_pair_next[port] = '0;
      for (int unsigned pair = 0; pair < NumPorts; pair++) begin
        if (spare[pair] && (spare_rank[pair] == needy_rank[port])) begin
          moved_pair_next[port] = moved_pair_next[port] | PortBits'(pair);
        end
      end
      lent_next[port] = spare[home] && (spare_rank[home] < needy_count);
    end

    // pass the turn beyond the last needy port served when some must wait
    for (int unsigned index = 0; index < NumPorts; index++) begin
      if (needy_order[index] && (needy_before[index] + 1'b1 == spare_count)) begin
        last_matched = PortBits'(index) + turn;
      end
    end
    turn_next = (needy_count > spare_count && spare_count != '0) ? last_matched + 1'b1 : turn;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn       <= '0;
      moved      <= '0;
      moved_pair <= '0;
      lent       <= '0;
    end else begin
      turn       <= turn_next;
      moved      <= moved_next;
      moved_pair <= moved_pair_next;
      lent       <= lent_next;
    end
  end

  // Mark halves holding pending links
  always_comb begin
    owned_any = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      own_mask[port] = '0;
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (slot_valid[port][slot]) begin
          own_mask[port][slot_half[port][slot]] = 1'b1;
        end
      end
      owned_any = owned_any | own_mask[port];
    end
  end

  // Choose a bank and a half for every port
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned cand = 0; cand < 2; cand++) begin
        logic [BankBits-1:0] bank;
        if (moved[port]) begin
          bank = {offset[BankBits-1] ^ 1'(cand), moved_pair[port]};
        end else begin
          bank = BankBits'(port + cand * NumPorts) + offset;
        end
        offer_bank[port][cand] = bank;
        for (int unsigned par = 0; par < 2; par++) begin
          half_ok[port][cand][par] = !lent[port] && list_head_valid[2*bank+par] &&
              (!owned_any[2*bank+par] || own_mask[port][2*bank+par]);
        end
        offer_ok[port][cand] = |half_ok[port][cand];
        if (&half_ok[port][cand]) begin
          offer_par[port][cand] = (list_count[2*bank+1] > list_count[2*bank]);
        end else begin
          offer_par[port][cand] = half_ok[port][cand][1];
        end
      end
      if (&offer_ok[port]) begin
        pick[port] = (bank_free[offer_bank[port][1]] > bank_free[offer_bank[port][0]]);
      end else begin
        pick[port] = offer_ok[port][1];
      end
      grant[port] = init_done && alloc_req[port].want && (|offer_ok[port]);
      grant_half[port] = {offer_bank[port][pick[port]], offer_par[port][pick[port]]};
      offer_pair[port] = offer_bank[port][0][PortBits-1:0];
    end
  end

  // Answer the ports
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      alloc_rsp[port].grant = grant[port];
      alloc_rsp[port].addr.bank = grant_half[port][HalfBits-1:1];
      alloc_rsp[port].addr.row = {list_head_entry[grant_half[port]], grant_half[port][0]};
    end
  end

  // Pop the granted heads
  always_comb begin
    list_pop = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (grant[port]) begin
        list_pop[grant_half[port]] = 1'b1;
      end
    end
  end

  // Track the halves of each port's two newest cells
  // A cell granted in the cycle of done keeps its half owned, because it may be
  // the first cell of the next frame. The next done or the second grant after it
  // drops the half.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_half  <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (grant[port]) begin
          slot_valid[port] <= {1'b1, slot_valid[port][1] && !alloc_req[port].done};
          slot_half[port]  <= {grant_half[port], slot_half[port][1]};
        end else if (alloc_req[port].done) begin
          slot_valid[port] <= '0;
        end
      end
    end
  end

  // Count free cells, two cycles behind the lists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_num   <= '0;
      pop_num    <= '0;
      free_cells <= '0;
    end else begin
      push_num <= PushNumBits'($countones(free_valid));
      pop_num  <= PopNumBits'($countones(grant));
      if (fill_active && (fill_index == HalfRowBits'(HalfRows - 1))) begin
        free_cells <= CellCountBits'(Cfg.num_cells);
      end else begin
        free_cells <= free_cells + CellCountBits'(push_num) - CellCountBits'(pop_num);
      end
    end
  end

`ifndef SYNTHESIS
  // Shadow of allocated cells for the invariants
  localparam int unsigned NumCells = NumBanks * Cfg.bank_rows;

  logic                     shadow_used       [NumCells];
  logic [CellCountBits-1:0] shadow_used_count;
  logic                     double_alloc;
  logic                     free_unused;
  logic [CellCountBits-1:0] listed_free;
  logic [CellCountBits-1:0] listed_free_past;
  logic                     checks_armed;
  logic [    NumHalves-1:0] multi_owner;
  logic [     NumBanks-1:0] multi_pop;
  logic                     pairs_shared;

  always_comb begin
    double_alloc = 1'b0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (grant[port] && shadow_used[alloc_rsp[port].addr]) begin
        double_alloc = 1'b1;
      end
    end
    free_unused = 1'b0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (free_valid[bank] && !shadow_used[{free_row[bank], BankBits'(bank)}]) begin
        free_unused = 1'b1;
      end
    end
    listed_free = '0;
    for (int unsigned half = 0; half < NumHalves; half++) begin
      listed_free = listed_free + CellCountBits'(list_count[half]);
    end
    for (int unsigned half = 0; half < NumHalves; half++) begin
      logic [NumPorts-1:0] owners;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        owners[port] = own_mask[port][half];
      end
      multi_owner[half] = !$onehot0(owners);
    end
    pairs_shared = 1'b0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned other = port + 1; other < NumPorts; other++) begin
        if (!lent[port] && !lent[other] && offer_pair[port] == offer_pair[other]) begin
          pairs_shared = 1'b1;
        end
      end
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      logic [NumPorts-1:0] takers;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        takers[port] = grant[port] && (alloc_rsp[port].addr.bank == BankBits'(bank));
      end
      multi_pop[bank] = !$onehot0(takers);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < NumCells; index++) begin
        shadow_used[index] <= 1'b0;
      end
      shadow_used_count <= '0;
      listed_free_past  <= '0;
      checks_armed      <= 1'b0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (grant[port]) begin
          shadow_used[alloc_rsp[port].addr] <= 1'b1;
        end
      end
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (free_valid[bank]) begin
          shadow_used[{free_row[bank], BankBits'(bank)}] <= 1'b0;
        end
      end
      shadow_used_count <= shadow_used_count + CellCountBits'($countones(
          grant
      )) - CellCountBits'($countones(
          free_valid
      ));
      listed_free_past <= listed_free;
      checks_armed <= init_done;
    end
  end

  // invariants
  property p_single_alloc;
    @(posedge clk) disable iff (!rst_n) !double_alloc;
  endproperty
  property p_free_once;
    @(posedge clk) disable iff (!rst_n) !free_unused;
  endproperty
  property p_conservation;
    @(posedge clk) disable iff (!rst_n)
      init_done |-> (listed_free + shadow_used_count == CellCountBits'(NumCells));
  endproperty
  property p_free_cells_tracks;
    @(posedge clk) disable iff (!rst_n) checks_armed |-> (free_cells == listed_free_past);
  endproperty
  property p_one_owner;
    @(posedge clk) disable iff (!rst_n) multi_owner == '0;
  endproperty
  property p_one_taker_per_bank;
    @(posedge clk) disable iff (!rst_n) multi_pop == '0;
  endproperty
  property p_one_port_per_pair;
    @(posedge clk) disable iff (!rst_n) !pairs_shared;
  endproperty
  property p_no_free_during_fill;
    @(posedge clk) disable iff (!rst_n) fill_active |-> (free_valid == '0);
  endproperty
  a_single_alloc :
  assert property (p_single_alloc);
  a_free_once :
  assert property (p_free_once);
  a_conservation :
  assert property (p_conservation);
  a_free_cells_tracks :
  assert property (p_free_cells_tracks);
  a_one_owner :
  assert property (p_one_owner);
  a_one_taker_per_bank :
  assert property (p_one_taker_per_bank);
  a_one_port_per_pair :
  assert property (p_one_port_per_pair);
  a_no_free_during_fill :
  assert property (p_no_free_during_fill);

  initial begin
    assert (NumPorts >= 2 && NumBanks == 2 * NumPorts && (NumBanks & (NumBanks - 1)) == 0)
    else $fatal(1, "krn_cell_alloc needs a power-of-two bank count of twice the ports");
    assert (NumCells == Cfg.num_cells)
    else $fatal(1, "krn_cell_alloc cell count differs from banks times rows");
  end
`endif

endmodule
