// Simple dual-port RAM wrapper

module krn_ram_1r1w #(
  parameter int unsigned Depth = 16,
  parameter int unsigned Width = 8,
  localparam int unsigned AddrBits = (Depth <= 1) ? 1 : $clog2(Depth)
) (
  input  logic                clk,
  input  logic                wr_en,
  input  logic [AddrBits-1:0] wr_addr,
  input  logic [Width-1:0]    wr_data,
  input  logic                rd_en,
  input  logic [AddrBits-1:0] rd_addr,
  output logic [Width-1:0]    rd_data
);

  logic [Width-1:0] mem [Depth];

  // write port
  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  // read port, old data on a same-address write
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_wr_addr_in_range;
    @(posedge clk) wr_en |-> (int'(wr_addr) < Depth);
  endproperty
  property p_rd_addr_in_range;
    @(posedge clk) rd_en |-> (int'(rd_addr) < Depth);
  endproperty
  a_wr_addr_in_range: assert property (p_wr_addr_in_range);
  a_rd_addr_in_range: assert property (p_rd_addr_in_range);
`endif

endmodule
