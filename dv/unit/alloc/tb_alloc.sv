// Allocator and cell buffer unit test

module tb_alloc;

  logic  run_small;
  logic  run_large;
  logic  small_finished;
  logic  large_finished;
  string build;

  tb_alloc_env #(
      .Cfg (krn_pkg::KrnCfgSmall),
      .Name("small")
  ) u_small (
      .run     (run_small),
      .finished(small_finished)
  );

  tb_alloc_env #(
      .Cfg (krn_pkg::KrnCfgLarge),
      .Name("large")
  ) u_large (
      .run     (run_large),
      .finished(large_finished)
  );

  // pick the builds and wait for them
  initial begin
    if (!$value$plusargs("BUILD=%s", build)) build = "both";
    run_small = (build == "small" || build == "both");
    run_large = (build == "large" || build == "both");
    if (!run_small && !run_large) $fatal(1, "unknown +BUILD=%s", build);
    $display("tb_alloc: builds %s", build);

    // Wait a step first, because finished starts at a random value until the bench clears it
    #1;
    wait ((small_finished || !run_small) && (large_finished || !run_large));
    $display("PASS");
    $finish;
  end

endmodule
