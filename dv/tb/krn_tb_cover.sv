// Top-level cover points

module krn_tb_cover
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgBuild
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic [Cfg.num_ports-1:0][  Cfg.port_data_bits-1:0] rx_tdata,
    input logic [Cfg.num_ports-1:0][Cfg.port_data_bits/8-1:0] rx_tkeep,
    input logic [Cfg.num_ports-1:0]                           rx_tlast,
    input logic [Cfg.num_ports-1:0]                           rx_tvalid,
    input logic [Cfg.num_ports-1:0]                           rx_tready,
    input logic [Cfg.num_ports-1:0][       Cfg.num_ports+4:0] rx_tuser,
    input logic [Cfg.num_ports-1:0][  Cfg.port_data_bits-1:0] tx_tdata,
    input logic [Cfg.num_ports-1:0][Cfg.port_data_bits/8-1:0] tx_tkeep,
    input logic [Cfg.num_ports-1:0]                           tx_tlast,
    input logic [Cfg.num_ports-1:0]                           tx_tvalid,
    input logic [Cfg.num_ports-1:0]                           tx_tready,
    input logic [Cfg.num_ports-1:0]                           tx_tuser
);
  localparam int unsigned NumPorts = Cfg.num_ports;
  localparam int unsigned BeatBytes = Cfg.port_data_bits / 8;
  localparam int unsigned HeadBytes = 64;
  localparam int unsigned ResetFrameBytes = 300;
  localparam int unsigned ResetPositions = (ResetFrameBytes + BeatBytes - 1) / BeatBytes - 1;
  localparam int unsigned FcsBytes = 4;
  localparam int unsigned NumLengthBins = 5;
  localparam int unsigned LengthLow[NumLengthBins] = '{64, 65, 1518, 9215, 9216};
  localparam int unsigned LengthHigh[NumLengthBins] = '{64, 69, 1518, 9215, 9216};
  localparam int unsigned ZeroAfterCycles = 100;

  typedef logic [HeadBytes-1:0][7:0] head_t;

  // Ignore the reset edge at power-up, because the counters below are random until then
  bit reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Frame ends seen on receive, with the parsed header
  logic [NumPorts-1:0]                  rx_end;
  logic [NumPorts-1:0][           15:0] rx_length;
  logic [NumPorts-1:0][            1:0] rx_tags;
  logic [NumPorts-1:0]                  rx_ipv4;
  logic [NumPorts-1:0]                  rx_ipv6;
  logic [NumPorts-1:0]                  rx_trust_dscp;
  logic [NumPorts-1:0][           15:0] rx_beats;
  logic [NumPorts-1:0]                  rx_pfc_during_tx;
  logic [NumPorts-1:0]                  rx_zero_after_pause;

  // Frames on transmit
  logic [NumPorts-1:0]                  tx_open;
  logic [NumPorts-1:0][           15:0] tx_beats;
  logic [NumPorts-1:0][NumLossless-1:0] tx_xoff_sent;
  logic [NumPorts-1:0][NumLossless-1:0] tx_xon_sent;

  // Internal events
  logic [NumPorts-1:0][  NumQueues-1:0] queue_served;
  logic [NumPorts-1:0]                  reserve_beside_returned;
  logic [NumPorts-1:0][            6:0] reason_counted;
  logic [NumPorts-1:0][            5:0] drop_counted;

  // Count the enabled bytes of a beat
  function automatic int unsigned keep_count(input logic [BeatBytes-1:0] keep);
    int unsigned total = 0;
    for (int lane = 0; lane < BeatBytes; lane++) total += int'(keep[lane]);
    return total;
  endfunction

  // Lay the bytes of a beat over the header captured so far
  function automatic head_t head_merge(input head_t head, input int unsigned offset,
                                       input logic [Cfg.port_data_bits-1:0] data,
                                       input logic [BeatBytes-1:0] keep);
    head_t merged = head;
    for (int lane = 0; lane < BeatBytes; lane++) begin
      if (keep[lane] && offset + lane < HeadBytes) merged[offset+lane] = data[8*lane+:8];
    end
    return merged;
  endfunction

  function automatic logic [15:0] head_word(input head_t head, input int unsigned offset);
    return {head[offset], head[offset+1]};
  endfunction

  function automatic logic is_pfc(input head_t head);
    return head_word(head, 12) == 16'h8808 && head_word(head, 14) == 16'h0101;
  endfunction

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic                            rx_fire;
    logic                            rx_start;
    int unsigned                     rx_offset;
    head_t                           rx_head;
    head_t                           rx_head_now;
    logic        [        15:0]      ether_outer;
    logic        [        15:0]      ether_middle;
    logic        [        15:0]      ether_inner;
    logic        [NumPrios-1:0]      rx_pfc_enable;
    logic        [NumPrios-1:0][7:0] since_pause;
    logic                            tx_fire;
    int unsigned                     tx_offset;
    head_t                           tx_head;
    head_t                           tx_head_now;
    logic        [NumPrios-1:0]      tx_paused;

    // Receive beats
    assign rx_fire = rx_tvalid[p] && rx_tready[p];
    assign rx_start = rx_tuser[p][0];
    assign rx_offset = rx_start ? 0 : 32'(rx_beats[p]) * BeatBytes;
    assign rx_head_now = head_merge(rx_head, rx_offset, rx_tdata[p], rx_tkeep[p]);
    assign rx_end[p] = rx_fire && rx_tlast[p];
    assign rx_length[p] = 16'(rx_offset + keep_count(rx_tkeep[p]));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rx_beats[p] <= '0;
      end else if (rx_fire) begin
        rx_head <= rx_head_now;
        rx_beats[p] <= rx_tlast[p] ? '0 : 16'(rx_offset / BeatBytes + 1);
      end
    end

    // Parse tags and EtherType
    assign ether_outer  = head_word(rx_head_now, 12);
    assign ether_middle = head_word(rx_head_now, 16);
    assign ether_inner  = head_word(rx_head_now, 20);

    always_comb begin
      logic [15:0] ether_type;
      rx_tags[p] = 2'd0;
      ether_type = ether_outer;
      if (ether_outer == 16'h8100 || ether_outer == 16'h88a8) begin
        rx_tags[p] = 2'd1;
        ether_type = ether_middle;
        if (ether_middle == 16'h8100) begin
          rx_tags[p] = 2'd2;
          ether_type = ether_inner;
        end
      end
      rx_ipv4[p] = ether_type == 16'h0800;
      rx_ipv6[p] = ether_type == 16'h86dd;
    end

    assign rx_trust_dscp[p] = tb_top.dut.port_cfg[p].trust_dscp;

    // Time received PFC pauses per priority
    always_comb begin
      rx_pfc_enable = '0;
      if (rx_end[p] && is_pfc(rx_head_now)) rx_pfc_enable = rx_head_now[17];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        since_pause <= '1;
      end else begin
        for (int prio = 0; prio < NumPrios; prio++) begin
          if (rx_pfc_enable[prio] && head_word(rx_head_now, 18 + 2 * prio) != '0) begin
            since_pause[prio] <= '0;
          end else if (since_pause[prio] != '1) begin
            since_pause[prio] <= since_pause[prio] + 8'd1;
          end
        end
      end
    end

    always_comb begin
      rx_zero_after_pause[p] = 1'b0;
      for (int prio = 0; prio < NumPrios; prio++) begin
        if (rx_pfc_enable[prio] && head_word(
                rx_head_now, 18 + 2 * prio
            ) == '0 && since_pause[prio] < ZeroAfterCycles)
          rx_zero_after_pause[p] = 1'b1;
      end
    end

    assign rx_pfc_during_tx[p] = rx_pfc_enable != '0 && tx_open[p];

    // Transmit beats
    assign tx_fire = tx_tvalid[p] && tx_tready[p];
    assign tx_offset = tx_tuser[p] ? 0 : 32'(tx_beats[p]) * BeatBytes;
    assign tx_head_now = head_merge(tx_head, tx_offset, tx_tdata[p], tx_tkeep[p]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tx_open[p]  <= 1'b0;
        tx_beats[p] <= '0;
      end else if (tx_fire) begin
        tx_head     <= tx_head_now;
        tx_open[p]  <= !tx_tlast[p];
        tx_beats[p] <= tx_tlast[p] ? '0 : 16'(tx_offset / BeatBytes + 1);
      end
    end

    // Sort the PFC frames sent into XOFF and XON per group
    always_comb begin
      tx_xoff_sent[p] = '0;
      tx_xon_sent[p]  = '0;
      if (tx_fire && tx_tlast[p] && is_pfc(tx_head_now)) begin
        for (int prio = 0; prio < NumPrios; prio++) begin
          logic [2:0] group;
          group = tb_top.dut.port_cfg[p].prio_group[prio];
          if (tx_head_now[17][prio] && group < NumLossless) begin
            if (head_word(tx_head_now, 18 + 2 * prio) != '0) tx_xoff_sent[p][group] = 1'b1;
            else if (tx_paused[prio]) tx_xon_sent[p][group] = 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tx_paused <= '0;
      end else if (tx_fire && tx_tlast[p] && is_pfc(tx_head_now)) begin
        for (int prio = 0; prio < NumPrios; prio++) begin
          if (tx_head_now[17][prio]) tx_paused[prio] <= head_word(tx_head_now, 18 + 2 * prio) != '0;
        end
      end
    end

    // Pick up internal events
    always_comb begin
      for (int queue = 0; queue < NumQueues; queue++) begin
        queue_served[p][queue] = tb_top.dut.served_valid[p] &&
            tb_top.dut.served_queue[p] == QueueBits'(queue);
      end
    end

    assign reserve_beside_returned[p] = tb_top.dut.g_port[p].u_egress.u_ret_store.serve_valid &&
        32'(tb_top.dut.g_port[p].u_egress.u_ret_store.count[
            tb_top.dut.g_port[p].u_egress.u_ret_store.serve_queue]) -
        32'(tb_top.dut.g_port[p].u_egress.u_ret_store.served[
            tb_top.dut.g_port[p].u_egress.u_ret_store.serve_queue]) >= 2;

    assign reason_counted[p] = {
      tb_top.dut.ingress_evt[p].disc_bad,
      tb_top.dut.ingress_evt[p].disc_oversize,
      tb_top.dut.ingress_evt[p].disc_runt,
      tb_top.dut.ingress_evt[p].disc_empty,
      tb_top.dut.ingress_evt[p].disc_alloc,
      tb_top.dut.pfc_evt[p].ctrl_drop,
      tb_top.dut.egress_evt[p].wd_drop
    };

    assign drop_counted[p] = {
      tb_top.dut.adm_evt[p].drop_shared,
      tb_top.dut.adm_evt[p].drop_queue,
      tb_top.dut.adm_evt[p].drop_desc,
      tb_top.dut.adm_evt[p].drop_wred,
      tb_top.dut.adm_evt[p].drop_repl,
      tb_top.dut.adm_evt[p].drop_pfc
    };

    // Wire lengths on every receive port
    for (genvar bin = 0; bin < NumLengthBins; bin++) begin : g_length
      c_length :
      cover property (@(posedge clk) disable iff (!rst_n)
          rx_end[p] && !rx_tuser[p][1] &&
          32'(rx_length[p]) + FcsBytes >= LengthLow[bin] &&
          32'(rx_length[p]) + FcsBytes <= LengthHigh[bin]);
    end
  end

  // Tags, IP versions and DSCP trust
  for (genvar tags = 0; tags < 3; tags++) begin : g_tags
    c_tags :
    cover property (@(posedge clk) disable iff (!rst_n) |(rx_end & rx_tags_is(tags)));
  end

  function automatic logic [NumPorts-1:0] rx_tags_is(input int unsigned tags);
    logic [NumPorts-1:0] match;
    for (int port = 0; port < NumPorts; port++) match[port] = rx_tags[port] == 2'(tags);
    return match;
  endfunction

  c_ipv4_trust :
  cover property (@(posedge clk) disable iff (!rst_n) |(rx_end & rx_ipv4 & rx_trust_dscp));
  c_ipv4_no_trust :
  cover property (@(posedge clk) disable iff (!rst_n) |(rx_end & rx_ipv4 & ~rx_trust_dscp));
  c_ipv6_trust :
  cover property (@(posedge clk) disable iff (!rst_n) |(rx_end & rx_ipv6 & rx_trust_dscp));
  c_ipv6_no_trust :
  cover property (@(posedge clk) disable iff (!rst_n) |(rx_end & rx_ipv6 & ~rx_trust_dscp));

  // Every queue serving a frame
  for (genvar queue = 0; queue < NumQueues; queue++) begin : g_queue
    logic [NumPorts-1:0] served;
    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      assign served[p] = queue_served[p][queue];
    end
    c_served :
    cover property (@(posedge clk) disable iff (!rst_n) |served);
  end

  // Every drop and discard reason
  c_disc_bad :
  cover property (@(posedge clk) disable iff (!rst_n) reason_any(6));
  c_disc_oversize :
  cover property (@(posedge clk) disable iff (!rst_n) reason_any(5));
  c_disc_runt :
  cover property (@(posedge clk) disable iff (!rst_n) reason_any(4));
  c_disc_empty :
  cover property (@(posedge clk) disable iff (!rst_n) reason_any(3));
  c_disc_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) reason_any(2));
  c_ctrl_drop :
  cover property (@(posedge clk) disable iff (!rst_n) reason_any(1));
  c_wd_drop :
  cover property (@(posedge clk) disable iff (!rst_n) reason_any(0));
  c_drop_shared :
  cover property (@(posedge clk) disable iff (!rst_n) drop_any(5));
  c_drop_queue :
  cover property (@(posedge clk) disable iff (!rst_n) drop_any(4));
  c_drop_desc :
  cover property (@(posedge clk) disable iff (!rst_n) drop_any(3));
  c_drop_wred :
  cover property (@(posedge clk) disable iff (!rst_n) drop_any(2));
  c_drop_repl :
  cover property (@(posedge clk) disable iff (!rst_n) drop_any(1));
  c_drop_pfc :
  cover property (@(posedge clk) disable iff (!rst_n) drop_any(0));

  function automatic logic reason_any(input int unsigned index);
    logic hit = 1'b0;
    for (int port = 0; port < NumPorts; port++) hit |= reason_counted[port][index];
    return hit;
  endfunction

  function automatic logic drop_any(input int unsigned index);
    logic hit = 1'b0;
    for (int port = 0; port < NumPorts; port++) hit |= drop_counted[port][index];
    return hit;
  endfunction

  // PFC received during a transmit frame, and a quick zero time
  c_pfc_during_tx :
  cover property (@(posedge clk) disable iff (!rst_n) |rx_pfc_during_tx);
  c_zero_after_pause :
  cover property (@(posedge clk) disable iff (!rst_n) |rx_zero_after_pause);

  // Returned frame served again while others of its queue wait
  c_reserve_beside_returned :
  cover property (@(posedge clk) disable iff (!rst_n) |reserve_beside_returned);

  // Reset after every beat of a 300-byte frame
  for (genvar beat = 1; beat <= ResetPositions; beat++) begin : g_reset
    logic [NumPorts-1:0] rx_at;
    logic [NumPorts-1:0] tx_at;
    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      assign rx_at[p] = rx_beats[p] == 16'(beat);
      assign tx_at[p] = tx_beats[p] == 16'(beat);
    end
    c_reset_rx :
    cover property (@(posedge clk) reset_seen && $fell(rst_n) && |rx_at);
    c_reset_tx :
    cover property (@(posedge clk) reset_seen && $fell(rst_n) && |tx_at);
  end

  // XOFF and XON sent for every lossless group
  for (genvar group = 0; group < NumLossless; group++) begin : g_group
    logic [NumPorts-1:0] xoff_sent;
    logic [NumPorts-1:0] xon_sent;
    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      assign xoff_sent[p] = tx_xoff_sent[p][group];
      assign xon_sent[p]  = tx_xon_sent[p][group];
    end
    c_xoff_sent :
    cover property (@(posedge clk) disable iff (!rst_n) |xoff_sent);
    c_xon_sent :
    cover property (@(posedge clk) disable iff (!rst_n) |xon_sent);
  end
endmodule
