// Group accounting of one ingress port

module krn_adm_group
  import krn_pkg::*;
#(
    parameter  krn_cfg_t    Cfg            = KrnCfgLarge,
    parameter  int unsigned PortIndex      = 0,
    localparam int unsigned FreeCountBits  = $clog2(Cfg.num_banks + 1),
    localparam int unsigned ReserveSumBits = ThreshBits + 4,
    localparam int unsigned DescBitsLocal  = $clog2(Cfg.descs_per_port + 1),
    localparam int unsigned HeldBits       = krn_held_count_bits(Cfg),
    localparam int unsigned CopyBitsLocal  = $clog2(Cfg.num_ports + 1)
) (
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    input  krn_port_cfg_t                                                    port_cfg,
    // shared pool, registered in krn_adm_pool
    input  logic          [    ThreshBits-1:0]                               pool_free,
    input  logic                                                             pool_empty,
    // cell charge of this port
    input  logic                                                             charge_valid,
    input  logic          [               2:0]                               charge_group,
    // registered free events of every bank
    input  logic          [ Cfg.num_banks-1:0]                               free_valid,
    input  logic          [ Cfg.num_banks-1:0][krn_clog2(Cfg.num_ports)-1:0] free_iport,
    input  logic          [ Cfg.num_banks-1:0][                         2:0] free_group,
    // descriptors and replication
    input  logic          [ DescBitsLocal-1:0]                               desc_free,
    input  logic          [      HeldBits-1:0]                               repl_backlog,
    input  logic          [ CopyBitsLocal-1:0]                               grant_copies,
    input  logic                                                             enq_fire,
    input  logic          [ CopyBitsLocal-1:0]                               cancel_copies,
    // status for the decision stage
    output logic          [     NumGroups-1:0]                               min_full,
    output logic          [     NumGroups-1:0]                               shared_full,
    output logic          [   NumLossless-1:0]                               headroom_full,
    output logic          [ DescBitsLocal-1:0]                               desc_spare,
    output logic                                                             repl_full,
    // deltas of the global shared use
    output logic                                                             shared_inc,
    output logic          [ FreeCountBits-1:0]                               shared_dec,
    // reserved cells of this port
    output logic          [ReserveSumBits-1:0]                               reserve_sum,
    // pause state and telemetry
    output logic          [   NumLossless-1:0]                               xoff,
    output logic          [     NumGroups-1:0][              ThreshBits-1:0] shared_use,
    output logic          [   NumLossless-1:0][              ThreshBits-1:0] headroom_use
);

  `include "krn_params.svh"

  localparam int unsigned HalfBanks = NumBanks / 2;
  localparam int unsigned HalfCountBits = $clog2(HalfBanks + 1);
  localparam int unsigned ScaleBits = ThreshBits + 3;
  localparam int unsigned ReplCompareBits = (HeldBits > 16) ? HeldBits : 16;

  typedef logic [ThreshBits-1:0] cells_t;

  typedef enum logic [1:0] {
    BucketMin,
    BucketShared,
    BucketHeadroom
  } bucket_e;

  // Scale the free pool by alpha (code 6 is one), saturating
  function automatic cells_t alpha_scale(input cells_t free_pool, input logic [3:0] code);
    logic [ScaleBits-1:0] wide;
    wide = {3'b000, free_pool};
    case (code)
      4'd0:    wide = wide >> 6;
      4'd1:    wide = wide >> 5;
      4'd2:    wide = wide >> 4;
      4'd3:    wide = wide >> 3;
      4'd4:    wide = wide >> 2;
      4'd5:    wide = wide >> 1;
      4'd6:    wide = wide;
      4'd7:    wide = wide << 1;
      4'd8:    wide = wide << 2;
      default: wide = wide << 3;
    endcase
    return (|wide[ScaleBits-1:ThreshBits]) ? '1 : wide[ThreshBits-1:0];
  endfunction

  // Take up to count cells from a counter
  function automatic logic [FreeCountBits-1:0] take(input logic [FreeCountBits-1:0] count,
                                                    input cells_t used);
    return (used < cells_t'(count)) ? used[FreeCountBits-1:0] : count;
  endfunction

  // counters
  cells_t [  NumGroups-1:0] min_used;
  cells_t [  NumGroups-1:0] shared_used;
  cells_t [NumLossless-1:0] headroom_used;

  // shared limit per group
  cells_t [  NumGroups-1:0] limit;

  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      limit[group] = port_cfg.dynamic[group] ? alpha_scale(pool_free, port_cfg.alpha_code[group]) :
          port_cfg.shared_limit[group];
    end
  end

  // Choose the bucket of a charge
  logic          bucket_valid;
  logic    [2:0] bucket_group;
  bucket_e       bucket;
  logic    [2:0] charge_index;
  logic          forward_min;
  logic          forward_shared;
  cells_t        min_level;
  cells_t        shared_level;
  logic          to_min;
  logic          to_headroom;
  bucket_e       bucket_next;

  assign charge_index = (charge_group > 3'(LossyGroup)) ? 3'(LossyGroup) : charge_group;
  assign forward_min = bucket_valid && (bucket_group == charge_index) && (bucket == BucketMin);
  assign forward_shared = bucket_valid && (bucket_group == charge_index) &&
      (bucket == BucketShared);
  assign min_level = min_used[charge_index] + cells_t'(forward_min);
  assign shared_level = shared_used[charge_index] + cells_t'(forward_shared);
  assign to_min = (min_level < port_cfg.min_reserve[charge_index]);
  assign to_headroom    = (charge_index < 3'(NumLossless)) &&
      port_cfg.lossless[charge_index[1:0]] &&
      ((shared_level >= limit[charge_index]) || pool_empty);

  always_comb begin
    if (to_min) begin
      bucket_next = BucketMin;
    end else if (to_headroom) begin
      bucket_next = BucketHeadroom;
    end else begin
      bucket_next = BucketShared;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_valid <= 1'b0;
      bucket_group <= '0;
      bucket       <= BucketMin;
    end else begin
      bucket_valid <= charge_valid;
      bucket_group <= charge_index;
      bucket       <= bucket_next;
    end
  end

  // Count frees per group in two halves
  logic [NumGroups-1:0][              1:0][HalfCountBits-1:0] free_half;
  logic [NumGroups-1:0][              1:0][HalfCountBits-1:0] free_half_next;
  logic [NumGroups-1:0][FreeCountBits-1:0]                    free_count;

  always_comb begin
    free_half_next = '0;
    for (int group = 0; group < NumGroups; group++) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (free_valid[bank] && (free_iport[bank] == PortBits'(PortIndex)) &&
            (free_group[bank] == 3'(group))) begin
          free_half_next[group][bank/HalfBanks] += HalfCountBits'(1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_half  <= '0;
      free_count <= '0;
    end else begin
      free_half <= free_half_next;
      for (int group = 0; group < NumGroups; group++) begin
        free_count[group] <= FreeCountBits'(free_half[group][0]) +
            FreeCountBits'(free_half[group][1]);
      end
    end
  end

  // Split the reserve use at the reserve in force
  logic   [NumGroups-1:0] min_over;
  cells_t [NumGroups-1:0] min_excess;
  cells_t [NumGroups-1:0] min_kept;

  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      min_over[group]   = (min_used[group] > port_cfg.min_reserve[group]);
      min_excess[group] = min_over[group] ? min_used[group] - port_cfg.min_reserve[group] : '0;
      min_kept[group]   = min_over[group] ? port_cfg.min_reserve[group] : min_used[group];
    end
  end

  // Undo frees from headroom, reserve excess, shared, then minimum
  // The excess over a lowered reserve is freed ahead of the shared use, because a busy group
  // would otherwise keep the old reserve for as long as it holds shared cells.
  logic [NumGroups-1:0][FreeCountBits-1:0] take_headroom;
  logic [NumGroups-1:0][FreeCountBits-1:0] take_excess;
  logic [NumGroups-1:0][FreeCountBits-1:0] take_shared;
  logic [NumGroups-1:0][FreeCountBits-1:0] take_min;
  logic [NumGroups-1:0][FreeCountBits-1:0] free_left;

  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      logic [FreeCountBits-1:0] rest;
      rest = free_count[group];
      take_headroom[group] = '0;
      if (group < NumLossless) begin
        take_headroom[group] = take(rest, headroom_used[group%NumLossless]);
      end
      rest = rest - take_headroom[group];
      take_excess[group] = take(rest, min_excess[group]);
      rest = rest - take_excess[group];
      take_shared[group] = take(rest, shared_used[group]);
      rest = rest - take_shared[group];
      take_min[group] = take(rest, min_kept[group]);
      free_left[group] = rest - take_min[group];
    end
  end

  // Update the counters
  logic [NumGroups-1:0] charge_hit;

  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      charge_hit[group] = bucket_valid && (bucket_group == 3'(group));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_used      <= '0;
      shared_used   <= '0;
      headroom_used <= '0;
    end else begin
      for (int group = 0; group < NumGroups; group++) begin
        min_used[group] <= min_used[group] - cells_t'(take_excess[group]) -
            cells_t'(take_min[group]) + cells_t'(charge_hit[group] && (bucket == BucketMin));
        shared_used[group] <= shared_used[group] - cells_t'(take_shared[group]) +
            cells_t'(charge_hit[group] && (bucket == BucketShared));
      end
      for (int group = 0; group < NumLossless; group++) begin
        headroom_used[group] <= headroom_used[group] - cells_t'(take_headroom[group]) +
            cells_t'(charge_hit[group] && (bucket == BucketHeadroom));
      end
    end
  end

  // Report shared deltas
  logic [FreeCountBits-1:0] shared_dec_next;

  always_comb begin
    shared_dec_next = '0;
    for (int group = 0; group < NumGroups; group++) begin
      shared_dec_next += take_shared[group];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_inc <= 1'b0;
      shared_dec <= '0;
    end else begin
      shared_inc <= bucket_valid && (bucket == BucketShared);
      shared_dec <= shared_dec_next;
    end
  end

  // Hold out the larger of each reserve and its use
  // A lowered reserve and the headroom of a group made lossy stay out of the pool until their
  // cells are freed. A lossless group holds out its HEADROOM in force, as its headroom cells
  // are freed first. The carve is registered to keep the compare apart from the adders.
  cells_t [  NumGroups-1:0] min_carve;
  cells_t [NumLossless-1:0] headroom_carve;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_carve      <= '0;
      headroom_carve <= '0;
    end else begin
      for (int group = 0; group < NumGroups; group++) begin
        min_carve[group] <= min_over[group] ? min_used[group] : port_cfg.min_reserve[group];
      end
      for (int group = 0; group < NumLossless; group++) begin
        headroom_carve[group] <= port_cfg.lossless[group] ? port_cfg.headroom[group] :
            headroom_used[group];
      end
    end
  end

  // Sum the reserved cells
  logic [ReserveSumBits-1:0] headroom_sum;
  logic [ReserveSumBits-1:0] headroom_total;
  logic [ReserveSumBits-1:0] carve_total;

  always_comb begin
    headroom_total = '0;
    carve_total = '0;
    for (int group = 0; group < NumLossless; group++) begin
      if (port_cfg.lossless[group]) begin
        headroom_total += ReserveSumBits'(port_cfg.headroom[group]);
      end
      carve_total += ReserveSumBits'(headroom_carve[group]);
    end
    for (int group = 0; group < NumGroups; group++) begin
      carve_total += ReserveSumBits'(min_carve[group]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headroom_sum <= '0;
      reserve_sum  <= '0;
    end else begin
      headroom_sum <= headroom_total;
      reserve_sum  <= carve_total;
    end
  end

  // Hold descriptors of admitted copies
  // A copy is held from its admission answer until its enqueue takes a descriptor from the
  // pool, or until the ingress discards its frame. The free count and the held count then
  // change on the same clock edge at each enqueue.
  logic [HeldBits-1:0] held;
  logic [  HeldBits:0] held_up;
  logic [  HeldBits:0] held_down;

  assign held_up   = (HeldBits + 1)'(held) + (HeldBits + 1)'(grant_copies);
  assign held_down = (HeldBits + 1)'(enq_fire) + (HeldBits + 1)'(cancel_copies);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= HeldBits'(held_up - held_down);
    end
  end

  // Register descriptor and backlog state
  logic [DescBitsLocal-1:0] desc_left;
  logic                     backlog_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_left    <= '0;
      desc_spare   <= '0;
      backlog_high <= 1'b0;
      repl_full    <= 1'b0;
    end else begin
      desc_left <= (HeldBits'(desc_free) > held) ? DescBitsLocal'(HeldBits'(desc_free) - held) : '0;
      desc_spare   <= (ThreshBits'(desc_left) > port_cfg.desc_reserve) ?
          DescBitsLocal'(ThreshBits'(desc_left) - port_cfg.desc_reserve) : '0;
      backlog_high <= (ReplCompareBits'(repl_backlog) > ReplCompareBits'(port_cfg.repl_xoff));
      repl_full <= (ReplCompareBits'(repl_backlog) >= ReplCompareBits'(port_cfg.repl_full));
    end
  end

  // Derive status flags
  logic desc_low;

  assign desc_low = (ReserveSumBits'(desc_left) < headroom_sum);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_full      <= '0;
      shared_full   <= '0;
      headroom_full <= '0;
    end else begin
      for (int group = 0; group < NumGroups; group++) begin
        min_full[group]    <= (min_used[group] >= port_cfg.min_reserve[group]);
        shared_full[group] <= (shared_used[group] >= limit[group]);
      end
      // A group made lossy holds no headroom, so a frame that its first beat
      // classified lossless goes to the shared pool instead of being dropped.
      for (int group = 0; group < NumLossless; group++) begin
        headroom_full[group] <= port_cfg.lossless[group] &&
            (headroom_used[group] >= port_cfg.headroom[group]);
      end
    end
  end

  // Track XOFF with hysteresis
  // XON also waits for empty headroom, because a dynamic limit can grow while headroom is
  // still full and the next XOFF would then find too little of it.
  logic port_hold;

  assign port_hold = pool_empty || desc_low || backlog_high;

  // Sum the XON level a cycle ahead
  // The three-way add and the compare with the limit would not fit one cycle together, so
  // the level is registered and XON is decided one cycle after the use it reflects.
  logic [NumLossless-1:0][ThreshBits+1:0] xon_level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xon_level <= '0;
    end else begin
      for (int group = 0; group < NumLossless; group++) begin
        xon_level[group] <= (ThreshBits + 2)'(shared_used[group]) +
            (ThreshBits + 2)'(headroom_used[group]) + (ThreshBits + 2)'(port_cfg.hysteresis[group]);
      end
    end
  end

  logic [NumLossless-1:0] go_off;
  logic [NumLossless-1:0] go_on;

  always_comb begin
    for (int group = 0; group < NumLossless; group++) begin
      go_off[group] = (shared_used[group] >= limit[group]) || port_hold;
      go_on[group] = (xon_level[group] < (ThreshBits + 2)'(limit[group])) &&
          (headroom_used[group] == '0) && !port_hold;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xoff <= '0;
    end else begin
      xoff <= port_cfg.lossless & (go_off | (xoff & ~go_on));
    end
  end

  // telemetry
  assign shared_use   = shared_used;
  assign headroom_use = headroom_used;

  // Sink settings of other units
  logic unused_cfg;

  assign unused_cfg = ^port_cfg;

`ifndef SYNTHESIS
  // checks
  for (genvar group = 0; group < NumGroups; group++) begin : g_check
    property p_free_covered;
      @(posedge clk) disable iff (!rst_n) free_left[group] == '0;
    endproperty
    a_free_covered :
    assert property (p_free_covered)
    else $error("port %0d group %0d freed more cells than charged", PortIndex, group);
  end

  // Count the cells of each group apart from its buckets
  logic [NumGroups-1:0][ThreshBits+1:0] group_cells;
  logic [NumGroups-1:0][ThreshBits+1:0] group_uses;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_cells <= '0;
    end else begin
      for (int group = 0; group < NumGroups; group++) begin
        group_cells[group] <= group_cells[group] + (ThreshBits + 2)'(charge_hit[group]) -
            (ThreshBits + 2)'(free_count[group]);
      end
    end
  end

  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      group_uses[group] = (ThreshBits + 2)'(min_used[group]) + (ThreshBits + 2)'(shared_used[group]);
      if (group < NumLossless) begin
        group_uses[group] += (ThreshBits + 2)'(headroom_used[group%NumLossless]);
      end
    end
  end

  for (genvar group = 0; group < NumGroups; group++) begin : g_cells_check
    property p_cells_not_negative;
      @(posedge clk) disable iff (!rst_n)
        (ThreshBits + 2)'(free_count[group]) <= group_cells[group] +
            (ThreshBits + 2)'(charge_hit[group]);
    endproperty
    a_cells_not_negative :
    assert property (p_cells_not_negative)
    else $error("port %0d group %0d freed a cell it did not hold", PortIndex, group);

    property p_uses_add_up;
      @(posedge clk) disable iff (!rst_n) group_uses[group] == group_cells[group];
    endproperty
    a_uses_add_up :
    assert property (p_uses_add_up)
    else
      $error(
          "port %0d group %0d uses add up to %0d cells, the group holds %0d",
          PortIndex,
          group,
          group_uses[group],
          group_cells[group]
      );
  end

  property p_group_range;
    @(posedge clk) disable iff (!rst_n) charge_valid |-> charge_group <= 3'(LossyGroup);
  endproperty
  a_group_range :
  assert property (p_group_range);

  property p_held_not_negative;
    @(posedge clk) disable iff (!rst_n) held_up >= held_down;
  endproperty
  a_held_not_negative :
  assert property (p_held_not_negative)
  else $error("port %0d released more descriptors than it held", PortIndex);

  // Lossless copies skip the descriptor check, so the held count can pass the pool while short
  // multicast frames wait for replication. Check only that the count never wraps.
  property p_held_in_range;
    @(posedge clk) disable iff (!rst_n) (held_up - held_down) < (HeldBits + 1)'(1 << HeldBits);
  endproperty
  a_held_in_range :
  assert property (p_held_in_range)
  else $error("port %0d holds more copies than its count can show", PortIndex);

  // Every copy waiting in the replicator was admitted and is still held
  property p_held_covers_backlog;
    @(posedge clk) disable iff (!rst_n) held >= repl_backlog;
  endproperty
  a_held_covers_backlog :
  assert property (p_held_covers_backlog);

  property p_spare_in_pool;
    @(posedge clk) disable iff (!rst_n)
      (desc_left <= DescBitsLocal'(Cfg.descs_per_port)) &&
          (desc_spare <= DescBitsLocal'(Cfg.descs_per_port));
  endproperty
  a_spare_in_pool :
  assert property (p_spare_in_pool);
`endif

endmodule
