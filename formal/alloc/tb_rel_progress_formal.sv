// Release crossbar progress harness in simulation

module tb_rel_progress_formal;

  localparam int unsigned Cycles = 200000;

  logic                 clk = 1'b0;
  logic                 rst_n;
  logic [1:0]           rel_urgent;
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
    int unsigned urgent_longest = 0;

    rst_n = 1'b0;
    rel_urgent = '0;
    drive();
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      drive();

      // Mark ingress sources urgent in stretches in the second half only, because the limits
      // without urgency are checked only until the first urgent cycle.
      if (cycle >= Cycles / 2 && $urandom_range(99) < 5) rel_urgent = 2'($urandom);
      @(posedge clk);
      for (int source = 0; source < 4; source++) begin
        if (!u_harness.urgent_seen && int'(u_harness.waited[source]) > longest) begin
          longest = int'(u_harness.waited[source]);
        end
        if (u_harness.rel_ready[source]) accepted += int'($countones(rel_pick[source]));
      end
      for (int source = 0; source < 2; source++) begin
        if (int'(u_harness.urgent_waited[source]) > urgent_longest) begin
          urgent_longest = int'(u_harness.urgent_waited[source]);
        end
      end
      if (cycle % 50000 == 0) $display("tb_rel_progress_formal: cycle %0d", cycle);
      @(negedge clk);
    end
    $display("tb_rel_progress_formal: %0d releases accepted, longest wait %0d cycles", accepted,
             longest);
    $display("tb_rel_progress_formal: longest wait of an urgent source %0d cycles",
             urgent_longest);
    if (accepted == 0 || longest == 0 || urgent_longest == 0)
      $fatal(1, "tb_rel_progress_formal: the arbiter was never loaded");
    $display("tb_rel_progress_formal: PASS");
    $finish;
  end

endmodule
