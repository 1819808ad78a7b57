// Ingress cell FIFO in RAM

module krn_ingress_cell_fifo #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 32,
    localparam int unsigned PtrBits = (Depth <= 1) ? 1 : $clog2(Depth),
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  data_t                 in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output data_t                 out_data,
    output logic  [CountBits-1:0] count
);

  localparam int unsigned Width = $bits(data_t);
  localparam int unsigned StageDepth = 4;
  localparam int unsigned StageCountBits = $clog2(StageDepth + 1);

  logic                      push;
  logic                      pop;
  logic [       PtrBits-1:0] wr_ptr;
  logic [       PtrBits-1:0] rd_ptr;
  logic [     CountBits-1:0] unread;
  logic                      read;
  logic                      read_q;
  logic [         Width-1:0] read_data;
  logic [StageCountBits-1:0] stage_count;
  logic                      stage_ready;

  assign in_ready = (count < CountBits'(Depth));
  assign push     = in_valid && in_ready;
  assign pop      = out_valid && out_ready;

  // Keep the output stage topped up without looking at this cycle's pop
  assign read     = (unread != '0) && ((32'(stage_count) + 32'(read_q)) < StageDepth);

  krn_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr),
      .wr_data(in_data),
      .rd_en  (read),
      .rd_addr(rd_ptr),
      .rd_data(read_data)
  );

  // Advance pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      unread <= '0;
      read_q <= 1'b0;
      count  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == PtrBits'(Depth - 1)) ? '0 : wr_ptr + 1'b1;
      end
      if (read) begin
        rd_ptr <= (rd_ptr == PtrBits'(Depth - 1)) ? '0 : rd_ptr + 1'b1;
      end
      unread <= unread + CountBits'(push) - CountBits'(read);
      read_q <= read;
      count  <= count + CountBits'(push) - CountBits'(pop);
    end
  end

  krn_fifo #(
      .data_t(data_t),
      .Depth (StageDepth)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (read_q),
      .in_ready (stage_ready),
      .in_data  (data_t'(read_data)),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (stage_count)
  );

`ifndef SYNTHESIS
  // checks
  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n) in_valid |-> in_ready;
  endproperty
  property p_stage_room;
    @(posedge clk) disable iff (!rst_n) read_q |-> stage_ready;
  endproperty
  property p_unread_bounded;
    @(posedge clk) disable iff (!rst_n) unread <= count;
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);
  a_stage_room :
  assert property (p_stage_room);
  a_unread_bounded :
  assert property (p_unread_bounded);
`endif

endmodule
