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

  function automatic int unsigned pick_shape();
    longint unsigned best_area;
    longint unsigned area;
    int unsigned     tiles;
    int unsigned     best;
    best      = 0;
    best_area = '1;
    for (int shape = 0; shape < NumShapes; shape++) begin
      tiles = ((Depth + ShapeDepth[shape] - 1) / ShapeDepth[shape])
            * ((Width + ShapeWidth[shape] - 1) / ShapeWidth[shape]);
      area  = ShapeArea[shape] * 64'(tiles);
      if (area < best_area) begin
        best      = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

`ifdef KRN_RAM_MACROS
  localparam bit UseMacros = (Depth * Width > MaxFlopBits);
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macros
    localparam int unsigned Shape = pick_shape();
    localparam int unsigned MacroDepth = ShapeDepth[Shape];
    localparam int unsigned MacroWidth = ShapeWidth[Shape];
    localparam int unsigned WordBits = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowBits = (Rows <= 1) ? 1 : $clog2(Rows);
    localparam int unsigned FullBits = RowBits + WordBits;

    logic [       FullBits-1:0] wr_full;
    logic [       FullBits-1:0] rd_full;
    logic [        RowBits-1:0] wr_row;
    logic [        RowBits-1:0] rd_row;
    logic [Cols*MacroWidth-1:0] wr_padded;
    logic [Cols*MacroWidth-1:0] row_data  [Rows];

    // split the address into tile row and word
    assign wr_full   = FullBits'(wr_addr);
    assign rd_full   = FullBits'(rd_addr);
    assign wr_row    = wr_full[FullBits-1:WordBits];
    assign rd_row    = rd_full[FullBits-1:WordBits];
    assign wr_padded = (Cols * MacroWidth)'(wr_data);

    // tile in depth and width
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      assign row_wr_en = wr_en && (wr_row == RowBits'(row));
      assign row_rd_en = rd_en && (rd_row == RowBits'(row));

      for (genvar col = 0; col < Cols; col++) begin : g_col
        logic [MacroWidth-1:0] tile_wr_data;
        logic [MacroWidth-1:0] tile_rd_data;

        assign tile_wr_data = wr_padded[col*MacroWidth+:MacroWidth];
        assign row_data[row][col*MacroWidth+:MacroWidth] = tile_rd_data;

        if (Shape == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (row_rd_en),
            .raddr_in (rd_full[WordBits-1:0]),
            .rdata_out(tile_rd_data),
            .wclk     (clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_full[WordBits-1:0]),
            .wdata_in (tile_wr_data),
            .wmask_in ('1)
          );
        end else if (Shape == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_rd_en),
            .raddr_in (rd_full[WordBits-1:0]),
            .rdata_out(tile_rd_data),
            .wclk     (clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_full[WordBits-1:0]),
            .wdata_in (tile_wr_data),
            .wmask_in ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_rd_en),
            .raddr_in (rd_full[WordBits-1:0]),
            .rdata_out(tile_rd_data),
            .wclk     (clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_full[WordBits-1:0]),
            .wdata_in (tile_wr_data),
            .wmask_in ('1)
          );
        end
      end
    end

    // The macros hold rdata_out while ren_in is low, so the row of the last read still shows
    // the read data when rd_en is low.
    if (Rows == 1) begin : g_one_row
      assign rd_data = row_data[0][Width-1:0];
    end else begin : g_row_mux
      logic [RowBits-1:0] rd_row_q;

      // keep the row of the last read
      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_data = row_data[rd_row_q][Width-1:0];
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
