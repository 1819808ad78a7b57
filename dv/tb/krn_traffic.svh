// Random traffic generator

class krn_traffic;
  krn_env            env;
  int unsigned       min_wire;
  int unsigned       max_wire;
  int unsigned       small_percent;
  int unsigned       multicast_percent;
  int unsigned       cnp_percent;
  logic        [7:0] pcp_set;
  logic        [7:0] tc_set;

  function new(krn_env env);
    this.env = env;
    min_wire = 64;
    max_wire = 1518;
    small_percent = 50;
    multicast_percent = 0;
    cnp_percent = 0;
    pcp_set = 8'hFF;
    tc_set = 8'hFF;
  endfunction

  function int pick(logic [7:0] set);
    int value;
    do value = $urandom % 8; while (!set[value]);
    return value;
  endfunction

  // Wire length, with the short sizes 64 to 69 drawn often
  function int unsigned wire_length();
    if ($urandom % 100 < small_percent) begin
      int unsigned length = 64 + $urandom % 6;
      return (length < min_wire) ? min_wire : (length > max_wire ? max_wire : length);
    end
    return min_wire + $urandom % (max_wire - min_wire + 1);
  endfunction

  // One frame from ingress to a destination set, headers drawn at random
  function krn_frame make(int ingress, logic [15:0] dest, int wire_len = -1, int pcp = -1,
                          int tc = -1);
    krn_frame frame;
    int unsigned length = (wire_len < 0) ? wire_length() : wire_len;
    int tags = $urandom % 3;
    int ip_version = ($urandom % 3 == 0) ? 6 : 4;
    bit roce = $urandom % 2;
    bit cnp = ($urandom % 100) < cnp_percent;
    if (pcp >= 0 || pcp_set != 8'hFF) tags = 1 + $urandom % 2;
    if (pcp < 0) pcp = pick(pcp_set);
    if (cnp) roce = 1;
    frame = krn_frame_builder::build(length, tags, pcp, ip_version, $urandom % 64, $urandom % 4,
                                     roce, cnp);
    frame.dest = dest;
    frame.tc = 3'((tc < 0) ? pick(tc_set) : tc);
    return frame;
  endfunction

  // Unicast destination other than the ingress port
  function logic [15:0] other_port(int ingress);
    int port;
    do port = $urandom % NumPorts; while (port == ingress);
    return 16'(1 << port);
  endfunction

  // Random unicast frames from every port in the mask
  function void unicast(int count, logic [15:0] ingress_mask = '1);
    for (int n = 0; n < count; n++)
    for (int p = 0; p < NumPorts; p++) if (ingress_mask[p]) env.send(p, make(p, other_port(p)));
  endfunction
endclass
