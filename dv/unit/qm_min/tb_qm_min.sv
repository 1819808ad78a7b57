// Queue manager unit testbench at the layout size

module tb_qm_min;
  import krn_pkg::*;

  logic start_layout;
  logic done_layout;

  tb_qm_bench #(
      .Cfg (KrnCfgLayoutQm),
      .Name("layout")
  ) u_layout (
      .start(start_layout),
      .done (done_layout)
  );

  initial begin
    start_layout = 1'b0;
    #10;
    start_layout = 1'b1;
    wait (done_layout);
    $display("PASS");
    $finish;
  end

endmodule
