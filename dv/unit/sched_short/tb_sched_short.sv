// Scheduler short-frame rate sweep

`include "dv/unit/sched/tb_sched_pfc.sv"
`include "dv/unit/sched/tb_sched.sv"

module tb_sched_short;
  tb_sched #(
      .ShortSweep(1'b1)
  ) u_bench ();
endmodule
