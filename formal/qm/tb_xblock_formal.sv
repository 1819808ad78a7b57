// Crossing block harness in simulation

module tb_xblock_formal;

  localparam int unsigned Cycles = 200000;

  logic       clk = 1'b0;
  logic       rst_n;
  logic       enq_try;
  logic       enq_queue_in;
  logic [1:0] enq_pick;
  logic [1:0] enq_stamp_in;
  logic       pop_try;
  logic       pop_queue_in;
  logic       refill_go;

  krn_xblock_formal u_harness (.*);

  always #5 clk = ~clk;

  // Drive random requests between clock edges
  task automatic drive();
    enq_try      = ($urandom_range(99) < 45);
    enq_queue_in = 1'($urandom);
    enq_pick     = 2'($urandom);
    enq_stamp_in = 2'($urandom);
    pop_try      = ($urandom_range(99) < 50);
    pop_queue_in = 1'($urandom);
    refill_go    = ($urandom_range(99) < 40);
  endtask

  initial begin
    int unsigned enqueues = 0;
    int unsigned pops = 0;
    int unsigned refills = 0;
    int unsigned deep_pops = 0;

    rst_n = 1'b0;
    drive();
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      drive();
      @(posedge clk);
      enqueues += int'(u_harness.enq_valid);
      pops += int'(u_harness.pop_valid);
      refills += int'(u_harness.refill_valid);
      deep_pops += int'(u_harness.deep_pop);
      if (cycle % 50000 == 0) $display("tb_xblock_formal: cycle %0d", cycle);
      @(negedge clk);
    end
    $display("tb_xblock_formal: %0d enqueues, %0d pops, %0d deep pops, %0d refills", enqueues,
             pops, deep_pops, refills);
    if (pops == 0 || deep_pops == 0 || refills == 0)
      $fatal(1, "tb_xblock_formal: stimulus never reached deep lists");
    $display("tb_xblock_formal: PASS");
    $finish;
  end

endmodule
