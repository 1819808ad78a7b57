// Free row list of one link half

module krn_free_list #(
    parameter int unsigned Depth = 2048,
    localparam int unsigned EntryBits = (Depth <= 1) ? 1 : $clog2(Depth),
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 push,
    input  logic [EntryBits-1:0] push_entry,
    input  logic                 pop,
    output logic                 head_valid,
    output logic [EntryBits-1:0] head_entry,
    output logic [CountBits-1:0] count
);

  // Three prefetched entries let the RAM read be issued without looking at
  // this cycle's pop, which keeps the allocator decision off the read path.
  localparam int unsigned Prefetch = 3;
  localparam int unsigned PrefetchBits = 2;

  logic [   EntryBits-1:0] wr_ptr;
  logic [   EntryBits-1:0] rd_ptr;
  logic [   CountBits-1:0] ram_count;
  logic                    rd_pending;
  logic                    rd_issue;
  logic [   EntryBits-1:0] rd_data;
  logic [   EntryBits-1:0] ahead       [Prefetch];
  logic [PrefetchBits-1:0] ahead_count;
  logic [PrefetchBits-1:0] kept_count;

  assign head_valid = (ahead_count != '0);
  assign head_entry = ahead[0];

  // issue a read while the prefetch stage has room
  assign rd_issue   = (ram_count != '0) && ((32'(ahead_count) + 32'(rd_pending)) < Prefetch);

  krn_ram_1r1w #(
      .Depth(Depth),
      .Width(EntryBits)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr),
      .wr_data(push_entry),
      .rd_en  (rd_issue),
      .rd_addr(rd_ptr),
      .rd_data(rd_data)
  );

  // track RAM pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr     <= '0;
      rd_ptr     <= '0;
      ram_count  <= '0;
      rd_pending <= 1'b0;
      count      <= '0;
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (rd_issue) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      ram_count  <= ram_count + CountBits'(push) - CountBits'(rd_issue);
      rd_pending <= rd_issue;
      count      <= count + CountBits'(push) - CountBits'(pop);
    end
  end

  // shift out the head and append read data
  assign kept_count = ahead_count - PrefetchBits'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_count <= '0;
    end else begin
      ahead_count <= kept_count + PrefetchBits'(rd_pending);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < Prefetch; slot++) begin
      if (rd_pending && (PrefetchBits'(slot) == kept_count)) begin
        ahead[slot] <= rd_data;
      end else if (pop && (slot + 1 < Prefetch)) begin
        ahead[slot] <= ahead[slot+1];
      end
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_pop_needs_head;
    @(posedge clk) disable iff (!rst_n) pop |-> head_valid;
  endproperty
  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n) push |-> (count < CountBits'(Depth)) || pop;
  endproperty
  property p_count_matches;
    @(posedge clk) disable iff (!rst_n)
      count == ram_count + CountBits'(rd_pending) + CountBits'(ahead_count);
  endproperty
  property p_ahead_bounded;
    @(posedge clk) disable iff (!rst_n) (32'(ahead_count) + 32'(rd_pending)) <= Prefetch;
  endproperty
  a_pop_needs_head :
  assert property (p_pop_needs_head);
  a_no_overflow :
  assert property (p_no_overflow);
  a_count_matches :
  assert property (p_count_matches);
  a_ahead_bounded :
  assert property (p_ahead_bounded);

  initial begin
    assert (Depth >= 2 && (Depth & (Depth - 1)) == 0)
    else $fatal(1, "krn_free_list depth must be a power of two");
  end
`endif

endmodule
