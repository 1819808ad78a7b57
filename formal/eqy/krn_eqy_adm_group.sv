// Group accounting of the small build

module krn_eqy_adm_group
  import krn_pkg::*;
#(
    parameter  krn_cfg_t    Cfg            = KrnCfgSmall,
    localparam int unsigned FreeCountBits  = $clog2(Cfg.num_banks + 1),
    localparam int unsigned ReserveSumBits = ThreshBits + 4,
    localparam int unsigned DescBitsLocal  = $clog2(Cfg.descs_per_port + 1),
    localparam int unsigned CopyBitsLocal  = $clog2(Cfg.num_ports + 1)
) (
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    input  krn_port_cfg_t                                                    port_cfg,
    input  logic          [    ThreshBits-1:0]                               pool_free,
    input  logic                                                             pool_empty,
    input  logic                                                             charge_valid,
    input  logic          [               2:0]                               charge_group,
    input  logic          [ Cfg.num_banks-1:0]                               free_valid,
    input  logic          [ Cfg.num_banks-1:0][krn_clog2(Cfg.num_ports)-1:0] free_iport,
    input  logic          [ Cfg.num_banks-1:0][                         2:0] free_group,
    input  logic          [ DescBitsLocal-1:0]                               desc_free,
    input  logic          [ DescBitsLocal-1:0]                               repl_backlog,
    input  logic          [ CopyBitsLocal-1:0]                               grant_copies,
    input  logic                                                             enq_fire,
    input  logic          [ CopyBitsLocal-1:0]                               cancel_copies,
    output logic          [     NumGroups-1:0]                               min_full,
    output logic          [     NumGroups-1:0]                               shared_full,
    output logic          [   NumLossless-1:0]                               headroom_full,
    output logic          [ DescBitsLocal-1:0]                               desc_spare,
    output logic                                                             repl_full,
    output logic                                                             shared_inc,
    output logic          [ FreeCountBits-1:0]                               shared_dec,
    output logic          [ReserveSumBits-1:0]                               reserve_sum,
    output logic          [   NumLossless-1:0]                               xoff,
    output logic          [     NumGroups-1:0][              ThreshBits-1:0] shared_use,
    output logic          [   NumLossless-1:0][              ThreshBits-1:0] headroom_use
);

  krn_adm_group #(
      .Cfg      (Cfg),
      .PortIndex(0)
  ) u_group (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_cfg     (port_cfg),
      .pool_free    (pool_free),
      .pool_empty   (pool_empty),
      .charge_valid (charge_valid),
      .charge_group (charge_group),
      .free_valid   (free_valid),
      .free_iport   (free_iport),
      .free_group   (free_group),
      .desc_free    (desc_free),
      .repl_backlog (repl_backlog),
      .grant_copies (grant_copies),
      .enq_fire     (enq_fire),
      .cancel_copies(cancel_copies),
      .min_full     (min_full),
      .shared_full  (shared_full),
      .headroom_full(headroom_full),
      .desc_spare   (desc_spare),
      .repl_full    (repl_full),
      .shared_inc   (shared_inc),
      .shared_dec   (shared_dec),
      .reserve_sum  (reserve_sum),
      .xoff         (xoff),
      .shared_use   (shared_use),
      .headroom_use (headroom_use)
  );

endmodule
