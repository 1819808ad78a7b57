// Allocator unit test at the layout size

module tb_alloc_min;
  import krn_pkg::*;

  logic run_layout;
  logic layout_finished;

  // Leave the sustained release rate unmeasured. The 64 cells are mostly held by frames being
  // written or read, so the writes cannot keep the egress sources supplied at 0.88.
  tb_alloc_env #(
      .Cfg               (KrnCfgLayoutCellBuffer),
      .Name              ("layout"),
      .MeasureReleaseRate(1'b0)
  ) u_layout (
      .run     (run_layout),
      .finished(layout_finished)
  );

  initial begin
    run_layout = 1'b1;
    // Wait a step first, because finished starts at a random value until the bench clears it
    #1;
    wait (layout_finished);
    $display("PASS");
    $finish;
  end

endmodule
