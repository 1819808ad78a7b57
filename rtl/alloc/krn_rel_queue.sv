// Pending releases of one source

module krn_rel_queue #(
    parameter type rel_t = logic,
    parameter int unsigned Depth = 8,
    parameter int unsigned Window = 4,
    localparam int unsigned CountBits = $clog2(Depth + 1),
    localparam int unsigned WindowBits = $clog2(Window),
    localparam int unsigned SlotBits = $clog2(Depth)
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       enable,
    // two lanes in
    input  logic [1:0] in_valid,
    input  rel_t [1:0] in_rel,
    output logic       in_ready,
    // two picks from the window, banks differ
    output logic [1:0] pick_valid,
    output rel_t [1:0] pick_rel,
    input  logic [1:0] pick_grant
);

  rel_t [     Depth-1:0] entry;
  rel_t [     Depth-1:0] entry_next;
  logic [ CountBits-1:0] count_next;
  logic [WindowBits-1:0] second;
  logic                  second_found;
  logic [     Depth-1:0] taken;
  logic [ CountBits-1:0] count;

  // Reserve room for two lanes so that ready needs no look at this cycle's grants
  assign in_ready = enable && (count <= CountBits'(Depth - 2));

  // pick the oldest and the oldest in another bank
  always_comb begin
    second_found = 1'b0;
    second       = '0;
    for (int unsigned slot = Window - 1; slot >= 1; slot--) begin
      if ((CountBits'(slot) < count) && (entry[slot].addr.bank != entry[0].addr.bank)) begin
        second_found = 1'b1;
        second       = WindowBits'(slot);
      end
    end
    pick_valid[0] = (count != '0);
    pick_rel[0]   = entry[0];
    pick_valid[1] = second_found;
    pick_rel[1]   = entry[second];
  end

  // drop granted picks, close the gaps and append the lanes
  always_comb begin
    int unsigned fill;
    taken = '0;
    taken[0] = pick_grant[0];
    if (pick_grant[1]) begin
      taken[SlotBits'(second)] = 1'b1;
    end
    entry_next = entry;
    fill = 0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if ((CountBits'(slot) < count) && !taken[slot]) begin
        entry_next[fill] = entry[slot];
        fill++;
      end
    end
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (in_ready && in_valid[lane] && (fill < Depth)) begin
        entry_next[fill] = in_rel[lane];
        fill++;
      end
    end
    count_next = CountBits'(fill);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count_next;
    end
  end

  always_ff @(posedge clk) begin
    entry <= entry_next;
  end

`ifndef SYNTHESIS
  // checks
  property p_grant_picked;
    @(posedge clk) disable iff (!rst_n) ((pick_grant & ~pick_valid) == '0);
  endproperty
  property p_count_bounded;
    @(posedge clk) disable iff (!rst_n) count <= CountBits'(Depth);
  endproperty
  a_grant_picked :
  assert property (p_grant_picked);
  a_count_bounded :
  assert property (p_count_bounded);
`endif

endmodule
