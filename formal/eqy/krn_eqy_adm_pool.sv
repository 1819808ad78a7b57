// Shared pool of the small build

module krn_eqy_adm_pool
  import krn_pkg::*;
#(
    parameter  krn_cfg_t    Cfg            = KrnCfgSmall,
    localparam int unsigned FreeCountBits  = $clog2(Cfg.num_banks + 1),
    localparam int unsigned ReserveSumBits = ThreshBits + 4
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic [              ThreshBits-1:0]                     global_reserve,
    input  logic [krn_cell_count_bits(Cfg)-1:0]                     free_cells,
    input  logic [           Cfg.num_ports-1:0][ReserveSumBits-1:0] reserve_sum,
    input  logic [           Cfg.num_ports-1:0]                     shared_inc,
    input  logic [           Cfg.num_ports-1:0][ FreeCountBits-1:0] shared_dec,
    output logic [              ThreshBits-1:0]                     pool_free,
    output logic                                                    pool_empty,
    output logic [              ThreshBits-1:0]                     shared_total
);

  krn_adm_pool #(
      .Cfg(Cfg)
  ) u_pool (
      .clk           (clk),
      .rst_n         (rst_n),
      .global_reserve(global_reserve),
      .free_cells    (free_cells),
      .reserve_sum   (reserve_sum),
      .shared_inc    (shared_inc),
      .shared_dec    (shared_dec),
      .pool_free     (pool_free),
      .pool_empty    (pool_empty),
      .shared_total  (shared_total)
  );

endmodule
