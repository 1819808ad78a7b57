// Cell buffer

module krn_cell_buffer
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type cell_addr_t = logic,
    parameter type cell_wr_t = logic,
    parameter type bank_rd_req_t = logic,
    parameter type bank_rd_rsp_t = logic,
    parameter type rel_t = logic,
    parameter type free_evt_t = logic
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    output logic                                                      init_done,
    // cell writes
    input  logic         [  Cfg.num_ports-1:0]                        cell_wr_valid,
    input  cell_wr_t     [  Cfg.num_ports-1:0]                        cell_wr,
    // bank reads
    input  logic         [  Cfg.num_banks-1:0]                        rd_valid,
    input  bank_rd_req_t [  Cfg.num_banks-1:0]                        rd_req,
    output logic         [  Cfg.num_banks-1:0]                        rd_rsp_valid,
    output bank_rd_rsp_t [  Cfg.num_banks-1:0]                        rd_rsp,
    // releases, ingress sources first, then egress sources
    input  logic         [  Cfg.num_ports-1:0]                        rel_urgent,
    input  logic         [2*Cfg.num_ports-1:0][                  1:0] rel_valid,
    input  rel_t         [2*Cfg.num_ports-1:0][                  1:0] rel,
    output logic         [2*Cfg.num_ports-1:0]                        rel_ready,
    // freed rows to the allocator
    output logic         [  Cfg.num_banks-1:0]                        free_valid,
    output logic         [  Cfg.num_banks-1:0][krn_row_bits(Cfg)-1:0] free_row,
    // freed cells to admission
    output logic         [  Cfg.num_banks-1:0]                        free_evt_valid,
    output free_evt_t    [  Cfg.num_banks-1:0]                        free_evt
);

  `include "krn_params.svh"

  localparam int unsigned Rows = Cfg.bank_rows;
  localparam int unsigned HalfRows = Cfg.bank_rows / 2;
  localparam int unsigned HalfRowBits = RowBits - 1;
  localparam int unsigned NumSources = 2 * NumPorts;
  localparam int unsigned RelQueueDepth = 8;

  logic                                                clear_valid;
  logic [ RowBits-1:0]                                 clear_row;

  logic [NumBanks-1:0]                                 data_wr_en;
  logic [NumBanks-1:0][ RowBits-1:0]                   data_wr_row;
  logic [NumBanks-1:0][CellBits-1:0]                   data_wr_data;
  logic [NumBanks-1:0][         1:0]                   link_wr_en;
  logic [NumBanks-1:0][         1:0][ HalfRowBits-1:0] link_wr_row;
  logic [NumBanks-1:0][         1:0][CellAddrBits-1:0] link_wr_data;

  logic [NumBanks-1:0]                                 read_valid;
  logic [NumBanks-1:0][ RowBits-1:0]                   read_row;
  logic [NumBanks-1:0][CellAddrBits-1:0]              link_out;
  logic [NumBanks-1:0][CellBits-1:0]                   data_rd;
  logic [NumBanks-1:0][         1:0][CellAddrBits-1:0] link_rd;

  logic [NumBanks-1:0]                                 unit_valid;
  rel_t [NumBanks-1:0]                                 unit_rel;

  // Clear the count RAMs after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_valid <= 1'b1;
      clear_row   <= '0;
      init_done   <= 1'b0;
    end else if (clear_valid) begin
      clear_row <= clear_row + 1'b1;
      if (clear_row == RowBits'(Rows - 1)) begin
        clear_valid <= 1'b0;
        init_done   <= 1'b1;
      end
    end
  end

  // Steer cell writes and late links to their banks
  // Compare each bank against every port's address, so each bank's inputs are a
  // static OR. Writes indexed by the address make Yosys infer 32-row memories.
  always_comb begin
    data_wr_en   = '0;
    data_wr_row  = '0;
    link_wr_en   = '0;
    link_wr_row  = '0;
    link_wr_data = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      data_wr_data[bank] = '0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (cell_wr_valid[port] && (cell_wr[port].addr.bank == BankBits'(bank))) begin
          data_wr_en[bank]   = 1'b1;
          data_wr_row[bank]  = data_wr_row[bank] | cell_wr[port].addr.row;
          data_wr_data[bank] = data_wr_data[bank] | cell_wr[port].data;
        end
        for (int unsigned par = 0; par < 2; par++) begin
          if (cell_wr_valid[port] && cell_wr[port].link_valid
              && (cell_wr[port].link_addr.bank == BankBits'(bank))
              && (cell_wr[port].link_addr.row[0] == 1'(par))) begin
            link_wr_en[bank][par]   = 1'b1;
            link_wr_row[bank][par]  = link_wr_row[bank][par] | cell_wr[port].link_addr.row[RowBits-1:1];
            link_wr_data[bank][par] = link_wr_data[bank][par] | cell_wr[port].addr;
          end
        end
      end
    end
  end

  // Register read requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid   <= '0;
      rd_rsp_valid <= '0;
    end else begin
      read_valid   <= rd_valid;
      rd_rsp_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      read_row[bank] <= rd_req[bank].row;
    end
  end

  // Data banks and link halves
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    krn_ram_1r1w #(
        .Depth(Rows),
        .Width(CellBits)
    ) u_data (
        .clk    (clk),
        .wr_en  (data_wr_en[bank]),
        .wr_addr(data_wr_row[bank]),
        .wr_data(data_wr_data[bank]),
        .rd_en  (read_valid[bank]),
        .rd_addr(read_row[bank]),
        .rd_data(data_rd[bank])
    );

    // Address the link halves straight from the request and register their output instead.
    // The read engine requests the next cell of a chain in the cycle its link returns, so the
    // link must leave a flop rather than the RAM. The latency stays that of the data.
    for (genvar par = 0; par < 2; par++) begin : g_half
      krn_ram_1r1w #(
          .Depth(HalfRows),
          .Width(CellAddrBits)
      ) u_link (
          .clk    (clk),
          .wr_en  (link_wr_en[bank][par]),
          .wr_addr(link_wr_row[bank][par]),
          .wr_data(link_wr_data[bank][par]),
          .rd_en  (rd_valid[bank] && (rd_req[bank].row[0] == 1'(par))),
          .rd_addr(rd_req[bank].row[RowBits-1:1]),
          .rd_data(link_rd[bank][par])
      );
    end

    always_ff @(posedge clk) begin
      link_out[bank] <= link_rd[bank][read_row[bank][0]];
    end

    assign rd_rsp[bank].data = data_rd[bank];
    assign rd_rsp[bank].link = link_out[bank];
  end

  // Release crossbar and per-bank release units
  krn_rel_xbar #(
      .NumSources(NumSources),
      .NumIngress(NumPorts),
      .NumBanks  (NumBanks),
      .QueueDepth(RelQueueDepth),
      .rel_t     (rel_t)
  ) u_xbar (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (init_done),
      .urgent    (rel_urgent),
      .rel_valid (rel_valid),
      .rel       (rel),
      .rel_ready (rel_ready),
      .bank_valid(unit_valid),
      .bank_rel  (unit_rel)
  );

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_unit
    krn_rel_unit #(
        .Rows      (Rows),
        .CopyBits  (CopyBits),
        .rel_t     (rel_t),
        .free_evt_t(free_evt_t)
    ) u_unit (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear_valid   (clear_valid),
        .clear_row     (clear_row),
        .in_valid      (unit_valid[bank]),
        .in_rel        (unit_rel[bank]),
        .free_valid    (free_valid[bank]),
        .free_row      (free_row[bank]),
        .free_evt_valid(free_evt_valid[bank]),
        .free_evt      (free_evt[bank])
    );
  end

`ifndef SYNTHESIS
  // checks
  logic [NumBanks-1:0]      bank_write_clash;
  logic [NumBanks-1:0][1:0] link_write_clash;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      logic [NumPorts-1:0] writers;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        writers[port] = cell_wr_valid[port] && (cell_wr[port].addr.bank == BankBits'(bank));
      end
      bank_write_clash[bank] = !$onehot0(writers);
      for (int unsigned par = 0; par < 2; par++) begin
        for (int unsigned port = 0; port < NumPorts; port++) begin
          writers[port] = cell_wr_valid[port] && cell_wr[port].link_valid &&
              (cell_wr[port].link_addr.bank == BankBits'(bank)) &&
              (cell_wr[port].link_addr.row[0] == 1'(par));
        end
        link_write_clash[bank][par] = !$onehot0(writers);
      end
    end
  end

  property p_no_bank_write_clash;
    @(posedge clk) disable iff (!rst_n) bank_write_clash == '0;
  endproperty
  property p_no_link_write_clash;
    @(posedge clk) disable iff (!rst_n) link_write_clash == '0;
  endproperty
  property p_no_write_during_clear;
    @(posedge clk) disable iff (!rst_n) clear_valid |-> (cell_wr_valid == '0);
  endproperty
  property p_no_ready_during_clear;
    @(posedge clk) disable iff (!rst_n) clear_valid |-> (rel_ready == '0);
  endproperty
  a_no_bank_write_clash :
  assert property (p_no_bank_write_clash);
  a_no_link_write_clash :
  assert property (p_no_link_write_clash);
  a_no_write_during_clear :
  assert property (p_no_write_during_clear);
  a_no_ready_during_clear :
  assert property (p_no_ready_during_clear);
`endif

endmodule
