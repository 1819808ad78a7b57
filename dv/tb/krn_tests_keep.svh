// Top-level tests of stamp order, the group clamp and short frames

class krn_tests_keep;
  krn_tests    tests;
  krn_env      env;
  krn_model    model;
  krn_traffic  traffic;
  string       name;

  // cell size of both builds
  int unsigned cell_bytes = 64;

  // frames are named ingress.k in the log, k counting the frames of that ingress port
  string       label      [int unsigned];
  int unsigned sent_from  [NumPorts];

  function new(krn_tests tests);
    this.tests = tests;
    env = tests.env;
    model = tests.model;
    traffic = tests.traffic;
    name = tests.name;
  endfunction

  task run();
    case (name)
      "stamp_order_burst": stamp_order_burst();
      "prio_group_clamp": prio_group_clamp();
      "short_ethertype": short_ethertype();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // Wait until a peer has handed over every frame, then let the block settle
  task wait_sent(int port, int settle);
    while (!env.rx[port].idle()) env.wait_cycles(1);
    env.wait_cycles(settle);
  endtask

  task send_named(int port, krn_frame frame);
    env.send(port, frame);
    sent_from[port]++;
    label[frame.id] = $sformatf("%0d.%0d", port, sent_from[port]);
  endtask

  function string names(krn_frame frames[$]);
    string text = "";
    foreach (frames[i]) text = {text, (i == 0) ? "" : " ", label[frames[i].id]};
    return text;
  endfunction

  // Wait until every frame of a list has started on transmit
  task wait_started(krn_frame frames[$], int limit, output bit all_started);
    longint start = env.cycle;
    do begin
      all_started = 1;
      foreach (frames[i]) if (frames[i].tx_start_cycle == 0) all_started = 0;
      if (!all_started) env.wait_cycles(10);
    end while (!all_started && env.cycle - start < limit);
  endtask

  // Stamp order and strict priority

  // Scheduling rank of a queue: the CNP queue, then the strict queues, lower first
  function int rank_of(int queue_id, logic [12:0] strict);
    if (queue_id == krn_pkg::CnpQueue) return 0;
    if (strict[queue_id]) return 1 + queue_id;
    return -1;
  endfunction

  // Start order of frames held at one port and released together. The queues are served by
  // rank, and a queue gives up its frames in the order of their enqueue, which follows their
  // last receive beat. Every frame of a higher rank must be queued before the release.
  function void order_held(krn_frame held[$], logic [12:0] strict, ref krn_frame expected[$]);
    expected = {};
    foreach (held[i]) begin
      int at = expected.size();
      while (at > 0 && (rank_of(expected[at-1].queue, strict) > rank_of(held[i].queue, strict) ||
             (rank_of(expected[at-1].queue, strict) == rank_of(held[i].queue, strict) &&
              expected[at-1].rx_end_cycle > held[i].rx_end_cycle)))
        at--;
      expected.insert(at, held[i]);
    end
  endfunction

  function krn_frame order_frame(int ingress, int prio);
    return tests.frame_of(ingress, 0, prio, 64 + $urandom % 40);
  endfunction

  // Port 0 paused on every priority collects frames of queues 0 and 5, then one zero-time
  // PFC frame releases them
  task order_round(int round, int burst, logic [12:0] strict);
    krn_frame held[$];
    krn_frame expected[$];
    krn_frame seen[$];
    bit all_started;
    int settle = 50 + $urandom % 21;

    // pause every priority of port 0
    tests.pfc_to_block(0, 8'hFF, 16'hFFFF);
    wait_sent(0, 40);

    // queue 0 from ports 1 and 2, then queue 5 from port 3
    repeat (burst) begin
      krn_frame frame = order_frame(1, 0);
      held.push_back(frame);
      send_named(1, frame);
    end
    wait_sent(1, 100);
    held.push_back(order_frame(2, 0));
    send_named(2, held[$]);
    wait_sent(2, 100);
    repeat (3) begin
      krn_frame frame = order_frame(3, 5);
      held.push_back(frame);
      send_named(3, frame);
    end
    env.wait_cycles(settle);

    // release with zero times and collect the start order
    tests.pfc_to_block(0, 8'hFF, 0);
    wait_started(held, 20000, all_started);
    if (!all_started) begin
      env.error($sformatf("round %0d: not every held frame started on port 0 within 20,000 cycles",
                          round));
      return;
    end
    order_held(held, strict, expected);
    seen = held;
    seen.sort() with (item.tx_start_cycle);
    env.note($sformatf("round %0d, %0d frames of port 1, released %0d cycles after port 3: sent %s, expected %s",
                       round, burst, settle, names(seen), names(expected)));
    if (names(seen) != names(expected))
      env.error($sformatf(
                "round %0d: port 0 paused, %0d frames of queue 0 from port 1, 1 from port 2 and 3 of queue 5 from port 3, then released. Expected %s, seen %s",
                round, burst, names(expected), names(seen)));
  endtask

  // Short frames of ports 1 and 2 into queue 0 of port 0 at line rate. A frame of one cell
  // decided at that cell enters the replication queue 12 cycles after its last beat in every
  // port, but the step from there to the enqueue is not given, so frames whose last beats
  // are less than order_margin cycles apart may leave in either order.
  task order_line_rate(int count, int order_margin);
    krn_frame sent[$];
    krn_frame seen[$];
    bit all_started;
    int unsigned compared = 0;
    int unsigned wrong = 0;

    env.note($sformatf("ports 1 and 2 send %0d frames of one cell each to queue 0 of port 0", count));
    for (int n = 0; n < count; n++)
      for (int p = 1; p <= 2; p++) begin
        krn_frame frame = krn_frame_builder::build(64 + $urandom % 5, $urandom % 2, 0, 0, 0, 0, 0, 0);
        frame.dest = 16'h0001;
        frame.tc = 3'd0;
        sent.push_back(frame);
        send_named(p, frame);
      end
    wait_sent(1, 0);
    wait_sent(2, 0);
    wait_started(sent, 20000, all_started);
    if (!all_started) begin
      env.error("line rate: not every frame started on port 0 within 20,000 cycles");
      return;
    end

    // every pair of the two ports far enough apart leaves in the order of its last beats
    seen = sent;
    seen.sort() with (item.tx_start_cycle);
    foreach (seen[i])
      for (int j = i + 1; j < seen.size(); j++)
        if (seen[i].ingress != seen[j].ingress &&
            (seen[i].rx_end_cycle - seen[j].rx_end_cycle >= order_margin ||
             seen[j].rx_end_cycle - seen[i].rx_end_cycle >= order_margin)) begin
          compared++;
          if (seen[j].rx_end_cycle < seen[i].rx_end_cycle) begin
            wrong++;
            if (wrong <= 5)
              env.error($sformatf(
                        "line rate: %s (last beat %0d) started before %s (last beat %0d)",
                        label[seen[i].id], seen[i].rx_end_cycle, label[seen[j].id],
                        seen[j].rx_end_cycle));
          end
        end
    env.note($sformatf("line rate: %0d pairs of ports 1 and 2 compared, %0d out of order",
                       compared, wrong));
    if (compared < count)
      env.error($sformatf("line rate: only %0d pairs were far enough apart to compare", compared));
  endtask

  task stamp_order_burst();
    logic [12:0] strict = 13'h0021;
    int bursts[6] = '{2, 3, 4, 2, 3, 4};
    tests.start(25.0, 0);
    env.max_cycles = 400000;
    model.port_cfg[0].live.strict = strict;
    env.configure();

    foreach (bursts[r]) order_round(r, bursts[r], strict);
    order_line_rate(120, 8);
    tests.finish_traffic();
  endtask

  // Group clamp

  // PRIO_GROUP read-back by the register rule: a nibble above 4 reads as 4
  function logic [31:0] clamp_groups(logic [31:0] written);
    logic [31:0] value;
    for (int r = 0; r < 8; r++) value[4*r+:4] = (written[4*r+:4] > 4) ? 4'd4 : written[4*r+:4];
    return value;
  endfunction

  task check_read_back(int port, logic [31:0] written);
    logic [31:0] value;
    env.write_reg(krn_regs::port_setting(port, krn_regs::PrioGroup), written);
    env.read_reg(krn_regs::port_setting(port, krn_regs::PrioGroup), value);
    env.note($sformatf("port %0d PRIO_GROUP written %h, reads %h, expected %h", port, written, value,
                       clamp_groups(written)));
    if (value != clamp_groups(written))
      env.error($sformatf("port %0d PRIO_GROUP written %h reads %h, expected %h", port, written,
                          value, clamp_groups(written)));
  endtask

  task read_uses(int port, output int unsigned shared[5], output int unsigned headroom[4],
                 output logic [3:0] xoff);
    logic [31:0] value;
    for (int g = 0; g < 5; g++) begin
      env.read_reg(krn_regs::port_status(port, krn_regs::SharedUse + 4 * g), value);
      shared[g] = value;
    end
    for (int g = 0; g < 4; g++) begin
      env.read_reg(krn_regs::port_status(port, krn_regs::HeadroomUse + 4 * g), value);
      headroom[g] = value;
    end
    env.read_reg(krn_regs::port_status(port, krn_regs::PfcState), value);
    xoff = value[11:8];
  endtask

  // Send frames of the given priorities, held at the egress port, and check their charge
  task charge_round(int ingress, int egress, string what, int prios[$]);
    int unsigned shared_start[5];
    int unsigned shared_end[5];
    int unsigned headroom[4];
    int unsigned expected[5];
    logic [3:0] xoff;
    int unsigned pfc_before = env.scoreboard.pfc_seen[ingress];
    bit shared_wrong = 0;
    string seen_text = "";
    string expected_text = "";

    read_uses(ingress, shared_start, headroom, xoff);
    expected = shared_start;
    foreach (prios[i]) begin
      krn_frame frame;
      int unsigned length = 100;

      // priority 0 from the default priority, the others from the PCP of one tag
      frame = krn_frame_builder::build(length + 4, (prios[i] == 0) ? 0 : 1, prios[i], 0, 0, 0, 0,
                                       0);
      frame.dest = 16'(1 << egress);
      frame.tc = 3'(prios[i]);
      expected[4] += (length + cell_bytes - 1) / cell_bytes;
      send_named(ingress, frame);
    end
    wait_sent(ingress, 200);
    read_uses(ingress, shared_end, headroom, xoff);
    for (int g = 0; g < 5; g++) begin
      seen_text = {seen_text, $sformatf(" %0d", shared_end[g])};
      expected_text = {expected_text, $sformatf(" %0d", expected[g])};
      if (shared_end[g] != expected[g]) shared_wrong = 1;
    end
    env.note($sformatf("%s: SHARED_USE[0..4]%s, expected%s, HEADROOM_USE %0d %0d %0d %0d, XOFF %b",
                       what, seen_text, expected_text, headroom[0], headroom[1], headroom[2],
                       headroom[3], xoff));
    if (shared_wrong)
      env.error($sformatf("%s: port %0d SHARED_USE[0..4] is%s, expected%s", what, ingress,
                          seen_text, expected_text));
    if (headroom[0] + headroom[1] + headroom[2] + headroom[3] != 0 || xoff != 0)
      env.error($sformatf("%s: lossy frames took headroom (%0d %0d %0d %0d) or set XOFF (%b)",
                          what, headroom[0], headroom[1], headroom[2], headroom[3], xoff));
    if (env.scoreboard.pfc_seen[ingress] != pfc_before)
      env.error($sformatf("%s: port %0d sent %0d PFC frames, expected none", what, ingress,
                          env.scoreboard.pfc_seen[ingress] - pfc_before));
  endtask

  task prio_group_clamp();
    logic [31:0] written[3] = '{32'h8888_8888, 32'h9999_9999, 32'hFEDC_BA98};
    int ingress = $urandom % NumPorts;
    int egress = (ingress + 1 + $urandom % (NumPorts - 1)) % NumPorts;
    int lowest[$];
    int higher[$];
    tests.start(25.0, 0);
    lowest.push_back(0);
    for (int r = 1; r < 8; r++) higher.push_back(r);

    // groups 0 to 3 lossless with a shared limit of one cell, so that a frame filed in one
    // of them takes headroom and sets XOFF
    for (int g = 0; g < 4; g++) begin
      model.port_cfg[ingress].live.lossless[g] = 1'b1;
      model.port_cfg[ingress].live.shared_limit[g] = 1;
      model.port_cfg[ingress].live.headroom[g] = 20;
    end
    env.configure();
    env.note($sformatf("ingress port %0d, frames held at port %0d", ingress, egress));

    // hold every priority of the egress port
    tests.pfc_to_block(egress, 8'hFF, 16'hFFFF);
    wait_sent(egress, 100);

    foreach (written[i]) begin
      logic [31:0] in_force = clamp_groups(written[i]);
      check_read_back(ingress, written[i]);
      for (int r = 0; r < 8; r++) model.port_cfg[ingress].live.prio_group[r] = 3'(in_force[4*r+:4]);
      env.commit();
      charge_round(ingress, egress, $sformatf("%h, priority 0", written[i]), lowest);
      charge_round(ingress, egress, $sformatf("%h, priorities 1 to 7", written[i]), higher);
    end

    // read-back of random words, left uncommitted
    repeat (8) check_read_back(ingress, $urandom);

    tests.pfc_to_block(egress, 8'hFF, 0);
    tests.finish_traffic();
  endtask

  // Short frames and EtherType bytes outside tkeep

  // Counts of a received frame of fewer than 60 stream bytes by the stream rules. It is a
  // control frame only when bytes 12 and 13 of the frame itself hold 0x8808, and a short
  // control frame is dropped as such.
  function void short_outcome(byte unsigned data[$], ref int unsigned runt, ref int unsigned control,
                              ref int unsigned control_drop);
    if (data.size() >= 14 && data[12] == 8'h88 && data[13] == 8'h08) begin
      control++;
      control_drop++;
    end else runt++;
  endfunction

  task read_short_counts(int port, output longint runt, output longint control,
                         output longint control_drop, output longint received);
    env.read_counter(port, krn_regs::CntDiscRunt, runt);
    env.read_counter(port, krn_regs::CntCtrlFrames, control);
    env.read_counter(port, krn_regs::CntCtrlDrop, control_drop);
    env.read_counter(port, krn_regs::CntRxFrames, received);
  endtask

  // Send short frames and one good frame behind them, then check the counts
  task short_phase(int port, int egress, string what, krn_frame frames[$], bit control);
    longint start[4];
    longint rose[4];
    int unsigned runt = 0;
    int unsigned control_count = 0;
    int unsigned control_drop = 0;
    krn_frame good = tests.frame_of(port, egress, 0, 200);
    string lengths = "";

    read_short_counts(port, start[0], start[1], start[2], start[3]);
    foreach (frames[i]) begin
      short_outcome(frames[i].data, runt, control_count, control_drop);
      lengths = {lengths, $sformatf(" %0d", frames[i].length())};
      if (control) env.send_control(port, frames[i]);
      else send_named(port, frames[i]);
    end
    send_named(port, good);
    wait_sent(port, 200);
    read_short_counts(port, rose[0], rose[1], rose[2], rose[3]);
    foreach (rose[k]) rose[k] -= start[k];
    env.note($sformatf(
             "%s (stream bytes%s): DISC_RUNT +%0d, CTRL_FRAMES +%0d, CTRL_DROP +%0d, RX_FRAMES +%0d",
             what, lengths, rose[0], rose[1], rose[2], rose[3]));
    if (rose[0] != runt || rose[1] != control_count || rose[2] != control_drop ||
        rose[3] != frames.size() + 1)
      env.error($sformatf(
                "%s on port %0d: DISC_RUNT, CTRL_FRAMES, CTRL_DROP and RX_FRAMES rose by %0d %0d %0d %0d, expected %0d %0d %0d %0d",
                what, port, rose[0], rose[1], rose[2], rose[3], runt, control_count, control_drop,
                frames.size() + 1));
  endtask

  // One-beat frame of 12 or 13 bytes to a unicast port, with the given bytes past its end
  function krn_frame beat_frame(int egress, int length, byte unsigned last, byte unsigned beyond[$]);
    krn_frame frame = new();
    logic [95:0] addresses = {48'h02_00_00_00_10_01, 48'h02_00_00_00_20_02};
    for (int i = 11; i >= 0; i--) frame.data.push_back(addresses[8*i+:8]);
    if (length == 13) frame.data.push_back(last);
    frame.beyond = beyond;
    frame.dest = 16'(1 << egress);
    frame.tc = 3'd0;
    return frame;
  endfunction

  task short_ethertype();
    int port = $urandom % NumPorts;
    int egress = (port + 1 + $urandom % (NumPorts - 1)) % NumPorts;
    int unsigned times[8] = '{default: 16'hFFFF};
    int lengths[$];
    byte unsigned beyond[$];
    krn_frame frames[$];
    logic [31:0] state;
    tests.start(25.0, 0);
    foreach (env.rx[p]) env.rx[p].fill_beyond = 1;
    env.note($sformatf("short frames on port %0d to port %0d", port, egress));

    // EtherType bytes outside tkeep
    beyond = {8'h88, 8'h08};
    frames.push_back(beat_frame(egress, 12, 8'h00, beyond));
    beyond = {8'h00, 8'h08};
    frames.push_back(beat_frame(egress, 12, 8'h00, beyond));
    beyond = {8'h08};
    frames.push_back(beat_frame(egress, 13, 8'h88, beyond));
    frames.push_back(beat_frame(egress, 13, 8'h00, beyond));
    short_phase(port, egress, "12 and 13 byte frames with 0x88 0x08 around the keep edge", frames, 0);

    // short PFC frames with EtherType 0x8808 inside tkeep
    frames = {};
    lengths = {14, 15, 16, 17, 31, 32, 33, 47, 48, 59};
    repeat (2) lengths.push_back(18 + $urandom % 41);
    foreach (lengths[i]) begin
      krn_frame frame = krn_frame_builder::control(16'h0101, 8'h01, times, lengths[i]);
      frame.dest = 16'(1 << egress);
      frame.tc = 3'd0;
      frames.push_back(frame);
    end
    short_phase(port, egress, "short PFC frames", frames, 1);
    env.read_reg(krn_regs::port_status(port, krn_regs::PfcState), state);
    if (state[7:0] != 0)
      env.error($sformatf("port %0d: short PFC frames paused priorities %b", port, state[7:0]));

    tests.finish_traffic();
  endtask
endclass
