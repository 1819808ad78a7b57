// Read crossbar

module krn_read_xbar
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type cell_addr_t = logic,
    parameter type bank_rd_req_t = logic,
    parameter type bank_rd_rsp_t = logic,
    localparam int unsigned NumLanes = 2 * Cfg.num_ports
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // lane requests, two lanes per port
    input  logic         [     NumLanes-1:0] lane_req_valid,
    input  cell_addr_t   [     NumLanes-1:0] lane_req_addr,
    output logic         [     NumLanes-1:0] lane_grant,
    output logic         [     NumLanes-1:0] lane_rsp_valid,
    output bank_rd_rsp_t [     NumLanes-1:0] lane_rsp,
    // bank reads
    output logic         [Cfg.num_banks-1:0] bank_rd_valid,
    output bank_rd_req_t [Cfg.num_banks-1:0] bank_rd_req,
    input  logic         [Cfg.num_banks-1:0] bank_rd_rsp_valid,
    input  bank_rd_rsp_t [Cfg.num_banks-1:0] bank_rd_rsp
);

  `include "krn_params.svh"

  localparam int unsigned Latency = Cfg.bank_read_latency;

  typedef logic [NumLanes-1:0] lane_vec_t;

  // Mark lane 0 of each port
  function automatic lane_vec_t even_lanes();
    lane_vec_t vec;
    vec = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane += 2) begin
      vec[lane] = 1'b1;
    end
    return vec;
  endfunction

  localparam lane_vec_t EvenLanes = even_lanes();

  lane_vec_t                bank_req [NumBanks];
  lane_vec_t                bank_gnt [NumBanks];
  logic      [BankBits-1:0] lane_bank[NumLanes];
  logic      [BankBits-1:0] rsp_bank [NumLanes];

  // Split requests by bank
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        bank_req[bank][lane] = lane_req_valid[lane] && (lane_req_addr[lane].bank == BankBits'(bank));
      end
    end
  end

  // Arbitrate each bank, round robin from the port after the last winner
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    lane_vec_t masked;
    lane_vec_t pick_from;
    lane_vec_t winner;
    lane_vec_t winner_port;
    lane_vec_t prio_mask;
    logic [RowBits-1:0] row;

    assign masked    = bank_req[bank] & prio_mask;
    assign pick_from = (masked != '0) ? masked : bank_req[bank];
    assign winner    = pick_from & (~pick_from + lane_vec_t'(1));
    assign bank_gnt[bank] = winner;

    // Widen the winner to both lanes of its port so the pointer moves past the port
    assign winner_port = winner | ((winner & EvenLanes) << 1);

    always_comb begin
      row = '0;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        row |= winner[lane] ? lane_req_addr[lane].row : '0;
      end
    end

    assign bank_rd_valid[bank]   = (winner != '0);
    assign bank_rd_req[bank].row = row;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prio_mask <= '1;
      end else if (winner != '0) begin
        prio_mask <= ~(winner_port | (winner_port - lane_vec_t'(1)));
      end
    end
  end

  // Collect grants per lane
  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_bank[lane]  = lane_req_addr[lane].bank;
      lane_grant[lane] = bank_gnt[lane_bank[lane]][lane];
    end
  end

  // Delay each grant by the bank latency and route the response back
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic                pipe_valid[Latency];
    logic [BankBits-1:0] pipe_bank [Latency];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned stage = 0; stage < Latency; stage++) begin
          pipe_valid[stage] <= 1'b0;
          pipe_bank[stage]  <= '0;
        end
      end else begin
        pipe_valid[0] <= lane_grant[lane];
        pipe_bank[0]  <= lane_bank[lane];
        for (int unsigned stage = 1; stage < Latency; stage++) begin
          pipe_valid[stage] <= pipe_valid[stage-1];
          pipe_bank[stage]  <= pipe_bank[stage-1];
        end
      end
    end

    assign rsp_bank[lane]       = pipe_bank[Latency-1];
    assign lane_rsp_valid[lane] = pipe_valid[Latency-1];
    assign lane_rsp[lane]       = bank_rd_rsp[rsp_bank[lane]];
  end

`ifndef SYNTHESIS
  // Checks
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_check
    property p_one_grant;
      @(posedge clk) disable iff (!rst_n) $onehot0(
          bank_gnt[bank]
      );
    endproperty
    property p_grant_requested;
      @(posedge clk) disable iff (!rst_n) (bank_gnt[bank] & ~bank_req[bank]) == '0;
    endproperty
    property p_work_conserving;
      @(posedge clk) disable iff (!rst_n) (bank_req[bank] != '0) |-> bank_rd_valid[bank];
    endproperty
    a_one_grant :
    assert property (p_one_grant);
    a_grant_requested :
    assert property (p_grant_requested);
    a_work_conserving :
    assert property (p_work_conserving);
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_check
    property p_rsp_from_bank;
      @(posedge clk) disable iff (!rst_n)
        lane_rsp_valid[lane] |-> bank_rd_rsp_valid[rsp_bank[lane]];
    endproperty
    a_rsp_from_bank :
    assert property (p_rsp_from_bank);
  end
`endif

endmodule
