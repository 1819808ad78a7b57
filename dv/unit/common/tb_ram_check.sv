// RAM wrapper check at one size

module tb_ram_check #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 64,
  parameter int unsigned Steps = 3000
) (
  input  logic        clk,
  input  logic        start,
  output logic        done,
  output int unsigned errors
);

  localparam int unsigned AddrBits = (Depth <= 1) ? 1 : $clog2(Depth);

  logic                wr_en;
  logic [AddrBits-1:0] wr_addr;
  logic [Width-1:0]    wr_data;
  logic                rd_en;
  logic [AddrBits-1:0] rd_addr;
  logic [Width-1:0]    rd_data;

  krn_ram_1r1w #(
    .Depth(Depth),
    .Width(Width)
  ) u_ram (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  initial begin
    logic [Width-1:0] model[Depth];
    logic [Width-1:0] expected;

    done    = 1'b0;
    errors  = 0;
    wr_en   = 1'b0;
    rd_en   = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    wait (start);

    // fill every word
    for (int word = 0; word < Depth; word++) begin
      @(negedge clk);
      wr_en       = 1'b1;
      wr_addr     = AddrBits'(word);
      wr_data     = random_word();
      model[word] = wr_data;
    end

    // random traffic, same-address reads and idle reads
    expected = '0;
    for (int step = 0; step < Steps; step++) begin
      @(negedge clk);
      wr_en   = 1'($urandom_range(1, 0));
      wr_addr = AddrBits'($urandom_range(Depth - 1, 0));
      wr_data = random_word();
      rd_en   = (step == 0) || ($urandom_range(3, 0) != 0);
      rd_addr = (step % 3 == 0) ? wr_addr : AddrBits'($urandom_range(Depth - 1, 0));
      if (rd_en) expected = model[rd_addr];
      @(posedge clk);
      if (wr_en) model[wr_addr] = wr_data;
      #1;
      if (rd_data !== expected) begin
        errors++;
        $display("FAIL: RAM %0dx%0d step %0d read %h, expected %h", Depth, Width, step, rd_data,
                 expected);
      end
    end
    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    done  = 1'b1;
  end

endmodule
