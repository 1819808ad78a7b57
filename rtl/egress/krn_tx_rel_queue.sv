// Transmit release queue

module krn_tx_rel_queue #(
    parameter type rel_t = logic,
    parameter int unsigned Depth = 256,
    parameter int unsigned ClaimBits = 8,
    localparam int unsigned PtrBits = $clog2(Depth),
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // room claimed by a frame at its start
    input  logic                 claim_valid,
    input  logic [ClaimBits-1:0] claim_cells,
    output logic [CountBits-1:0] room,
    // one release per cycle in
    input  logic                 push,
    input  rel_t                 push_rel,
    // the two oldest out
    output logic [          1:0] rel_valid,
    output rel_t [          1:0] rel,
    input  logic                 rel_ready
);

  localparam int unsigned Front = 4;
  localparam int unsigned FrontBits = $clog2(Front + 1);
  localparam int unsigned HalfDepth = Depth / 2;
  localparam int unsigned HalfBits = PtrBits - 1;
  localparam int unsigned RelBits = $bits(rel_t);

  logic [  PtrBits-1:0]               wr_ptr;
  logic [  PtrBits-1:0]               rd_ptr;
  logic [  PtrBits-1:0]               rd_next;
  logic [CountBits-1:0]               stored;
  logic [          1:0]               reads;
  logic [          1:0]               inflight;
  logic                               first_odd;
  logic [FrontBits-1:0]               front_count;
  logic [FrontBits-1:0]               kept;
  logic [FrontBits:0]                 space;
  logic [          1:0]               taken;
  rel_t [    Front-1:0]               front;
  rel_t [    Front-1:0]               front_next;
  rel_t [          1:0]               arrive;
  logic [          1:0]               ram_wr_en;
  logic [          1:0]               ram_rd_en;
  logic [          1:0][HalfBits-1:0] ram_rd_addr;
  logic [          1:0][ RelBits-1:0] ram_rd_data;

  // Pointers wrap by overflow, so the depth must be a power of two.
  if ((Depth & (Depth - 1)) != 0) begin : g_size_check
    $error("Depth must be a power of two");
  end

  // offer the two oldest
  assign rel_valid[0] = front_count != '0;
  assign rel_valid[1] = front_count > FrontBits'(1);
  assign rel[0]       = front[0];
  assign rel[1]       = front[1];
  assign taken        = rel_ready ? (rel_valid[1] ? 2'd2 : {1'b0, rel_valid[0]}) : 2'd0;

  // Even and odd entries sit in separate RAMs, so the two oldest can be read in one cycle.
  for (genvar half = 0; half < 2; half++) begin : g_ram
    krn_ram_1r1w #(
        .Depth(HalfDepth),
        .Width(RelBits)
    ) u_ram (
        .clk    (clk),
        .wr_en  (ram_wr_en[half]),
        .wr_addr(wr_ptr[PtrBits-1:1]),
        .wr_data(push_rel),
        .rd_en  (ram_rd_en[half]),
        .rd_addr(ram_rd_addr[half]),
        .rd_data(ram_rd_data[half])
    );

    assign ram_wr_en[half] = push && (wr_ptr[0] == 1'(half));
  end

  // read ahead into the front while it has room
  assign space   = (FrontBits + 1)'(Front) - (FrontBits + 1)'(front_count)
      + (FrontBits + 1)'(taken) - (FrontBits + 1)'(inflight);
  assign rd_next = rd_ptr + PtrBits'(1);

  always_comb begin
    if ((stored >= CountBits'(2)) && (space >= (FrontBits + 1)'(2))) begin
      reads = 2'd2;
    end else if ((stored != '0) && (space != '0)) begin
      reads = 2'd1;
    end else begin
      reads = 2'd0;
    end
    ram_rd_en   = '0;
    ram_rd_addr = '0;
    if (reads != '0) begin
      ram_rd_en[rd_ptr[0]]   = 1'b1;
      ram_rd_addr[rd_ptr[0]] = rd_ptr[PtrBits-1:1];
    end
    if (reads == 2'd2) begin
      ram_rd_en[rd_next[0]]   = 1'b1;
      ram_rd_addr[rd_next[0]] = rd_next[PtrBits-1:1];
    end
  end

  // take reads in entry order
  assign arrive[0] = rel_t'(ram_rd_data[first_odd]);
  assign arrive[1] = rel_t'(ram_rd_data[!first_odd]);

  // drop taken entries and append arrivals
  assign kept = front_count - FrontBits'(taken);

  always_comb begin
    front_next = front;
    for (int slot = 0; slot < Front; slot++) begin
      if (slot + int'(taken) < Front) begin
        front_next[slot] = front[slot+int'(taken)];
      end
    end
    if (inflight != '0) begin
      front_next[kept[1:0]] = arrive[0];
    end
    if (inflight == 2'd2) begin
      front_next[kept[1:0]+2'd1] = arrive[1];
    end
  end

  always_ff @(posedge clk) begin
    front <= front_next;
  end

  // pointers, counts and room
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr      <= '0;
      rd_ptr      <= '0;
      stored      <= '0;
      inflight    <= '0;
      first_odd   <= 1'b0;
      front_count <= '0;
      room        <= CountBits'(Depth);
    end else begin
      wr_ptr      <= wr_ptr + PtrBits'(push);
      rd_ptr      <= rd_ptr + PtrBits'(reads);
      stored      <= stored + CountBits'(push) - CountBits'(reads);
      inflight    <= reads;
      first_odd   <= rd_ptr[0];
      front_count <= kept + FrontBits'(inflight);
      room        <= room + CountBits'(taken) - (claim_valid ? CountBits'(claim_cells) : '0);
    end
  end

`ifndef SYNTHESIS
  // checks
  logic [CountBits:0] held;

  assign held = (CountBits + 1)'(stored) + (CountBits + 1)'(inflight) + (CountBits + 1)'(front_count);

  property p_claim_fits;
    @(posedge clk) disable iff (!rst_n) claim_valid |-> (CountBits'(claim_cells) <= room);
  endproperty
  // A frame whose first beat ends a cell pushes in the cycle of its own claim, before the
  // claim has left room.
  property p_push_claimed;
    @(posedge clk) disable iff (!rst_n)
      push |-> (held + (CountBits + 1)'(room))
          < ((CountBits + 1)'(Depth) + (claim_valid ? (CountBits + 1)'(claim_cells) : '0));
  endproperty
  property p_accounted;
    @(posedge clk) disable iff (!rst_n) (held + (CountBits + 1)'(room)) <= (CountBits + 1)'(Depth);
  endproperty
  property p_front_bounded;
    @(posedge clk) disable iff (!rst_n) (front_count + FrontBits'(inflight)) <= FrontBits'(Front);
  endproperty
  a_claim_fits :
  assert property (p_claim_fits);
  a_push_claimed :
  assert property (p_push_claimed);
  a_accounted :
  assert property (p_accounted);
  a_front_bounded :
  assert property (p_front_bounded);
`endif

endmodule
