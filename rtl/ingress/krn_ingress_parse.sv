// Ingress header parser and classifier

module krn_ingress_parse
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type hdr_tok_t = logic,
    parameter type adm_req_t = logic,
    parameter type start_rec_t = logic
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // classification settings
    input  logic                           trust_dscp,
    input  logic       [         2:0]      default_prio,
    input  logic       [NumPrios-1:0][2:0] pcp_prio,
    input  logic       [        63:0][2:0] dscp_prio,
    input  logic       [NumPrios-1:0][1:0] tc_mc_queue,
    // header tokens
    input  logic                           tok_valid,
    input  hdr_tok_t                       tok,
    // admission requests and frame start records
    output logic                           adm_req_valid,
    output adm_req_t                       adm_req,
    output logic                           start_push,
    output start_rec_t                     start_rec
);

  `include "krn_params.svh"

  localparam int unsigned CellByteBits = $clog2(Cfg.cell_bytes + 1);
  localparam int unsigned WindowBytes = 32;
  localparam int unsigned WindowBase = 32;
  localparam int unsigned IndexBits = 4;
  localparam int unsigned FirstLateIndex = 6;
  localparam logic [15:0] TpidCustomer = 16'h8100;
  localparam logic [15:0] TpidService = 16'h88A8;
  localparam logic [15:0] EtherTypeIpv4 = 16'h0800;
  localparam logic [15:0] EtherTypeIpv6 = 16'h86DD;
  localparam logic [7:0] ProtoUdp = 8'd17;
  localparam logic [15:0] RoceUdpPort = 16'd4791;
  localparam logic [7:0] OpcodeCnp = 8'h81;

  typedef logic [7:0] byte_t;

  // Frame fields carried down the pipeline
  typedef struct packed {
    logic [WindowBytes*8-1:0] window;
    logic [CellByteBits-1:0]  bytes;
    logic                     ends;
    logic                     fault;
    logic [NumPorts-1:0]      dest;
    logic                     multicast;
    logic [2:0]               tc;
  } carry_t;

  // Stage 1, link layer
  logic   [             15:0]      type12;
  logic   [             15:0]      type16;
  logic   [             15:0]      type20;
  logic   [              1:0]      tok_vlans;
  logic                            p1_valid;
  logic                            p1_cell0;
  logic                            p1_cell1;
  carry_t                          p1;
  logic   [     NumPrios-1:0][2:0] p1_prio_group;
  logic   [  NumLossless-1:0]      p1_lossless;
  logic   [              1:0]      p1_vlans;
  logic   [             15:0]      p1_ethertype;
  logic   [              2:0]      p1_pcp;
  byte_t                           p1_ver_ihl;
  byte_t                           p1_tos;
  byte_t                           p1_next;
  byte_t                           p1_frag;
  byte_t                           p1_proto;

  // Stage 2, network layer
  logic                            p2_valid;
  logic                            p2_cell0;
  logic                            p2_cell1;
  carry_t                          p2;
  logic   [     NumPrios-1:0][2:0] p2_prio_group;
  logic   [  NumLossless-1:0]      p2_lossless;
  logic   [              1:0]      p2_vlans;
  logic   [              2:0]      p2_pcp;
  logic   [              1:0]      p2_ip_ver;
  logic   [              5:0]      p2_dscp;
  logic   [              1:0]      p2_ecn;
  logic                            p2_udp;
  logic   [    IndexBits-1:0]      p2_index;

  // Stage 3, class and group
  logic                            p3_valid;
  logic                            p3_cell0;
  logic                            p3_cell1;
  carry_t                          p3;
  logic   [              1:0]      p3_vlans;
  logic   [              1:0]      p3_ip_ver;
  logic   [              2:0]      p3_prio;
  logic   [              2:0]      p3_group;
  logic                            p3_lossless;
  logic                            p3_ect;
  logic                            p3_ce;
  logic                            p3_udp;
  logic                            p3_late;
  logic   [    IndexBits-1:0]      p3_index;

  // Decision stage
  logic                            d_valid;
  logic                            d_wait;
  carry_t                          d;
  logic   [              1:0]      d_vlans;
  logic   [              1:0]      d_ip_ver;
  logic   [              2:0]      d_prio;
  logic   [              2:0]      d_group;
  logic                            d_lossless;
  logic                            d_ect;
  logic                            d_ce;
  logic                            d_udp;
  logic   [    IndexBits-1:0]      d_index;
  logic                            d_issue;
  logic                            d_late;
  byte_t  [2*WindowBytes-1:0]      d_window;
  logic   [   CellByteBits:0]      d_avail;
  logic   [   CellByteBits:0]      d_needed;
  logic                            d_cnp;
  logic                            d_empty;
  logic                            d_request;
  logic   [    QueueBits-1:0]      d_queue;

  function automatic byte_t cell_byte(input logic [CellBits-1:0] bytes, input int unsigned pos);
    return bytes[8*pos+:8];
  endfunction

  function automatic logic is_tpid(input logic [15:0] value);
    return (value == TpidCustomer) || (value == TpidService);
  endfunction

  // Find VLAN tags and the network header
  assign type12 = {cell_byte(tok.data, 12), cell_byte(tok.data, 13)};
  assign type16 = {cell_byte(tok.data, 16), cell_byte(tok.data, 17)};
  assign type20 = {cell_byte(tok.data, 20), cell_byte(tok.data, 21)};

  always_comb begin
    if (is_tpid(type12) && is_tpid(type16)) begin
      tok_vlans = 2'd2;
    end else if (is_tpid(type12)) begin
      tok_vlans = 2'd1;
    end else begin
      tok_vlans = 2'd0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= tok_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tok_valid) begin
      case (tok_vlans)
        2'd2:    p1_ethertype <= type20;
        2'd1:    p1_ethertype <= type16;
        default: p1_ethertype <= type12;
      endcase
      p1_pcp <= cell_byte(tok.data, 14) [7:5];
      case (tok_vlans)
        2'd2: begin
          p1_ver_ihl <= cell_byte(tok.data, 22);
          p1_tos     <= cell_byte(tok.data, 23);
          p1_next    <= cell_byte(tok.data, 28);
          p1_frag    <= cell_byte(tok.data, 29);
          p1_proto   <= cell_byte(tok.data, 31);
        end
        2'd1: begin
          p1_ver_ihl <= cell_byte(tok.data, 18);
          p1_tos     <= cell_byte(tok.data, 19);
          p1_next    <= cell_byte(tok.data, 24);
          p1_frag    <= cell_byte(tok.data, 25);
          p1_proto   <= cell_byte(tok.data, 27);
        end
        default: begin
          p1_ver_ihl <= cell_byte(tok.data, 14);
          p1_tos     <= cell_byte(tok.data, 15);
          p1_next    <= cell_byte(tok.data, 20);
          p1_frag    <= cell_byte(tok.data, 21);
          p1_proto   <= cell_byte(tok.data, 23);
        end
      endcase
      p1_cell0 <= tok.cell0;
      p1_cell1 <= tok.cell1;
      p1.window <= tok.cell1 ? tok.data[WindowBytes*8-1:0] : tok.data[WindowBase*8+:WindowBytes*8];
      p1.bytes <= tok.bytes;
      p1.ends <= tok.ends;
      p1.fault <= tok.fault;
      p1.dest <= tok.dest;
      p1.multicast <= tok.multicast;
      p1.tc <= tok.tc;
      p1_prio_group <= tok.prio_group;
      p1_lossless <= tok.lossless;
      p1_vlans <= tok_vlans;
    end
  end

  // Decode IPv4 and IPv6
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
    end else begin
      p2_valid <= p1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_valid) begin
      logic       ipv4;
      logic       ipv6;
      logic [3:0] ihl;
      logic [7:0] tclass;
      logic       first_fragment;
      ipv4 = (p1_ethertype == EtherTypeIpv4) && (p1_ver_ihl[7:4] == 4'd4) &&
          (p1_ver_ihl[3:0] >= 4'd5);
      ipv6 = (p1_ethertype == EtherTypeIpv6) && (p1_ver_ihl[7:4] == 4'd6);
      ihl = p1_ver_ihl[3:0];
      tclass = ipv4 ? p1_tos : {p1_ver_ihl[3:0], p1_tos[7:4]};
      first_fragment = ({p1_next[4:0], p1_frag} == 13'd0);
      p2 <= p1;
      p2_cell0 <= p1_cell0;
      p2_cell1 <= p1_cell1;
      p2_prio_group <= p1_prio_group;
      p2_lossless <= p1_lossless;
      p2_vlans <= p1_vlans;
      p2_pcp <= p1_pcp;
      p2_ip_ver <= ipv4 ? 2'd1 : (ipv6 ? 2'd2 : 2'd0);
      p2_dscp <= tclass[7:2];
      p2_ecn <= (ipv4 || ipv6) ? tclass[1:0] : 2'b00;
      p2_udp        <= (ipv4 && first_fragment && (p1_proto == ProtoUdp)) ||
          (ipv6 && (p1_next == ProtoUdp));
      // UDP header starts at byte 34 + 4 x index
      p2_index      <= ipv4 ? IndexBits'(p1_vlans) + ihl - IndexBits'(5) :
          IndexBits'(p1_vlans) + IndexBits'(5);
    end
  end

  // Map to priority and group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid <= 1'b0;
    end else begin
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid) begin
      logic [2:0] prio;
      logic [2:0] group;
      if (trust_dscp && (p2_ip_ver != 2'd0)) begin
        prio = dscp_prio[p2_dscp];
      end else if (p2_vlans != 2'd0) begin
        prio = pcp_prio[p2_pcp];
      end else begin
        prio = default_prio;
      end
      group = p2_prio_group[prio];
      if (group > 3'(LossyGroup)) begin
        group = 3'(LossyGroup);
      end
      p3 <= p2;
      p3_cell0 <= p2_cell0;
      p3_cell1 <= p2_cell1;
      p3_vlans <= p2_vlans;
      p3_ip_ver <= p2_ip_ver;
      p3_prio <= prio;
      p3_group <= group;
      p3_lossless <= (group < 3'(NumLossless)) && p2_lossless[group[1:0]];
      p3_ect <= (p2_ecn == 2'b01) || (p2_ecn == 2'b10);
      p3_ce <= (p2_ecn == 2'b11);
      p3_udp <= p2_udp && !p2.multicast;
      p3_late     <= p2_udp && !p2.multicast && !p2.ends && (p2.dest != '0) &&
          (p2_index >= IndexBits'(FirstLateIndex));
      p3_index <= p2_index;
    end
  end

  // Decide once the CNP check has its bytes
  // A frame whose BTH opcode lies in its second cell waits for the next token, which is
  // that cell or the start of the next frame.
  assign d_issue  = d_valid && (!d_wait || p3_valid);
  assign d_late   = d_wait && p3_valid && p3_cell1;
  assign d_window = {(d_late ? p3.window : '0), d.window};
  assign d_empty  = (d.dest == '0);

  always_comb begin
    if (d.ends) begin
      d_avail = (CellByteBits + 1)'(d.bytes);
    end else if (d_late) begin
      d_avail = (CellByteBits + 1)'(Cfg.cell_bytes) + (CellByteBits + 1)'(p3.bytes);
    end else begin
      d_avail = (CellByteBits + 1)'(Cfg.cell_bytes);
    end
    d_needed = (CellByteBits + 1)'(42) + (CellByteBits + 1)'({d_index, 2'b00});
  end

  always_comb begin
    logic [15:0] udp_port;
    logic [ 7:0] opcode;
    udp_port = '0;
    opcode   = '0;
    for (int unsigned index = 0; index < 13; index++) begin
      if (d_index == IndexBits'(index)) begin
        udp_port = {d_window[4+4*index], d_window[5+4*index]};
        opcode   = d_window[10+4*index];
      end
    end
    d_cnp = d_udp && (udp_port == RoceUdpPort) && (opcode == OpcodeCnp) && (d_needed < d_avail);
  end

  always_comb begin
    if (d_cnp) begin
      d_queue = QueueBits'(CnpQueue);
    end else if (d.multicast) begin
      d_queue = QueueBits'(McQueueBase) + QueueBits'(tc_mc_queue[d.tc]);
    end else begin
      d_queue = QueueBits'(d.tc);
    end
    d_request = !d_empty && !(d.ends && d.fault);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
      d_wait  <= 1'b0;
    end else if (p3_valid && p3_cell0) begin
      d_valid <= 1'b1;
      d_wait  <= p3_late;
    end else if (d_issue) begin
      d_valid <= 1'b0;
      d_wait  <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (p3_valid && p3_cell0) begin
      d          <= p3;
      d_vlans    <= p3_vlans;
      d_ip_ver   <= p3_ip_ver;
      d_prio     <= p3_prio;
      d_group    <= p3_group;
      d_lossless <= p3_lossless;
      d_ect      <= p3_ect;
      d_ce       <= p3_ce;
      d_udp      <= p3_udp;
      d_index    <= p3_index;
    end
  end

  // Register the request and the start record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_req_valid <= 1'b0;
      start_push    <= 1'b0;
    end else begin
      adm_req_valid <= d_issue && d_request;
      start_push    <= d_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (d_issue) begin
      adm_req.group       <= d_group;
      adm_req.lossless    <= d_lossless;
      adm_req.prio        <= d_prio;
      adm_req.queue_id    <= d_queue;
      adm_req.dest        <= d.dest;
      adm_req.ect         <= d_ect;
      adm_req.ce          <= d_ce;
      start_rec.requested <= d_request;
      start_rec.empty     <= d_empty;
      start_rec.prio      <= d_prio;
      start_rec.queue_id  <= d_queue;
      start_rec.group     <= d_group;
      start_rec.ect       <= d_ect;
      start_rec.vlans     <= d_vlans;
      start_rec.ip_ver    <= d_ip_ver;
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_decision_free;
    @(posedge clk) disable iff (!rst_n) (p3_valid && p3_cell0) |-> (!d_valid || d_issue);
  endproperty
  property p_one_kind;
    @(posedge clk) disable iff (!rst_n) tok_valid |-> !(tok.cell0 && tok.cell1);
  endproperty
  a_decision_free :
  assert property (p_decision_free);
  a_one_kind :
  assert property (p_one_kind);
`endif

endmodule
