// Transmit release queue

module krn_tx_rel_queue #(
    parameter type rel_t = logic,
    parameter int unsigned Depth = 8,
    localparam int unsigned PtrBits = $clog2(Depth),
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 push,
    input  rel_t                 push_rel,
    output logic [CountBits-1:0] count,
    output logic [          1:0] rel_valid,
    output rel_t [          1:0] rel,
    input  logic                 rel_ready
);

  rel_t [  Depth-1:0] store;
  logic [PtrBits-1:0] wr_ptr;
  logic [PtrBits-1:0] rd_ptr;
  logic [        1:0] taken;

  // Pointers wrap by overflow, so the depth must be a power of two.
  if ((Depth & (Depth - 1)) != 0) begin : g_size_check
    $error("Depth must be a power of two");
  end

  // offer the two oldest
  assign rel_valid[0] = count != '0;
  assign rel_valid[1] = count > CountBits'(1);
  assign rel[0]       = store[rd_ptr];
  assign rel[1]       = store[rd_ptr+PtrBits'(1)];
  assign taken        = rel_ready ? (rel_valid[1] ? 2'd2 : {1'b0, rel_valid[0]}) : 2'd0;

  always_ff @(posedge clk) begin
    if (push) begin
      store[wr_ptr] <= push_rel;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      wr_ptr <= wr_ptr + PtrBits'(push);
      rd_ptr <= rd_ptr + PtrBits'(taken);
      count  <= count + CountBits'(push) - CountBits'(taken);
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n) push |-> (count < CountBits'(Depth)) || rel_ready;
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);
`endif

endmodule
