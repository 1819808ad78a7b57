// Shared pool and global shared use

module krn_adm_pool
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    localparam int unsigned FreeCountBits = $clog2(Cfg.num_banks + 1),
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

  `include "krn_params.svh"

  localparam int unsigned TotalBits = ReserveSumBits + PortBits + 1;
  localparam int unsigned DecBits = FreeCountBits + PortBits;

  typedef logic [ThreshBits-1:0] cells_t;

  // Delay the global reserve to the port reserve sums and to the pool room
  // The port reserve sums are registered twice before they arrive, and the pool room is three
  // registers behind the sum. With both delays the pool and the buffer room take the global
  // reserve and every port reserve from the settings of one cycle, also in a commit cycle.
  cells_t [3:0] reserve_delay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_delay <= '0;
    end else begin
      reserve_delay <= {reserve_delay[2:0], global_reserve};
    end
  end

  // Add up every reserve
  logic [TotalBits-1:0] reserve_total;
  logic [TotalBits-1:0] reserve_next;

  always_comb begin
    reserve_next = TotalBits'(reserve_delay[1]);
    for (int port = 0; port < NumPorts; port++) begin
      reserve_next += TotalBits'(reserve_sum[port]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_total <= '0;
    end else begin
      reserve_total <= reserve_next;
    end
  end

  // Size the shared pool
  cells_t pool_size;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_size <= '0;
    end else if (reserve_total >= TotalBits'(Cfg.num_cells)) begin
      pool_size <= '0;
    end else begin
      pool_size <= cells_t'(TotalBits'(Cfg.num_cells) - reserve_total);
    end
  end

  // Sum the per-port deltas
  logic [ PortBits:0] inc_total;
  logic [ PortBits:0] inc_next;
  logic [DecBits-1:0] dec_total;
  logic [DecBits-1:0] dec_next;

  always_comb begin
    inc_next = '0;
    dec_next = '0;
    for (int port = 0; port < NumPorts; port++) begin
      inc_next += (PortBits + 1)'(shared_inc[port]);
      dec_next += DecBits'(shared_dec[port]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_total <= '0;
      dec_total <= '0;
    end else begin
      inc_total <= inc_next;
      dec_total <= dec_next;
    end
  end

  // Track global shared use
  logic [ThreshBits:0] shared_next;

  assign shared_next = (ThreshBits + 1)'(shared_total) + (ThreshBits + 1)'(inc_total) -
      (ThreshBits + 1)'(dec_total);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shared_total <= '0;
    end else if (shared_next[ThreshBits]) begin
      shared_total <= '0;
    end else begin
      shared_total <= shared_next[ThreshBits-1:0];
    end
  end

  // Pool and buffer room
  cells_t pool_room;
  cells_t buffer_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_room   <= '0;
      buffer_room <= '0;
    end else begin
      pool_room <= (pool_size > shared_total) ? pool_size - shared_total : '0;
      buffer_room <= (cells_t'(free_cells) > reserve_delay[3]) ?
          cells_t'(free_cells) - reserve_delay[3] : '0;
    end
  end

  // Take the smaller room
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_free  <= '0;
      pool_empty <= 1'b1;
    end else begin
      pool_free  <= (pool_room < buffer_room) ? pool_room : buffer_room;
      pool_empty <= (pool_room == '0) || (buffer_room == '0);
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_no_underflow;
    @(posedge clk) disable iff (!rst_n) !shared_next[ThreshBits];
  endproperty
  a_no_underflow :
  assert property (p_no_underflow)
  else $error("global shared use went below zero");
`endif

endmodule
