// ECN CE marking on transmit

module krn_ecn_edit
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    localparam int unsigned DataBits = Cfg.port_data_bits,
    localparam int unsigned KeepBits = Cfg.port_data_bits / 8
) (
    input  logic                clk,
    input  logic                rst_n,
    // beat taken into the output, with its frame's edit settings
    input  logic                fire,
    input  logic                first,
    input  logic                last,
    input  logic                mark,
    input  logic [         1:0] vlans,
    input  logic [         1:0] ip_ver,
    input  logic [DataBits-1:0] data_in,
    output logic [DataBits-1:0] data_out
);

  localparam int unsigned EthHeader = 14;
  localparam int unsigned VlanTag = 4;
  localparam int unsigned IpVer4 = 1;
  localparam int unsigned IpVer6 = 2;
  // Every header byte lies in the first beats, whatever the tags.
  localparam int unsigned HeaderBeats = (EthHeader + 2 * VlanTag + 12 + KeepBits - 1) / KeepBits;
  localparam int unsigned BeatBits = $clog2(HeaderBeats + 1);
  localparam int unsigned ChecksumOffset = 10;
  localparam int unsigned LaneBits = $clog2(KeepBits);
  localparam int unsigned LaneMask = KeepBits - 1;

  logic        [BeatBits-1:0] beat_count;
  logic        [BeatBits-1:0] beat;
  logic        [         1:0] ecn_saved;
  logic        [         1:0] ecn_seen;
  logic        [         1:0] ecn_old;
  logic                       ecn_here;
  logic                       checksum_here;
  logic                       edit;
  int unsigned                tos_pos;
  int unsigned                checksum_pos;
  logic        [        15:0] checksum_old;
  logic        [        16:0] checksum_sum;
  logic        [        15:0] checksum_new;

  // place the header bytes
  assign beat          = first ? '0 : beat_count;
  assign tos_pos       = EthHeader + VlanTag * int'(vlans) + 1;
  assign checksum_pos  = EthHeader + VlanTag * int'(vlans) + ChecksumOffset;
  assign ecn_here      = int'(beat) == (tos_pos >> LaneBits);
  assign checksum_here = int'(beat) == (checksum_pos >> LaneBits);

  // read the ECN field, IPv6 keeps it in the upper nibble of the second byte
  always_comb begin
    ecn_seen = '0;
    for (int lane = 0; lane < KeepBits; lane++) begin
      if (lane == (tos_pos & LaneMask)) begin
        ecn_seen = (ip_ver == 2'(IpVer6)) ? data_in[8*lane+4+:2] : data_in[8*lane+:2];
      end
    end
  end

  assign ecn_old = ecn_here ? ecn_seen : ecn_saved;
  assign edit = mark && ((ip_ver == 2'(IpVer4)) || (ip_ver == 2'(IpVer6)))
      && ((ecn_old == 2'b01) || (ecn_old == 2'b10));

  // The checksum word changes by 3 minus the old ECN value, so one end-around add replaces the full sum.
  always_comb begin
    checksum_old = '0;
    for (int lane = 0; lane + 1 < KeepBits; lane++) begin
      if (lane == (checksum_pos & LaneMask)) begin
        checksum_old = {data_in[8*lane+:8], data_in[8*(lane+1)+:8]};
      end
    end
    checksum_sum = {1'b0, ~checksum_old} + 17'(2'b11 - ecn_old);
    checksum_new = ~(checksum_sum[15:0] + 16'(checksum_sum[16]));
  end

  // write CE and the new checksum
  always_comb begin
    data_out = data_in;
    for (int lane = 0; lane < KeepBits; lane++) begin
      if (edit && ecn_here && (lane == (tos_pos & LaneMask))) begin
        if (ip_ver == 2'(IpVer6)) begin
          data_out[8*lane+4+:2] = 2'b11;
        end else begin
          data_out[8*lane+:2] = 2'b11;
        end
      end
      if (edit && checksum_here && (ip_ver == 2'(IpVer4))) begin
        if (lane == (checksum_pos & LaneMask)) begin
          data_out[8*lane+:8] = checksum_new[15:8];
        end
        if (lane == (checksum_pos & LaneMask) + 1) begin
          data_out[8*lane+:8] = checksum_new[7:0];
        end
      end
    end
  end

  // track the beat within the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count <= '0;
      ecn_saved  <= '0;
    end else if (fire) begin
      if (last) begin
        beat_count <= '0;
      end else if (int'(beat) < HeaderBeats) begin
        beat_count <= beat + BeatBits'(1);
      end else begin
        beat_count <= beat;
      end
      if (ecn_here) begin
        ecn_saved <= ecn_seen;
      end
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_first_after_last;
    @(posedge clk) disable iff (!rst_n) fire && first |-> (beat_count == '0);
  endproperty
  a_first_after_last :
  assert property (p_first_after_last);
`endif

endmodule
