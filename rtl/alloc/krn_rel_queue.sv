// Pending releases of one source

module krn_rel_queue #(
    parameter type rel_t = logic,
    parameter int unsigned Depth = 8,
    parameter int unsigned Window = 4,
    localparam int unsigned CountBits = $clog2(Depth + 1),
    localparam int unsigned WindowBits = $clog2(Window)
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

  localparam int unsigned NumOutcomes = 4;

  typedef struct packed {
    rel_t [Depth-1:0]     entry;
    logic [CountBits-1:0] count;
  } state_t;

  rel_t   [     Depth-1:0] entry;
  logic   [ CountBits-1:0] count;
  logic   [WindowBits-1:0] second;
  logic                    second_found;
  state_t [NumOutcomes-1:0] outcome;
  state_t                  state_next;

  // Reserve room for two lanes so that ready needs no look at this cycle's grants
  assign in_ready = enable && (count <= CountBits'(Depth - 2));

  // Pick the oldest and the oldest in another bank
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

  // Drop taken picks, close gaps and append lanes
  function automatic state_t compact(input logic take_first, input logic take_second);
    state_t               next;
    logic [CountBits-1:0] kept;
    logic [CountBits-1:0] second_place;
    next.entry = entry;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      int unsigned from;
      from = slot + 32'(take_first);
      if (take_second && (from >= 32'(second))) begin
        from++;
      end
      if (from < Depth) begin
        next.entry[slot] = entry[from];
      end
    end
    kept         = count - CountBits'(take_first) - CountBits'(take_second);
    second_place = kept + CountBits'(in_valid[0]);
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (in_ready && in_valid[0] && (CountBits'(slot) == kept)) begin
        next.entry[slot] = in_rel[0];
      end
      if (in_ready && in_valid[1] && (CountBits'(slot) == second_place)) begin
        next.entry[slot] = in_rel[1];
      end
    end
    next.count = kept + CountBits'(in_ready && in_valid[0]) + CountBits'(in_ready && in_valid[1]);
    return next;
  endfunction

  // Form the state for every grant outcome ahead of the grants, which arrive late from the
  // bank arbiters. The grants then only select one of the four.
  always_comb begin
    for (int unsigned grants = 0; grants < NumOutcomes; grants++) begin
      outcome[grants] = compact(grants[0], grants[1]);
    end
  end

  assign state_next = outcome[pick_grant];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= state_next.count;
    end
  end

  always_ff @(posedge clk) begin
    entry <= state_next.entry;
  end

`ifndef SYNTHESIS
  // Checks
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
