// Admission decision of every port

module krn_adm_decide
  import krn_pkg::*;
#(
    parameter  krn_cfg_t    Cfg            = KrnCfgLarge,
    parameter  type         adm_req_t      = logic,
    parameter  type         adm_rsp_t      = logic,
    parameter  type         adm_qevt_t     = logic,
    parameter  int unsigned PendingCycles  = 12,
    parameter  int unsigned DescLagCycles  = 3,
    localparam int unsigned DescCountWidth = $clog2(Cfg.descs_per_port + 1)
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // requests and answers
    input  logic         [Cfg.num_ports-1:0]                     req_valid,
    input  adm_req_t     [Cfg.num_ports-1:0]                     req,
    output logic         [Cfg.num_ports-1:0]                     rsp_valid,
    output adm_rsp_t     [Cfg.num_ports-1:0]                     rsp,
    output krn_adm_evt_t [Cfg.num_ports-1:0]                     evt,
    output adm_qevt_t    [Cfg.num_ports-1:0]                     qevt,
    // WRED outcomes by destination, aligned with the registered requests
    input  logic         [Cfg.num_ports-1:0][ Cfg.num_ports-1:0] wred_mark,
    input  logic         [Cfg.num_ports-1:0][ Cfg.num_ports-1:0] wred_drop,
    // registered status of groups, ports and queues
    input  logic         [Cfg.num_ports-1:0][     NumGroups-1:0] min_full,
    input  logic         [Cfg.num_ports-1:0][     NumGroups-1:0] shared_full,
    input  logic         [Cfg.num_ports-1:0][   NumLossless-1:0] headroom_full,
    input  logic         [Cfg.num_ports-1:0][DescCountWidth-1:0] desc_spare,
    input  logic         [Cfg.num_ports-1:0]                     repl_full,
    input  logic         [Cfg.num_ports-1:0][     NumQueues-1:0] queue_full,
    input  logic         [   ThreshBits-1:0]                     pool_free
);

  `include "krn_params.svh"

  localparam int unsigned RoomBits = $clog2(2 * Cfg.num_ports + 1);
  localparam int unsigned CountBits = $clog2(Cfg.num_ports + 1);
  localparam int unsigned PendingBits = $clog2(PendingCycles * Cfg.num_ports + 1);

  // Register the requests
  logic     [NumPorts-1:0]               stage_valid;
  adm_req_t [NumPorts-1:0]               stage_req;
  logic     [NumPorts-1:0][CopyBits-1:0] stage_copies;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid  <= '0;
      stage_req    <= '0;
      stage_copies <= '0;
    end else begin
      stage_valid <= req_valid;
      stage_req   <= req;
      for (int port = 0; port < NumPorts; port++) begin
        stage_copies[port] <= CopyBits'($countones(req[port].dest));
      end
    end
  end

  // Add up the copies of recent admissions
  // desc_spare counts an admission only from DescLagCycles cycles after it, so the copies
  // of the admissions in between are taken off here. A lossy frame is counted with every
  // requested copy, also those a queue limit drops.
  localparam int unsigned RecentBits = $clog2(DescLagCycles * Cfg.num_ports + 1);

  logic [NumPorts-1:0][DescLagCycles-1:0][CopyBits-1:0] recent_copies;
  logic [NumPorts-1:0][   RecentBits-1:0]               recent_total;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      recent_total[port] = '0;
      for (int lag = 0; lag < DescLagCycles; lag++) begin
        recent_total[port] += RecentBits'(recent_copies[port][lag]);
      end
    end
  end

  // Look up request status
  logic [NumPorts-1:0]               lossless;
  logic [NumPorts-1:0]               past_min;
  logic [NumPorts-1:0]               past_limit;
  logic [NumPorts-1:0]               headroom_out;
  logic [NumPorts-1:0]               multicast;
  logic [NumPorts-1:0][NumPorts-1:0] dest_open;
  logic [NumPorts-1:0][NumPorts-1:0] dest_pass;
  logic [NumPorts-1:0][NumPorts-1:0] limit_cut;
  logic [NumPorts-1:0][NumPorts-1:0] wred_cut;
  logic [NumPorts-1:0]               queue_drop;
  logic [NumPorts-1:0]               desc_drop;
  logic [NumPorts-1:0]               repl_drop;
  logic [NumPorts-1:0]               candidate;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      logic [2:0] group;
      logic [NumPorts-1:0] dest;
      group = (stage_req[port].group > 3'(LossyGroup)) ? 3'(LossyGroup) : stage_req[port].group;
      dest = stage_req[port].dest;
      lossless[port] = stage_req[port].lossless && (group < 3'(NumLossless));
      past_min[port] = min_full[port][group];
      past_limit[port] = shared_full[port][group];
      headroom_out[port] = headroom_full[port][group[1:0]];
      multicast[port] = ((dest & (dest - NumPorts'(1))) != '0);
      for (int eport = 0; eport < NumPorts; eport++) begin
        dest_open[port][eport] = !queue_full[eport][stage_req[port].queue_id];
      end
      limit_cut[port] = lossless[port] ? '0 : (dest & ~dest_open[port]);
      wred_cut[port] = lossless[port] ? '0 : (dest & dest_open[port] & wred_drop[port]);
      dest_pass[port] = dest & ~limit_cut[port] & ~wred_cut[port];
      queue_drop[port] = (dest_pass[port] == '0);
      desc_drop[port] = (DescCountWidth'(recent_total[port]) + DescCountWidth'(stage_copies[port])) >
          desc_spare[port];
      repl_drop[port] = multicast[port] && repl_full[port];
      candidate[port] = stage_valid[port] && past_min[port] && !past_limit[port] &&
          (lossless[port] || (!queue_drop[port] && !desc_drop[port] && !repl_drop[port]));
    end
  end

  // Hold recent shared-pool decisions until their cells are charged
  logic [PendingCycles-1:0][CountBits-1:0] history;
  logic [  PendingBits-1:0]                pending;
  logic [     RoomBits-1:0]                room_base;
  logic [     RoomBits-1:0]                room;
  logic [     NumPorts-1:0]                counted;
  logic [    CountBits-1:0]                counted_total;

  assign room = (room_base > RoomBits'(history[0])) ? room_base - RoomBits'(history[0]) : '0;

  // Rotate the first port of the pool check every cycle
  logic [PortBits-1:0] first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first <= '0;
    end else if (first == PortBits'(NumPorts - 1)) begin
      first <= '0;
    end else begin
      first <= first + PortBits'(1);
    end
  end

  // Count set bits up to each port, in a tree of log2 levels
  function automatic logic [NumPorts-1:0][CountBits-1:0] count_upto(
      input logic [NumPorts-1:0] bits);
    logic [NumPorts-1:0][CountBits-1:0] sum;
    for (int port = 0; port < NumPorts; port++) begin
      sum[port] = CountBits'(bits[port]);
    end
    for (int level = 0; (1 << level) < NumPorts; level++) begin
      for (int port = 0; port < NumPorts; port++) begin
        if (((port >> level) & 1) == 1) begin
          sum[port] += sum[((port>>level)<<level)-1];
        end
      end
    end
    return sum;
  endfunction

  // Serialize the pool check in rotated port order
  // A candidate takes pool room only while earlier candidates of the cycle left some, so
  // the first room candidates from the first port on pass. Prefix counts in plain port
  // order, less the count before the first port, give the rotated counts.
  logic [ NumPorts-1:0][CountBits-1:0] upto;
  logic [ NumPorts-1:0][CountBits-1:0] prefix;
  logic [CountBits-1:0]                prefix_total;
  logic [CountBits-1:0]                before_first;
  logic [ NumPorts-1:0][CountBits-1:0] ahead;
  logic [ NumPorts-1:0]                pool_out;

  assign upto = count_upto(candidate);

  always_comb begin
    before_first = '0;
    for (int port = 0; port < NumPorts; port++) begin
      prefix[port] = upto[port] - CountBits'(candidate[port]);
      if (first == PortBits'(port)) begin
        before_first = prefix[port];
      end
    end
    prefix_total = upto[NumPorts-1];
    for (int port = 0; port < NumPorts; port++) begin
      if (PortBits'(port) >= first) begin
        ahead[port] = prefix[port] - before_first;
      end else begin
        ahead[port] = prefix[port] + prefix_total - before_first;
      end
      pool_out[port] = (RoomBits'(ahead[port]) >= room);
      counted[port]  = candidate[port] && !pool_out[port];
    end
  end

  // The candidates that pass are the first room of them, so their count needs no adder tree.
  assign counted_total = (RoomBits'(prefix_total) < room) ? prefix_total : CountBits'(room);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history   <= '0;
      pending   <= '0;
      room_base <= '0;
    end else begin
      history <= {history[PendingCycles-2:0], counted_total};
      pending <= pending + PendingBits'(counted_total) - PendingBits'(history[PendingCycles-1]);
      if (ThreshBits'(pending) >= pool_free) begin
        room_base <= '0;
      end else if ((pool_free - ThreshBits'(pending)) > ThreshBits'(2 * NumPorts)) begin
        room_base <= RoomBits'(2 * NumPorts);
      end else begin
        room_base <= RoomBits'(pool_free - ThreshBits'(pending));
      end
    end
  end

  // Pick one reason per request
  krn_drop_e [NumPorts-1:0] reason;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      logic shared_drop;
      shared_drop = past_min[port] && (past_limit[port] || pool_out[port]);
      if (lossless[port]) begin
        reason[port] = (shared_drop && headroom_out[port]) ? DropPfc : DropNone;
      end else if (shared_drop) begin
        reason[port] = DropShared;
      end else if (queue_drop[port]) begin
        reason[port] = (limit_cut[port] != '0) ? DropQueue : DropWred;
      end else if (desc_drop[port]) begin
        reason[port] = DropDesc;
      end else if (repl_drop[port]) begin
        reason[port] = DropRepl;
      end else begin
        reason[port] = DropNone;
      end
    end
  end

  // Shift in admitted copies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_copies <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        recent_copies[port] <= {
          recent_copies[port][DescLagCycles-2:0],
          (stage_valid[port] && (reason[port] == DropNone)) ? stage_copies[port] : CopyBits'(0)
        };
      end
    end
  end

  // Find the copy outcomes that count
  // Copies cut by a queue limit or by WRED count when the frame is admitted or when no copy
  // is left. A frame dropped whole for another reason counts only that reason.
  logic [NumPorts-1:0]               cuts_count;
  logic [NumPorts-1:0][NumPorts-1:0] marked;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      cuts_count[port] = stage_valid[port] && ((reason[port] == DropNone) ||
          (reason[port] == DropQueue) || (reason[port] == DropWred));
      marked[port] = (reason[port] == DropNone) ? (dest_pass[port] & wred_mark[port]) : '0;
    end
  end

  // Register the answers and events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= '0;
      rsp       <= '0;
      evt       <= '0;
      qevt      <= '0;
    end else begin
      rsp_valid <= stage_valid;
      for (int port = 0; port < NumPorts; port++) begin
        rsp[port].admit <= (reason[port] == DropNone);
        rsp[port].reason <= reason[port];
        rsp[port].dest <= (reason[port] == DropNone) ? dest_pass[port] : '0;
        rsp[port].mark <= marked[port];
        evt[port].admit <= stage_valid[port] && (reason[port] == DropNone);
        evt[port].drop_shared <= stage_valid[port] && (reason[port] == DropShared);
        evt[port].drop_queue <= cuts_count[port] && (limit_cut[port] != '0);
        evt[port].drop_desc <= stage_valid[port] && (reason[port] == DropDesc);
        evt[port].drop_wred <= cuts_count[port] && (wred_cut[port] != '0);
        evt[port].drop_repl <= stage_valid[port] && (reason[port] == DropRepl);
        evt[port].drop_pfc <= stage_valid[port] && (reason[port] == DropPfc);
        evt[port].ecn_mark <= stage_valid[port] && (marked[port] != '0);
        qevt[port].queue_id <= stage_valid[port] ? stage_req[port].queue_id : '0;
        qevt[port].mark <= stage_valid[port] ? marked[port] : '0;
        qevt[port].wred_drop <= cuts_count[port] ? wred_cut[port] : '0;
        qevt[port].pfc_drop <= (stage_valid[port] && (reason[port] == DropPfc)) ?
            stage_req[port].dest : '0;
      end
    end
  end

  // Sink unused request fields
  logic unused_req_fields;

  always_comb begin
    unused_req_fields = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      unused_req_fields ^= ^{stage_req[port].prio, stage_req[port].ect, stage_req[port].ce};
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_counted_total;
    @(posedge clk) disable iff (!rst_n) counted_total == CountBits'($countones(
        counted
    ));
  endproperty
  a_counted_total :
  assert property (p_counted_total);

  for (genvar port = 0; port < Cfg.num_ports; port++) begin : g_check
    property p_one_answer;
      @(posedge clk) disable iff (!rst_n) req_valid[port] |-> ##2 rsp_valid[port];
    endproperty
    a_one_answer :
    assert property (p_one_answer);

    property p_dest_subset;
      @(posedge clk) disable iff (!rst_n) stage_valid[port] |=> (rsp[port].dest & ~$past(
          stage_req[port].dest
      )) == '0;
    endproperty
    a_dest_subset :
    assert property (p_dest_subset);

    property p_lossless_policy;
      @(posedge clk) disable iff (!rst_n)
        stage_valid[port] && lossless[port] |=> rsp[port].admit || rsp[port].reason == DropPfc;
    endproperty
    a_lossless_policy :
    assert property (p_lossless_policy);

    property p_wred_drop_lossy;
      @(posedge clk) disable iff (!rst_n) stage_valid[port] && lossless[port] |->
          wred_drop[port] == '0;
    endproperty
    a_wred_drop_lossy :
    assert property (p_wred_drop_lossy);

    property p_wred_mark_ecn;
      @(posedge clk) disable iff (!rst_n)
        stage_valid[port] && !stage_req[port].ect && !stage_req[port].ce |->
          wred_mark[port] == '0;
    endproperty
    a_wred_mark_ecn :
    assert property (p_wred_mark_ecn);

    property p_wred_outcome_requested;
      @(posedge clk) disable iff (!rst_n)
        ((wred_mark[port] | wred_drop[port]) & ~stage_req[port].dest) == '0;
    endproperty
    a_wred_outcome_requested :
    assert property (p_wred_outcome_requested);

    property p_request_dest;
      @(posedge clk) disable iff (!rst_n) req_valid[port] |-> req[port].dest != '0;
    endproperty
    a_request_dest :
    assert property (p_request_dest);
  end
`endif

endmodule
