// Release unit of one bank

module krn_rel_unit #(
    parameter int unsigned Rows = 4096,
    parameter int unsigned CopyBits = 5,
    parameter type rel_t = logic,
    parameter type free_evt_t = logic,
    localparam int unsigned RowBits = (Rows <= 1) ? 1 : $clog2(Rows)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // count RAM clear after reset
    input  logic                    clear_valid,
    input  logic      [RowBits-1:0] clear_row,
    // release from the crossbar
    input  logic                    in_valid,
    // The queue field is used by the top for queue depths, not here.
    // verilator lint_off UNUSEDSIGNAL
    input  rel_t                    in_rel,
    // verilator lint_on UNUSEDSIGNAL
    // freed row
    output logic                    free_valid,
    output logic      [RowBits-1:0] free_row,
    output logic                    free_evt_valid,
    output free_evt_t               free_evt
);

  logic                     read_valid;
  logic      [ RowBits-1:0] read_row;
  logic                     count_valid;
  logic      [ RowBits-1:0] count_row;
  logic      [CopyBits-1:0] count_copies;
  logic                     count_discard;
  free_evt_t                count_evt;
  free_evt_t                read_evt;
  logic      [CopyBits-1:0] read_copies;
  logic                     read_discard;
  logic      [CopyBits-1:0] ram_count;
  logic      [CopyBits-1:0] old_count;
  logic      [CopyBits-1:0] new_count;
  logic                     last_copy;
  logic                     write_back;
  logic                     fwd_valid;
  logic      [ RowBits-1:0] fwd_row;
  logic      [CopyBits-1:0] fwd_count;

  // stage the release and read its count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid  <= 1'b0;
      count_valid <= 1'b0;
    end else begin
      read_valid  <= in_valid;
      count_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_row       <= in_rel.addr.row;
    read_copies    <= CopyBits'(in_rel.copies);
    read_discard   <= in_rel.discard;
    read_evt.iport <= in_rel.iport;
    read_evt.group <= in_rel.group;
    count_row      <= read_row;
    count_copies   <= read_copies;
    count_discard  <= read_discard;
    count_evt      <= read_evt;
  end

  // A release of the same row in the previous cycle wrote its count while this
  // one was reading the RAM, so the RAM data is stale and the written value is used.
  assign old_count = (fwd_valid && (fwd_row == count_row)) ? fwd_count : ram_count;
  assign new_count = old_count + 1'b1;
  assign last_copy = count_discard || (count_copies <= CopyBits'(1)) || (new_count == count_copies);
  assign write_back = count_valid && !count_discard && (count_copies > CopyBits'(1));

  krn_ram_1r1w #(
      .Depth(Rows),
      .Width(CopyBits)
  ) u_count_ram (
      .clk    (clk),
      .wr_en  (clear_valid || write_back),
      .wr_addr(clear_valid ? clear_row : count_row),
      .wr_data((clear_valid || last_copy) ? '0 : new_count),
      .rd_en  (read_valid),
      .rd_addr(read_row),
      .rd_data(ram_count)
  );

  // keep the last write for forwarding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid <= 1'b0;
    end else begin
      fwd_valid <= write_back;
    end
  end

  always_ff @(posedge clk) begin
    fwd_row   <= count_row;
    fwd_count <= last_copy ? '0 : new_count;
  end

  // free on the last copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid     <= 1'b0;
      free_evt_valid <= 1'b0;
    end else begin
      free_valid     <= count_valid && last_copy;
      free_evt_valid <= count_valid && last_copy;
    end
  end

  always_ff @(posedge clk) begin
    free_row <= count_row;
    free_evt <= count_evt;
  end

`ifndef SYNTHESIS
  // checks
  property p_no_release_during_clear;
    @(posedge clk) disable iff (!rst_n) clear_valid |-> !in_valid && !read_valid && !count_valid;
  endproperty
  property p_copies_nonzero;
    @(posedge clk) disable iff (!rst_n) count_valid && !count_discard |-> (count_copies != '0);
  endproperty
  property p_count_below_copies;
    @(posedge clk) disable iff (!rst_n)
      count_valid && !count_discard |-> (old_count < count_copies);
  endproperty
  property p_discard_count_clear;
    @(posedge clk) disable iff (!rst_n) count_valid && count_discard |-> (old_count == '0);
  endproperty
  a_no_release_during_clear :
  assert property (p_no_release_during_clear);
  a_copies_nonzero :
  assert property (p_copies_nonzero);
  a_count_below_copies :
  assert property (p_count_below_copies);
  a_discard_count_clear :
  assert property (p_discard_count_clear);
`endif

endmodule
