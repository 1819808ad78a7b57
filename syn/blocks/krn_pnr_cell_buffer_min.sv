// Cell buffer at its smallest layout size, every port behind a flop

module krn_pnr_cell_buffer_min
  import krn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic load_in,
  output logic load_out
);

  // Keep two ports and four banks, and take the fewest rows whose data RAMs are still built from
  // register files. Sixteen rows of 512 bits are 8,192 bits, twice the largest flop array.
  function automatic krn_cfg_t layout_cfg();
    krn_cfg_t cfg;
    cfg           = KrnCfgReduced;
    cfg.bank_rows = 16;
    cfg.num_cells = cfg.num_banks * cfg.bank_rows;
    return cfg;
  endfunction

  localparam krn_cfg_t KrnCfgLayoutCellBuffer = layout_cfg();

  krn_pnr_cell_buffer #(
    .Cfg(KrnCfgLayoutCellBuffer)
  ) u_layout (
    .clk     (clk),
    .rst_n   (rst_n),
    .load_in (load_in),
    .load_out(load_out)
  );

endmodule
