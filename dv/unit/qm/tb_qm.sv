// Queue manager unit testbench

module tb_qm;
  import krn_pkg::*;

  logic start_small;
  logic done_small;

  tb_qm_bench #(
      .Cfg (KrnCfgSmall),
      .Name("small")
  ) u_small (
      .start(start_small),
      .done (done_small)
  );

  initial begin
    start_small = 1'b0;
    #10;
    start_small = 1'b1;
    wait (done_small);
    $display("PASS");
    $finish;
  end

endmodule
