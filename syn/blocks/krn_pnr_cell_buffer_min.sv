// Cell buffer at its smallest layout size, every port behind a flop

module krn_pnr_cell_buffer_min
  import krn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic load_in,
  output logic load_out
);

  krn_pnr_cell_buffer #(
    .Cfg(KrnCfgLayoutCellBuffer)
  ) u_layout (
    .clk     (clk),
    .rst_n   (rst_n),
    .load_in (load_in),
    .load_out(load_out)
  );

endmodule
