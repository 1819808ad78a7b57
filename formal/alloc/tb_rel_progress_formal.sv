// Release crossbar progress harness in simulation

module tb_rel_progress_formal;

  localparam int unsigned Cycles = 200000;

  logic                 clk = 1'b0;
  logic                 rst_n;
  logic [3:0][1:0]      rel_pick;
  logic [3:0][1:0][1:0] rel_bank;

  krn_rel_progress_formal u_harness (.*);

  always #5 clk = ~clk;

  // Drive random releases, mostly into one bank to load its arbiter
  task automatic drive();
    for (int source = 0; source < 4; source++) begin
      for (int lane = 0; lane < 2; lane++) begin
        rel_pick[source][lane] = ($urandom_range(99) < 60);
        rel_bank[source][lane] = ($urandom_range(99) < 70) ? 2'd0 : 2'($urandom);
      end
    end
  endtask

  initial begin
    int unsigned longest = 0;
    int unsigned accepted = 0;

    rst_n = 1'b0;
    drive();
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      drive();
      @(posedge clk);
      for (int source = 0; source < 4; source++) begin
        if (int'(u_harness.waited[source]) > longest) longest = int'(u_harness.waited[source]);
        if (u_harness.rel_ready[source]) accepted += int'($countones(rel_pick[source]));
      end
      if (cycle % 50000 == 0) $display("tb_rel_progress_formal: cycle %0d", cycle);
      @(negedge clk);
    end
    $display("tb_rel_progress_formal: %0d releases accepted, longest wait %0d cycles", accepted,
             longest);
    if (accepted == 0 || longest == 0)
      $fatal(1, "tb_rel_progress_formal: the arbiter was never loaded");
    $display("tb_rel_progress_formal: PASS");
    $finish;
  end

endmodule
