// Show-ahead FIFO in flops

module krn_fifo #(
  parameter type data_t = logic,
  parameter int unsigned Depth = 4,
  localparam int unsigned PtrBits = (Depth <= 1) ? 1 : $clog2(Depth),
  localparam int unsigned CountBits = $clog2(Depth + 1)
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 flush,
  input  logic                 in_valid,
  output logic                 in_ready,
  input  data_t                in_data,
  output logic                 out_valid,
  input  logic                 out_ready,
  output data_t                out_data,
  output logic [CountBits-1:0] count
);

  data_t              store [Depth];
  logic [PtrBits-1:0] wr_ptr;
  logic [PtrBits-1:0] rd_ptr;
  logic               push;
  logic               pop;

  assign in_ready  = (count < CountBits'(Depth));
  assign out_valid = (count != '0);
  assign out_data  = store[rd_ptr];
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  // pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else if (flush) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == PtrBits'(Depth - 1)) ? '0 : wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= (rd_ptr == PtrBits'(Depth - 1)) ? '0 : rd_ptr + 1'b1;
      end
      count <= count + CountBits'(push) - CountBits'(pop);
    end
  end

  // storage
  always_ff @(posedge clk) begin
    if (push) begin
      store[wr_ptr] <= in_data;
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_count_bounded;
    @(posedge clk) disable iff (!rst_n) count <= CountBits'(Depth);
  endproperty
  property p_out_stable;
    @(posedge clk) disable iff (!rst_n || flush)
      out_valid && !out_ready |=> out_valid && (out_data == $past(out_data));
  endproperty
  a_count_bounded: assert property (p_count_bounded);
  a_out_stable: assert property (p_out_stable);
`endif

endmodule
