// Allocation proof harness

module krn_alloc_formal
  import krn_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic [1:0]      want,
    input logic [1:0]      done,
    input logic [3:0]      free_pick,
    input logic [3:0][1:0] free_pick_row
);

  localparam krn_cfg_t Cfg = '{
      num_ports: 2,
      port_data_bits: 8,
      cell_bytes: 1,
      num_cells: 32,
      num_banks: 4,
      bank_rows: 8,
      descs_per_port: 16,
      uc_queues: 8,
      mc_queues: 4,
      cnp_queues: 1,
      num_prios: 8,
      lossless_groups: 4,
      max_frame_bytes: 64,
      stamp_bits: 8,
      window_frames: 4,
      prefetch_cells: 4,
      gate_cells: 2,
      counter_bits: 8,
      bank_read_latency: 2
  };

  `include "krn_params.svh"
  `include "krn_types.svh"

  localparam int unsigned NumCells = Cfg.num_cells;

  alloc_req_t [     NumPorts-1:0]              alloc_req;
  alloc_rsp_t [     NumPorts-1:0]              alloc_rsp;
  logic       [     NumBanks-1:0]              free_valid;
  logic       [     NumBanks-1:0][RowBits-1:0] free_row;
  logic       [CellCountBits-1:0]              free_cells;
  logic                                        init_done;

  krn_cell_alloc #(
      .Cfg        (Cfg),
      .cell_addr_t(cell_addr_t),
      .alloc_req_t(alloc_req_t),
      .alloc_rsp_t(alloc_rsp_t)
  ) u_alloc (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .alloc_req (alloc_req),
      .alloc_rsp (alloc_rsp),
      .free_valid(free_valid),
      .free_row  (free_row),
      .free_cells(free_cells)
  );

  // Reset in the first cycle only
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb assume (rst_n == !first);

  // Shadow of used cells and of each port's open frame
  logic       [     NumCells-1:0]      used;
  logic       [     NumPorts-1:0][1:0] frame_cells;
  cell_addr_t [     NumPorts-1:0][1:0] frame_last;
  logic       [CellCountBits-1:0]      used_count;
  logic       [CellCountBits-1:0]      used_count_past;
  logic       [     NumPorts-1:0]      grants;
  logic                                armed;

  // free any used cell, one per bank per cycle
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      alloc_req[port].want = want[port] && init_done;
      alloc_req[port].done = done[port];
      grants[port]         = alloc_rsp[port].grant;
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      free_valid[bank] = free_pick[bank];
      free_row[bank]   = free_pick_row[bank];
      if (free_pick[bank]) assume (used[{free_pick_row[bank], BankBits'(bank)}]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used            <= '0;
      frame_cells     <= '0;
      frame_last      <= '0;
      used_count      <= '0;
      used_count_past <= '0;
      armed           <= 1'b0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (alloc_rsp[port].grant) begin
          used[alloc_rsp[port].addr] <= 1'b1;
          frame_last[port]           <= {alloc_rsp[port].addr, frame_last[port][1]};
        end
        if (done[port]) begin
          frame_cells[port] <= '0;
        end else if (alloc_rsp[port].grant && frame_cells[port] != 2'd2) begin
          frame_cells[port] <= frame_cells[port] + 1'b1;
        end
      end
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (free_valid[bank]) used[{free_row[bank], BankBits'(bank)}] <= 1'b0;
      end
      used_count <= used_count + CellCountBits'($countones(
          grants
      )) - CellCountBits'($countones(
          free_valid
      ));
      used_count_past <= used_count;
      armed <= init_done;
    end
  end

  // Properties
  logic single_alloc;
  logic banks_exclusive;
  logic halves_exclusive;
  logic conserved;

  always_comb begin
    single_alloc     = 1'b1;
    banks_exclusive  = 1'b1;
    halves_exclusive = 1'b1;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (alloc_rsp[port].grant && used[alloc_rsp[port].addr]) single_alloc = 1'b0;
      for (int unsigned other = 0; other < NumPorts; other++) begin
        if (other != port && alloc_rsp[port].grant) begin
          if (alloc_rsp[other].grant && alloc_rsp[other].addr.bank == alloc_rsp[port].addr.bank) begin
            banks_exclusive = 1'b0;
          end
          for (int unsigned back = 0; back < 2; back++) begin
            if (32'(frame_cells[other]) > back &&
                frame_last[other][1-back].bank == alloc_rsp[port].addr.bank &&
                frame_last[other][1-back].row[0] == alloc_rsp[port].addr.row[0]) begin
              halves_exclusive = 1'b0;
            end
          end
        end
      end
    end
    conserved = !armed || (free_cells + used_count_past == CellCountBits'(NumCells));
  end

  a_single_alloc :
  assert property (@(posedge clk) single_alloc);
  a_banks_exclusive :
  assert property (@(posedge clk) banks_exclusive);
  a_halves_exclusive :
  assert property (@(posedge clk) halves_exclusive);
  a_conserved :
  assert property (@(posedge clk) conserved);

endmodule
