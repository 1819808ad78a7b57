// Frame transaction

typedef enum int {
  FrameGood,
  FrameBad,
  FrameRunt,
  FrameOversize,
  FrameEmpty,
  FrameControl
} krn_frame_kind_e;

// How the model counts the descriptors of a frame's copies
typedef enum int {
  DescNone,
  DescSure,
  DescSoft,
  DescExtra
} krn_desc_hold_e;

class krn_frame;
  static int unsigned        next_id               = 1;

  int unsigned               id;
  byte unsigned              data             [$];
  int                        ingress;
  logic               [15:0] dest;
  logic               [ 2:0] tc;
  bit                        bad;
  int unsigned               open_bytes;

  // bytes on tdata past the frame's end in its last beat, outside tkeep
  byte unsigned              beyond           [$];

  // classification filled by the model
  krn_frame_kind_e           kind;
  int                        prio;
  int                        group;
  int                        queue;
  bit                        lossless;
  bit                        multicast;
  bit                        cnp;
  bit                        vlan;
  bit                        ip;
  int                        copies;
  bit                        admitted;
  bit                        may_drop;

  // last byte that the CNP check reads, -1 when it reads none past the IP header
  int                        cnp_check_end;

  // copies per egress port filled by the model and the scoreboard
  logic               [15:0] copy_ports;
  logic               [15:0] maybe_ports;
  logic               [15:0] expect_ports;
  logic               [15:0] sent_ports;

  // descriptor accounting filled by the model
  krn_desc_hold_e            desc_hold;
  logic               [15:0] desc_ports;
  logic               [15:0] desc_extra_ports;
  int unsigned               desc_epoch;

  // timing filled by the testbench
  longint                    rx_start_cycle;
  longint                    rx_end_cycle;
  longint                    tx_start_cycle;
  longint                    rx_cell_cycles   [$];

  // receive MAC holds tvalid low this many cycles before the beat at hold_offset
  int unsigned               hold_offset;
  int unsigned               hold_cycles;

  // earliest and latest admission decision, filled by the model
  longint                    decide_early;
  longint                    decide_late;

  function new();
    id = next_id++;
  endfunction

  function int unsigned length();
    return data.size();
  endfunction

  function int unsigned cells();
    return (data.size() + 63) / 64;
  endfunction

  // Bytes up to the end of the second cell (the first for a one-cell frame),
  // the latest point of the admission decision
  function int unsigned decision_bytes();
    return (data.size() < 128) ? data.size() : 128;
  endfunction

  function int unsigned wire_bytes();
    return data.size() + 4;
  endfunction

  function krn_frame copy();
    krn_frame other = new();
    other.data = data;
    other.ingress = ingress;
    other.dest = dest;
    other.tc = tc;
    other.bad = bad;
    other.kind = kind;
    other.prio = prio;
    other.group = group;
    other.queue = queue;
    other.lossless = lossless;
    other.multicast = multicast;
    other.cnp = cnp;
    other.vlan = vlan;
    other.ip = ip;
    other.copies = copies;
    other.admitted = admitted;
    other.may_drop = may_drop;
    other.copy_ports = copy_ports;
    other.maybe_ports = maybe_ports;
    other.expect_ports = expect_ports;
    return other;
  endfunction

  // The block may or may not send the copy for an egress port
  function bit copy_uncertain(int egress);
    return may_drop || maybe_ports[egress];
  endfunction

  function bit same_bytes(byte unsigned other[$]);
    if (other.size() != data.size()) return 0;
    foreach (data[i]) if (data[i] != other[i]) return 0;
    return 1;
  endfunction

  function int unsigned word16(int unsigned offset);
    if (offset + 1 >= data.size()) return 0;
    return {data[offset], data[offset+1]};
  endfunction

  // Tag the source address with the ingress port and id so that a frame is
  // known from its first beat
  function void stamp_tag();
    if (data.size() < 12) return;
    data[6] = 8'h06;
    data[7] = byte'(ingress);
    for (int i = 0; i < 4; i++) data[8+i] = byte'(id >> (24 - 8 * i));
  endfunction

  static function int unsigned tag_of(byte unsigned beat[$]);
    if (beat.size() < 12 || beat[6] != 8'h06) return 0;
    return {beat[8], beat[9], beat[10], beat[11]};
  endfunction

  function string describe();
    return $sformatf(
        "id %0d in %0d dest %h tc %0d len %0d prio %0d group %0d queue %0d",
        id,
        ingress,
        dest,
        tc,
        data.size(),
        prio,
        group,
        queue
    );
  endfunction
endclass

// Ethernet and RoCEv2 frame builders used by the random generators
class krn_frame_builder;
  static function void put16(ref byte unsigned data[$], input int unsigned value);
    data.push_back(byte'(value >> 8));
    data.push_back(byte'(value));
  endfunction

  static function void put_mac(ref byte unsigned data[$], input logic [47:0] mac);
    for (int i = 5; i >= 0; i--) data.push_back(mac[8*i+:8]);
  endfunction

  // Build a frame of the given wire length, FCS excluded from the stream
  static function krn_frame build(int unsigned wire_len, int tags, int pcp, int ip_version,
                                  int dscp, int ecn, bit roce, bit cnp_opcode);
    krn_frame frame = new();
    int unsigned stream_len = wire_len - 4;
    int unsigned l3_start;
    int unsigned ip_len;
    put_mac(frame.data, 48'h02_00_00_00_10_01);
    put_mac(frame.data, 48'h02_00_00_00_20_02);
    for (int t = 0; t < tags; t++) begin
      put16(frame.data, (tags == 2 && t == 0) ? 16'h88A8 : 16'h8100);
      put16(frame.data, (pcp << 13) | (12'h100 + t));
    end
    if (ip_version == 4 && stream_len >= frame.data.size() + 2 + 20 + 8 + 12) begin
      put16(frame.data, 16'h0800);
      l3_start = frame.data.size();
      ip_len   = stream_len - l3_start;
      frame.data.push_back(8'h45);
      frame.data.push_back(byte'((dscp << 2) | ecn));
      put16(frame.data, ip_len);
      put16(frame.data, frame.id);
      put16(frame.data, 16'h4000);
      frame.data.push_back(8'd64);
      frame.data.push_back(roce ? 8'd17 : 8'd6);
      put16(frame.data, 0);
      put16(frame.data, 16'h0A00);
      put16(frame.data, 16'h0001);
      put16(frame.data, 16'h0A00);
      put16(frame.data, 16'h0002);
      begin
        int unsigned sum = 0;
        for (int i = 0; i < 20; i += 2) sum += {frame.data[l3_start+i], frame.data[l3_start+i+1]};
        while (sum >> 16) sum = (sum & 16'hFFFF) + (sum >> 16);
        frame.data[l3_start+10] = byte'(~sum >> 8);
        frame.data[l3_start+11] = byte'(~sum);
      end
      if (roce) add_udp_bth(frame, stream_len, cnp_opcode);
    end else if (ip_version == 6 && stream_len >= frame.data.size() + 2 + 40 + 8 + 12) begin
      int unsigned tclass = (dscp << 2) | ecn;
      put16(frame.data, 16'h86DD);
      l3_start = frame.data.size();
      frame.data.push_back(byte'(8'h60 | (tclass >> 4)));
      frame.data.push_back(byte'((tclass & 4'hF) << 4));
      put16(frame.data, 0);
      put16(frame.data, stream_len - l3_start - 40);
      frame.data.push_back(roce ? 8'd17 : 8'd59);
      frame.data.push_back(8'd64);
      for (int i = 0; i < 32; i++) frame.data.push_back(byte'(i));
      if (roce) add_udp_bth(frame, stream_len, cnp_opcode);
    end else begin
      put16(frame.data, 16'h88B5);
    end
    while (frame.data.size() < stream_len) frame.data.push_back(byte'(frame.data.size() * 7 + 3));
    while (frame.data.size() > stream_len) void'(frame.data.pop_back());
    return frame;
  endfunction

  static function void add_udp_bth(krn_frame frame, int unsigned stream_len, bit cnp_opcode);
    put16(frame.data, 16'hC000);
    put16(frame.data, 16'd4791);
    put16(frame.data, stream_len - frame.data.size() + 4);
    put16(frame.data, 0);
    frame.data.push_back(cnp_opcode ? 8'h81 : 8'h04);
    frame.data.push_back(8'h00);
    put16(frame.data, 16'hFFFF);
  endfunction

  // Build a PFC (opcode 0x0101) or PAUSE (0x0001) frame of 60 stream bytes
  static function krn_frame control(int unsigned opcode, logic [7:0] enables, int unsigned times[8],
                                    int unsigned stream_len = 60);
    krn_frame frame = new();
    put_mac(frame.data, 48'h01_80_C2_00_00_01);
    put_mac(frame.data, 48'h02_00_00_00_30_03);
    put16(frame.data, 16'h8808);
    put16(frame.data, opcode);
    if (opcode == 16'h0101) begin
      put16(frame.data, enables);
      for (int p = 0; p < 8; p++) put16(frame.data, times[p]);
    end else begin
      put16(frame.data, times[0]);
    end
    while (frame.data.size() < stream_len) frame.data.push_back(8'h00);
    while (frame.data.size() > stream_len) void'(frame.data.pop_back());
    return frame;
  endfunction
endclass
