// Read engine of the large build with 8-byte cells, every port behind a flop

module krn_syn_read_engine
  import krn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic load_in,
  output logic load_out
);

  // narrow the cells of the large build
  function automatic krn_cfg_t narrow_cells(input krn_cfg_t cfg);
    cfg.port_data_bits = 64;
    cfg.cell_bytes     = 8;
    return cfg;
  endfunction

  krn_pnr_read_engine #(
    .Cfg(narrow_cells(KrnCfgLarge))
  ) u_wrapper (
    .clk     (clk),
    .rst_n   (rst_n),
    .load_in (load_in),
    .load_out(load_out)
  );

endmodule
