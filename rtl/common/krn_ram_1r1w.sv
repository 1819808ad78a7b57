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

  // fakeregfile shapes (depth, width, area in 0.001 um2)
  localparam int unsigned MaxFlopBits = 4096;
  localparam int unsigned NumShapes = 3;
  localparam int unsigned ShapeDepth[NumShapes] = '{32, 64, 128};
  localparam int unsigned ShapeWidth[NumShapes] = '{46, 64, 64};
  localparam longint unsigned ShapeArea[NumShapes] = '{82413, 229324, 275188};

  // words per macro line, a power of two, for words of at most half the macro width
  function automatic int unsigned lanes_of(logic [1:0] shape);
    int unsigned lanes;
    lanes = 1;
    while (2 * lanes * Width <= ShapeWidth[shape]) begin
      lanes = 2 * lanes;
    end
    return lanes;
  endfunction

  function automatic int unsigned tiles_of(logic [1:0] shape);
    int unsigned lines;
    lines = (Depth + lanes_of(shape) - 1) / lanes_of(shape);
    return ((lines + ShapeDepth[shape] - 1) / ShapeDepth[shape])
         * ((Width + ShapeWidth[shape] - 1) / ShapeWidth[shape]);
  endfunction

  function automatic int unsigned pick_shape();
    longint unsigned best_area;
    longint unsigned area;
    int unsigned     best;
    best      = 0;
    best_area = '1;
    for (int shape = 0; shape < NumShapes; shape++) begin
      area = ShapeArea[shape] * 64'(tiles_of(2'(shape)));
      if (area < best_area) begin
        best      = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

`ifdef KRN_RAM_MACROS
  localparam bit MacrosEnabled = 1'b1;
`else
  localparam bit MacrosEnabled = 1'b0;
`endif
  localparam bit UseMacros = MacrosEnabled && (Depth * Width > MaxFlopBits);

  if (UseMacros) begin : g_macros
    localparam int unsigned Shape = pick_shape();
    localparam int unsigned MacroDepth = ShapeDepth[Shape];
    localparam int unsigned MacroWidth = ShapeWidth[Shape];
    localparam int unsigned Lanes = lanes_of(2'(Shape));
    localparam int unsigned LaneBits = $clog2(Lanes);
    localparam int unsigned Lines = (Depth + Lanes - 1) / Lanes;
    localparam int unsigned WordBits = $clog2(MacroDepth);
    localparam int unsigned Rows = (Lines + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowBits = (Rows <= 1) ? 1 : $clog2(Rows);
    localparam int unsigned FullBits = RowBits + WordBits + LaneBits;
    localparam int unsigned LineBits = Cols * MacroWidth;

    logic [FullBits-1:0] wr_full;
    logic [FullBits-1:0] rd_full;
    logic [ RowBits-1:0] wr_row;
    logic [ RowBits-1:0] rd_row;
    logic [WordBits-1:0] wr_word;
    logic [WordBits-1:0] rd_word;
    logic [LineBits-1:0] wr_line;
    logic [LineBits-1:0] wr_mask;
    logic [LineBits-1:0] line_data[Rows];
    // Padding bits above the last word are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LineBits-1:0] rd_line;
    /* verilator lint_on UNUSEDSIGNAL */

    // split the address into tile row, word and lane
    assign wr_full = FullBits'(wr_addr);
    assign rd_full = FullBits'(rd_addr);
    assign wr_row  = wr_full[FullBits-1-:RowBits];
    assign rd_row  = rd_full[FullBits-1-:RowBits];
    assign wr_word = wr_full[LaneBits+:WordBits];
    assign rd_word = rd_full[LaneBits+:WordBits];

    // tile in depth and width
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      assign row_wr_en = wr_en && (wr_row == RowBits'(row));
      assign row_rd_en = rd_en && (rd_row == RowBits'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        logic [MacroWidth-1:0] tile_wr_data;
        logic [MacroWidth-1:0] tile_wr_mask;
        logic [MacroWidth-1:0] tile_rd_data;

        assign tile_wr_data = wr_line[col*MacroWidth+:MacroWidth];
        assign tile_wr_mask = wr_mask[col*MacroWidth+:MacroWidth];
        assign line_data[row][col*MacroWidth+:MacroWidth] = tile_rd_data;

        if (Shape == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (row_rd_en),
            .raddr_in (rd_word),
            .rdata_out(tile_rd_data),
            .wclk     (clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_word),
            .wdata_in (tile_wr_data),
            .wmask_in (tile_wr_mask)
          );
        end else if (Shape == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_rd_en),
            .raddr_in (rd_word),
            .rdata_out(tile_rd_data),
            .wclk     (clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_word),
            .wdata_in (tile_wr_data),
            .wmask_in (tile_wr_mask)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_rd_en),
            .raddr_in (rd_word),
            .rdata_out(tile_rd_data),
            .wclk     (clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_word),
            .wdata_in (tile_wr_data),
            .wmask_in (tile_wr_mask)
          );
        end
      end
    end

    // The macros hold rdata_out while ren_in is low, so the row of the last read still shows
    // the read data when rd_en is low.
    if (Rows == 1) begin : g_one_row
      assign rd_line = line_data[0];
    end else begin : g_row_mux
      logic [RowBits-1:0] rd_row_q;

      // keep the row of the last read
      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_line = line_data[rd_row_q];
    end

    // Narrow words share a macro line, written through the bit mask of their lane, so a write
    // never disturbs the other words of its line.
    if (Lanes == 1) begin : g_one_lane
      assign wr_line = LineBits'(wr_data);
      assign wr_mask = '1;
      assign rd_data = rd_line[Width-1:0];
    end else begin : g_lanes
      logic [LaneBits-1:0] wr_lane;
      logic [LaneBits-1:0] rd_lane;
      logic [LaneBits-1:0] rd_lane_q;

      assign wr_lane = wr_full[LaneBits-1:0];
      assign rd_lane = rd_full[LaneBits-1:0];
      assign wr_line = LineBits'({Lanes{wr_data}});
      assign wr_mask = LineBits'({Width{1'b1}}) << (wr_lane * Width);

      // keep the lane of the last read
      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_lane_q <= rd_lane;
        end
      end

      assign rd_data = rd_line[rd_lane_q*Width+:Width];
    end
  end else begin : g_array
    logic [Width-1:0] mem[Depth];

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
