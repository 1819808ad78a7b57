// Release path proof harness
// Releases come from ingress source 0 and egress source 0 only, because the
// solver does not get far with every source active. The other queues stay idle.

module krn_release_formal
  import krn_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 take,
    input logic [3:0]           take_cell,
    input logic [1:0]           take_mode,
    input logic [1:0]           rel_urgent,
    input logic [3:0][1:0]      rel_pick,
    input logic [3:0][1:0][3:0] rel_cell
);

  localparam krn_cfg_t Cfg = '{
      num_ports: 2,
      port_data_bits: 8,
      cell_bytes: 1,
      num_cells: 16,
      num_banks: 4,
      bank_rows: 4,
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

  localparam int unsigned NumSources = 2 * NumPorts;
  localparam int unsigned NumCells = Cfg.num_cells;

  localparam logic [1:0] ModeUnicast = 2'd0;
  localparam logic [1:0] ModeCopies = 2'd1;
  localparam logic [1:0] ModeDiscard = 2'd2;

  logic         [  NumPorts-1:0]              cell_wr_valid;
  cell_wr_t     [  NumPorts-1:0]              cell_wr;
  logic         [  NumBanks-1:0]              rd_valid;
  bank_rd_req_t [  NumBanks-1:0]              rd_req;
  logic         [  NumBanks-1:0]              rd_rsp_valid;
  bank_rd_rsp_t [  NumBanks-1:0]              rd_rsp;
  logic         [NumSources-1:0][        1:0] rel_valid;
  rel_t         [NumSources-1:0][        1:0] rel;
  logic         [NumSources-1:0]              rel_ready;
  logic         [  NumBanks-1:0]              free_valid;
  logic         [  NumBanks-1:0][RowBits-1:0] free_row;
  logic         [  NumBanks-1:0]              free_evt_valid;
  free_evt_t    [  NumBanks-1:0]              free_evt;
  logic                                       init_done;

  assign cell_wr_valid = '0;
  assign cell_wr       = '0;
  assign rd_valid      = '0;
  assign rd_req        = '0;

  krn_cell_buffer #(
      .Cfg          (Cfg),
      .cell_addr_t  (cell_addr_t),
      .cell_wr_t    (cell_wr_t),
      .bank_rd_req_t(bank_rd_req_t),
      .bank_rd_rsp_t(bank_rd_rsp_t),
      .rel_t        (rel_t),
      .free_evt_t   (free_evt_t)
  ) u_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .cell_wr_valid (cell_wr_valid),
      .cell_wr       (cell_wr),
      .rd_valid      (rd_valid),
      .rd_req        (rd_req),
      .rd_rsp_valid  (rd_rsp_valid),
      .rd_rsp        (rd_rsp),
      .rel_urgent    (rel_urgent),
      .rel_valid     (rel_valid),
      .rel           (rel),
      .rel_ready     (rel_ready),
      .free_valid    (free_valid),
      .free_row      (free_row),
      .free_evt_valid(free_evt_valid),
      .free_evt      (free_evt)
  );

  // Reset in the first cycle only
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;
  always_comb assume (rst_n == !first);

  // Shadow of used cells, their copy counts and releases
  logic [NumCells-1:0]      used;
  logic [NumCells-1:0][1:0] mode;
  logic [NumCells-1:0][1:0] released;
  logic [NumCells-1:0][3:0] accepted_now;
  logic [NumCells-1:0][1:0] need;

  // take a free cell into use
  always_comb begin
    if (take) assume (!used[take_cell] && take_mode != 2'd3);
  end

  // release only used cells, never past their count
  always_comb begin
    accepted_now = '0;
    for (int unsigned index = 0; index < NumCells; index++) begin
      need[index] = (mode[index] == ModeCopies) ? 2'd2 : 2'd1;
    end
    for (int unsigned source = 0; source < NumSources; source++) begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        rel_valid[source][lane]   = rel_pick[source][lane];
        rel[source][lane]         = '0;
        rel[source][lane].addr    = cell_addr_t'(rel_cell[source][lane]);
        rel[source][lane].discard = (mode[rel_cell[source][lane]] == ModeDiscard);
        rel[source][lane].copies  = (mode[rel_cell[source][lane]] == ModeCopies) ? 2'd2 : 2'd1;
        rel[source][lane].iport   = PortBits'(source % NumPorts);
        if (source != NumPorts && source != 0) assume (!rel_pick[source][lane]);
        if (rel_valid[source][lane] && rel_ready[source]) begin
          accepted_now[rel_cell[source][lane]] = accepted_now[rel_cell[source][lane]] + 1'b1;
        end
      end
    end
    for (int unsigned index = 0; index < NumCells; index++) begin
      if (accepted_now[index] != '0) begin
        assume (used[index] && (4'(released[index]) + accepted_now[index] <= 4'(need[index])));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used     <= '0;
      mode     <= '0;
      released <= '0;
    end else begin
      for (int unsigned index = 0; index < NumCells; index++) begin
        if (accepted_now[index] != '0) begin
          released[index] <= released[index] + 2'(accepted_now[index]);
        end
      end
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (free_valid[bank]) begin
          used[{free_row[bank], BankBits'(bank)}] <= 1'b0;
        end
      end
      if (take) begin
        used[take_cell]     <= 1'b1;
        mode[take_cell]     <= take_mode;
        released[take_cell] <= '0;
      end
    end
  end

  // Properties
  logic freed_after_last_copy;

  always_comb begin
    freed_after_last_copy = 1'b1;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (free_valid[bank]) begin
        logic [CellAddrBits-1:0] index;
        index = {free_row[bank], BankBits'(bank)};
        if (!used[index] || released[index] != need[index]) freed_after_last_copy = 1'b0;
      end
    end
  end

  a_freed_after_last_copy :
  assert property (@(posedge clk) freed_after_last_copy);

endmodule
