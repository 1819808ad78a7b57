// Common parts testbench

module tb_common;
  import krn_pkg::*;

  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned FifoDepth = 5;
  localparam int unsigned NumReq = 5;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "FAIL: cycle watchdog at %0d", cycle);
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("FAIL: %s", what);
    end
  endtask

  // reset synchronizer
  logic async_rst_n;
  logic sync_rst_n;

  krn_reset_sync u_reset_sync (
    .clk       (clk),
    .rst_n     (async_rst_n),
    .rst_sync_n(sync_rst_n)
  );

  // FIFO
  typedef logic [11:0] word_t;
  logic                       fifo_flush;
  logic                       fifo_in_valid;
  logic                       fifo_in_ready;
  word_t                      fifo_in_data;
  logic                       fifo_out_valid;
  logic                       fifo_out_ready;
  word_t                      fifo_out_data;
  logic [$clog2(FifoDepth+1)-1:0] fifo_count;

  krn_fifo #(
    .data_t(word_t),
    .Depth (FifoDepth)
  ) u_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (fifo_flush),
    .in_valid (fifo_in_valid),
    .in_ready (fifo_in_ready),
    .in_data  (fifo_in_data),
    .out_valid(fifo_out_valid),
    .out_ready(fifo_out_ready),
    .out_data (fifo_out_data),
    .count    (fifo_count)
  );

  // arbiter
  logic [NumReq-1:0]         arb_req;
  word_t                     arb_data [NumReq];
  logic [NumReq-1:0]         arb_grant;
  logic                      arb_valid;
  logic                      arb_ready;
  word_t                     arb_out;
  logic [$clog2(NumReq)-1:0] arb_idx;

  krn_rr_arb #(
    .data_t(word_t),
    .NumReq(NumReq)
  ) u_arb (
    .clk      (clk),
    .rst_n    (rst_n),
    .req      (arb_req),
    .req_data (arb_data),
    .grant    (arb_grant),
    .out_valid(arb_valid),
    .out_ready(arb_ready),
    .out_data (arb_out),
    .out_idx  (arb_idx)
  );

  // RAM
  logic        ram_wr_en;
  logic [3:0]  ram_wr_addr;
  logic [15:0] ram_wr_data;
  logic        ram_rd_en;
  logic [3:0]  ram_rd_addr;
  logic [15:0] ram_rd_data;

  krn_ram_1r1w #(
    .Depth(16),
    .Width(16)
  ) u_ram (
    .clk    (clk),
    .wr_en  (ram_wr_en),
    .wr_addr(ram_wr_addr),
    .wr_data(ram_wr_data),
    .rd_en  (ram_rd_en),
    .rd_addr(ram_rd_addr),
    .rd_data(ram_rd_data)
  );

  // RAMs past the flop limit, one per macro shape and two with narrow words
  localparam int unsigned NumBigRams = 5;
  logic                  big_ram_start;
  logic [NumBigRams-1:0] big_ram_done;
  int unsigned           big_ram_errors[NumBigRams];

  tb_ram_check #(
    .Depth(300),
    .Width(100)
  ) u_ram_300x100 (
    .clk   (clk),
    .start (big_ram_start),
    .done  (big_ram_done[0]),
    .errors(big_ram_errors[0])
  );

  tb_ram_check #(
    .Depth(40),
    .Width(120)
  ) u_ram_40x120 (
    .clk   (clk),
    .start (big_ram_start),
    .done  (big_ram_done[1]),
    .errors(big_ram_errors[1])
  );

  tb_ram_check #(
    .Depth(32),
    .Width(140)
  ) u_ram_32x140 (
    .clk   (clk),
    .start (big_ram_start),
    .done  (big_ram_done[2]),
    .errors(big_ram_errors[2])
  );

  tb_ram_check #(
    .Depth(600),
    .Width(20)
  ) u_ram_600x20 (
    .clk   (clk),
    .start (big_ram_start),
    .done  (big_ram_done[3]),
    .errors(big_ram_errors[3])
  );

  tb_ram_check #(
    .Depth(1001),
    .Width(10)
  ) u_ram_1001x10 (
    .clk   (clk),
    .start (big_ram_start),
    .done  (big_ram_done[4]),
    .errors(big_ram_errors[4])
  );

  // LFSR
  logic        lfsr_load;
  logic [31:0] lfsr_seed;
  logic        lfsr_step;
  logic [31:0] lfsr_state;
  logic [31:0] lfsr_next;

  krn_lfsr u_lfsr (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (lfsr_load),
    .seed      (lfsr_seed),
    .step      (lfsr_step),
    .state     (lfsr_state),
    .state_next(lfsr_next)
  );

  // reference LFSR, one bit at a time from the polynomial x^32 + x^22 + x^2 + x + 1
  function automatic logic [31:0] lfsr_model(input logic [31:0] state);
    logic [31:0] value;
    logic        out_bit;
    out_bit = state[0];
    for (int i = 0; i < 31; i++) value[i] = state[i+1];
    value[31] = out_bit;
    value[21] = state[22] ^ out_bit;
    value[1]  = state[2] ^ out_bit;
    value[0]  = state[1] ^ out_bit;
    return value;
  endfunction

  initial begin
    word_t       fifo_model[$];
    int unsigned grants [NumReq];
    logic [15:0] ram_model [16];
    logic [31:0] lfsr_expect;

    errors        = 0;
    cycle         = 0;
    rst_n         = 1'b0;
    async_rst_n   = 1'b0;
    fifo_flush    = 1'b0;
    fifo_in_valid = 1'b0;
    fifo_in_data  = '0;
    fifo_out_ready = 1'b0;
    arb_req       = '0;
    arb_ready     = 1'b0;
    ram_wr_en     = 1'b0;
    ram_rd_en     = 1'b0;
    ram_wr_addr   = '0;
    ram_rd_addr   = '0;
    ram_wr_data   = '0;
    big_ram_start = 1'b0;
    lfsr_load     = 1'b0;
    lfsr_step     = 1'b0;
    lfsr_seed     = '0;
    for (int i = 0; i < NumReq; i++) arb_data[i] = word_t'(100 + i);
    repeat (3) @(posedge clk);

    // reset synchronizer releases two edges after the input
    $display("tb_common: reset synchronizer");
    check(!sync_rst_n, "sync reset held");
    @(negedge clk);
    async_rst_n = 1'b1;
    @(posedge clk);
    #1 check(!sync_rst_n, "sync reset after one edge");
    @(posedge clk);
    #1 check(sync_rst_n, "sync reset released after two edges");
    @(negedge clk);
    async_rst_n = 1'b0;
    #1 check(!sync_rst_n, "sync reset asserted at once");
    @(negedge clk);
    async_rst_n = 1'b1;
    rst_n       = 1'b1;

    // FIFO against a queue model with random stalls and flushes
    $display("tb_common: FIFO");
    for (int step = 0; step < 5000; step++) begin
      bit push;
      bit pop;
      @(negedge clk);
      check(fifo_count == fifo_model.size(), $sformatf("FIFO count %0d vs %0d", fifo_count,
                                                       fifo_model.size()));
      check(fifo_out_valid == (fifo_model.size() != 0), "FIFO out_valid");
      check(fifo_in_ready == (fifo_model.size() < FifoDepth), "FIFO in_ready");
      if (fifo_model.size() != 0) begin
        check(fifo_out_data == fifo_model[0], "FIFO data order");
      end
      fifo_flush     = ($urandom_range(199, 0) == 0);
      fifo_in_valid  = 1'($urandom_range(1, 0));
      fifo_in_data   = word_t'($urandom());
      fifo_out_ready = 1'($urandom_range(1, 0));
      push = fifo_in_valid && fifo_in_ready;
      pop  = fifo_out_valid && fifo_out_ready;
      @(posedge clk);
      if (fifo_flush) begin
        fifo_model.delete();
      end else begin
        if (pop) void'(fifo_model.pop_front());
        if (push) fifo_model.push_back(fifo_in_data);
      end
    end
    @(negedge clk);
    fifo_in_valid  = 1'b0;
    fifo_flush     = 1'b0;

    // arbiter grants only to requesters, one at a time, and fairly under full load
    $display("tb_common: round-robin arbiter");
    for (int i = 0; i < NumReq; i++) grants[i] = 0;
    for (int step = 0; step < 3000; step++) begin
      @(negedge clk);
      arb_req   = (step < 1000) ? '1 : NumReq'($urandom());
      arb_ready = (step < 1000) ? 1'b1 : 1'($urandom_range(1, 0));
      #1;
      check(arb_valid == (arb_req != '0), "arbiter valid");
      if (arb_valid) begin
        check(arb_req[arb_idx], "arbiter grant to a requester");
        check(arb_out == word_t'(100 + arb_idx), "arbiter payload");
      end
      check($onehot0(arb_grant), "arbiter one grant");
      if (step < 1000 && arb_valid) grants[arb_idx]++;
    end
    for (int i = 0; i < NumReq; i++) begin
      check(grants[i] == 1000 / NumReq, $sformatf("arbiter share of %0d: %0d", i, grants[i]));
    end
    @(negedge clk);
    arb_req = '0;

    // RAM with registered read and old data on a same-address write
    $display("tb_common: RAM");
    for (int i = 0; i < 16; i++) begin
      @(negedge clk);
      ram_wr_en   = 1'b1;
      ram_wr_addr = 4'(i);
      ram_wr_data = 16'($urandom());
      ram_model[i] = ram_wr_data;
    end
    for (int step = 0; step < 2000; step++) begin
      logic [15:0] expected;
      @(negedge clk);
      ram_wr_en   = 1'($urandom_range(1, 0));
      ram_wr_addr = 4'($urandom());
      ram_wr_data = 16'($urandom());
      ram_rd_en   = 1'b1;
      ram_rd_addr = (step % 3 == 0) ? ram_wr_addr : 4'($urandom());
      expected    = ram_model[ram_rd_addr];
      @(posedge clk);
      if (ram_wr_en) ram_model[ram_wr_addr] = ram_wr_data;
      #1 check(ram_rd_data == expected, $sformatf("RAM read %h vs %h", ram_rd_data, expected));
    end
    @(negedge clk);
    ram_wr_en = 1'b0;
    ram_rd_en = 1'b0;

    // RAMs past the flop limit, with idle reads
    $display("tb_common: RAM 300x100, 40x120, 32x140, 600x20 and 1001x10");
    big_ram_start = 1'b1;
    wait (&big_ram_done);
    for (int i = 0; i < NumBigRams; i++) begin
      errors += big_ram_errors[i];
    end

    // LFSR against the bitwise polynomial model
    $display("tb_common: LFSR");
    lfsr_load = 1'b1;
    lfsr_seed = 32'h1D87_2B41;
    @(negedge clk);
    lfsr_load = 1'b0;
    lfsr_expect = 32'h1D87_2B41;
    check(lfsr_state == lfsr_expect, "LFSR load");
    for (int step = 0; step < 3000; step++) begin
      lfsr_step = 1'($urandom_range(1, 0));
      @(negedge clk);
      if (lfsr_step) lfsr_expect = lfsr_model(lfsr_expect);
      check(lfsr_state == lfsr_expect, $sformatf("LFSR step %0d: %h vs %h", step, lfsr_state,
                                                 lfsr_expect));
    end
    lfsr_step = 1'b0;
    lfsr_load = 1'b1;
    lfsr_seed = 32'h0;
    @(negedge clk);
    lfsr_load = 1'b0;
    check(lfsr_state != 32'h0, "LFSR never loads zero");

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
