// Event counters

module krn_csr_counters
  import krn_pkg::*;
  import krn_csr_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgLarge,
  parameter type adm_qevt_t = logic,
  localparam int unsigned SlotBits = $clog2(krn_csr_pkg::NumCountSlots)
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
  // counter events
  input  krn_ingress_evt_t [Cfg.num_ports-1:0]  ingress_evt,
  input  krn_adm_evt_t [Cfg.num_ports-1:0]      adm_evt,
  input  krn_pfc_evt_t [Cfg.num_ports-1:0]      pfc_evt,
  input  krn_egress_evt_t [Cfg.num_ports-1:0]   egress_evt,
  input  adm_qevt_t [Cfg.num_ports-1:0]         adm_qevt,
  input  krn_wd_evt_t [Cfg.num_ports-1:0]       wd_evt,
  // counter read
  output logic                                  ready,
  input  logic                                  read_req,
  input  logic [krn_port_bits(Cfg)-1:0]         read_port,
  input  logic [SlotBits-1:0]                   read_slot,
  output logic                                  read_valid,
  output logic [Cfg.counter_bits-1:0]           read_count
);

  `include "krn_params.svh"


  // register the events
  krn_ingress_evt_t [NumPorts-1:0] ingress_q;
  krn_adm_evt_t [NumPorts-1:0]     adm_q;
  krn_pfc_evt_t [NumPorts-1:0]     pfc_q;
  krn_egress_evt_t [NumPorts-1:0]  egress_q;
  adm_qevt_t [NumPorts-1:0]        qevt_q;
  krn_wd_evt_t [NumPorts-1:0]      wd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_q <= '0;
      adm_q     <= '0;
      pfc_q     <= '0;
      egress_q  <= '0;
      qevt_q    <= '0;
      wd_q      <= '0;
    end else begin
      ingress_q <= ingress_evt;
      adm_q     <= adm_evt;
      pfc_q     <= pfc_evt;
      egress_q  <= egress_evt;
      qevt_q    <= adm_qevt;
      wd_q      <= wd_evt;
    end
  end

  // admission outcomes by (destination, queue, source)
  logic [NumPorts-1:0][NumQueues-1:0][NumPorts-1:0] mark_hits;
  logic [NumPorts-1:0][NumQueues-1:0][NumPorts-1:0] wred_hits;
  logic [NumPorts-1:0][NumQueues-1:0][NumPorts-1:0] pfc_hits;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned queue_index = 0; queue_index < NumQueues; queue_index++) begin
        for (int unsigned source = 0; source < NumPorts; source++) begin
          mark_hits[port][queue_index][source] = qevt_q[source].mark[port]
              && (qevt_q[source].queue_id == QueueBits'(queue_index));
          wred_hits[port][queue_index][source] = qevt_q[source].wred_drop[port]
              && (qevt_q[source].queue_id == QueueBits'(queue_index));
          pfc_hits[port][queue_index][source] = qevt_q[source].pfc_drop[port]
              && (qevt_q[source].queue_id == QueueBits'(queue_index));
        end
      end
    end
  end

  // map events to slot increments
  logic [NumCountSlots-1:0][ByteIncBits-1:0] inc [NumPorts];

  for (genvar port = 0; port < NumPorts; port++) begin : g_inc
    always_comb begin
      inc[port] = '0;
      inc[port][0]  = ByteIncBits'(ingress_q[port].rx_frame);
      inc[port][1]  = ByteIncBits'(ingress_q[port].disc_bad);
      inc[port][2]  = ByteIncBits'(ingress_q[port].disc_oversize);
      inc[port][3]  = ByteIncBits'(ingress_q[port].disc_runt);
      inc[port][4]  = ByteIncBits'(ingress_q[port].disc_empty);
      inc[port][5]  = ByteIncBits'(ingress_q[port].disc_alloc);
      inc[port][6]  = ByteIncBits'(ingress_q[port].ctrl_frame);
      inc[port][7]  = ByteIncBits'(adm_q[port].admit);
      inc[port][8]  = ByteIncBits'(adm_q[port].drop_shared);
      inc[port][9]  = ByteIncBits'(adm_q[port].drop_queue);
      inc[port][10] = ByteIncBits'(adm_q[port].drop_desc);
      inc[port][11] = ByteIncBits'(adm_q[port].drop_wred);
      inc[port][12] = ByteIncBits'(adm_q[port].drop_repl);
      inc[port][13] = ByteIncBits'(adm_q[port].drop_pfc);
      inc[port][14] = ByteIncBits'(adm_q[port].ecn_mark);
      inc[port][15] = ByteIncBits'(pfc_q[port].pause_rx);
      inc[port][16] = ByteIncBits'(pfc_q[port].ctrl_drop);
      inc[port][17] = ByteIncBits'(egress_q[port].tx_frame);
      inc[port][18] = ByteIncBits'(egress_q[port].underrun);
      inc[port][19] = ByteIncBits'(egress_q[port].returned);
      inc[port][20] = ByteIncBits'(egress_q[port].wd_drop);
      inc[port][SlotRxBytes] = ingress_q[port].rx_end ? ingress_q[port].rx_bytes : '0;
      for (int unsigned prio = 0; prio < NumPrios; prio++) begin
        inc[port][SlotPfcTx+prio]   = ByteIncBits'(pfc_q[port].pfc_tx[prio]);
        inc[port][SlotPfcRx+prio]   = ByteIncBits'(pfc_q[port].pfc_rx[prio]);
        inc[port][SlotWdFire+prio]  = ByteIncBits'(wd_q[port].fire[prio]);
        inc[port][SlotWdStorm+prio] = ByteIncBits'(wd_q[port].storm[prio]);
      end
      for (int unsigned queue_index = 0; queue_index < NumQueues; queue_index++) begin
        inc[port][queue_slot(KindEcnMark, queue_index)] =
            ByteIncBits'($countones(mark_hits[port][queue_index]));
        inc[port][queue_slot(KindWredDrop, queue_index)] =
            ByteIncBits'($countones(wred_hits[port][queue_index]));
        inc[port][queue_slot(KindPfcDrop, queue_index)] =
            ByteIncBits'($countones(pfc_hits[port][queue_index]));
        if (egress_q[port].queue_id == QueueBits'(queue_index)) begin
          inc[port][queue_slot(KindTxFrames, queue_index)] =
              ByteIncBits'(egress_q[port].tx_frame);
          inc[port][queue_slot(KindTxBytes, queue_index)] =
              egress_q[port].tx_frame ? egress_q[port].len : '0;
          inc[port][queue_slot(KindWdDrop, queue_index)] = ByteIncBits'(egress_q[port].wd_drop);
        end
      end
    end
  end

  // one bank per port
  logic [NumPorts-1:0]                  bank_ready;
  logic [NumPorts-1:0]                  bank_valid;
  logic [NumPorts-1:0][CounterBits-1:0] bank_count;

  for (genvar port = 0; port < NumPorts; port++) begin : g_bank
    krn_csr_count_bank #(
      .Cfg        (Cfg),
      .NumSlots   (NumCountSlots),
      .IncBits    (ByteIncBits),
      .FlushPeriod(FlushPeriod)
    ) u_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc       (inc[port]),
      .ready     (bank_ready[port]),
      .read_req  (read_req && (read_port == PortBits'(port))),
      .read_slot (read_slot),
      .read_valid(bank_valid[port]),
      .read_count(bank_count[port])
    );
  end

  assign ready = &bank_ready;

  // return the read count
  logic [PortBits-1:0] result_port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_port <= '0;
      read_valid  <= 1'b0;
      read_count  <= '0;
    end else begin
      if (read_req) begin
        result_port <= read_port;
      end
      read_valid <= |bank_valid;
      read_count <= bank_count[result_port];
    end
  end

`ifndef SYNTHESIS
  // checks
  for (genvar port = 0; port < NumPorts; port++) begin : g_check
    a_tx_or_drain: assert property (@(posedge clk) disable iff (!rst_n)
      !(egress_evt[port].tx_frame && egress_evt[port].wd_drop));
  end
  a_read_port_range: assert property (@(posedge clk) disable iff (!rst_n)
    read_req |-> (int'(read_port) < NumPorts));
`endif

endmodule
