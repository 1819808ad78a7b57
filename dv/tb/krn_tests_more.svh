// Top-level tests of limits, classification and scheduling

class krn_tests_more;
  krn_tests   tests;
  krn_env     env;
  krn_model   model;
  krn_traffic traffic;
  string      name;

  function new(krn_tests tests);
    this.tests = tests;
    env = tests.env;
    model = tests.model;
    traffic = tests.traffic;
    name = tests.name;
  endfunction

  task run();
    case (name)
      "queue_limit_edge": queue_limit_edge();
      "classify_dscp": classify_dscp();
      "desc_exhaust": desc_exhaust();
      "mc_lossless_flood": mc_lossless_flood();
      "mc_bad_discard": mc_bad_discard();
      "strict_cnp": strict_cnp();
      "oversize_near_full": oversize_near_full();
      "lossy_beside_headroom": lossy_beside_headroom();
      default: begin
        krn_tests_order order = new(tests);
        order.run();
      end
    endcase
  endtask

  // Wait until a peer has handed over every frame, then let the block settle
  task wait_sent(int port, int settle = 300);
    while (!env.rx[port].idle()) env.wait_cycles(10);
    env.wait_cycles(settle);
  endtask

  task wait_all_sent(int settle = 300);
    while (!env.senders_idle()) env.wait_cycles(10);
    env.wait_cycles(settle);
  endtask

  task expect_status(int port, int unsigned offset, string label, int unsigned expected);
    logic [31:0] value;
    env.read_reg(krn_regs::port_status(port, offset), value);
    env.note($sformatf("port %0d %s is %0d, expected %0d", port, label, value, expected));
    if (value != expected)
      env.error($sformatf("port %0d %s is %0d, expected %0d", port, label, value, expected));
  endtask

  task expect_free_cells(int unsigned expected);
    logic [31:0] value;
    env.read_reg(krn_regs::FreeCells, value);
    env.note($sformatf("FREE_CELLS is %0d, expected %0d", value, expected));
    if (value != expected) env.error($sformatf("FREE_CELLS is %0d, expected %0d", value, expected));
  endtask

  // Sum of the admission outcomes of a port against the frames it received
  task check_outcomes(int port, int unsigned sent);
    int unsigned numbers[12] = '{
        krn_regs::CntDiscBad,
        krn_regs::CntDiscOversize,
        krn_regs::CntDiscRunt,
        krn_regs::CntDiscEmpty,
        krn_regs::CntDiscAlloc,
        krn_regs::CntDropShared,
        krn_regs::CntDropQueue,
        krn_regs::CntDropDesc,
        11,
        12,
        krn_regs::CntDropPfc,
        krn_regs::CntAdmit
    };
    longint total = 0;
    longint received;
    foreach (numbers[i]) begin
      longint value;
      env.read_counter(port, numbers[i], value);
      total += value;
    end
    env.read_counter(port, krn_regs::CntRxFrames, received);
    env.note($sformatf(
             "port %0d: %0d sent, RX_FRAMES %0d, outcomes %0d", port, sent, received, total));
    if (received != sent || total != sent)
      env.error($sformatf(
                "port %0d: %0d frames sent, RX_FRAMES %0d, admitted plus discarded %0d",
                port,
                sent,
                received,
                total
                ));
  endtask

  // Depth of a paused lossy queue led up to QUEUE_LIMIT one frame at a time
  task queue_limit_edge();
    int unsigned cells = 4;
    int unsigned to_limit = 3 + $urandom % 4;
    int unsigned limit = cells * to_limit;
    krn_frame frames[$];
    tests.start(25.0, 0);
    for (int p = 0; p < NumPorts; p++) model.port_cfg[p].live.queue_limit[2] = 20'(limit);
    env.configure();
    env.note($sformatf("QUEUE_LIMIT[2] of %0d cells, frames of %0d cells", limit, cells));

    // pause priority 2 on port 1 so queue 2 only fills
    tests.pfc_to_block(1, 8'h04, 16'hFFFF);
    env.wait_cycles(300);

    // send one frame at a time and read the depth after each
    for (int n = 0; n < to_limit + 2; n++) begin
      krn_frame frame = tests.frame_of(0, 1, 2, 256);
      int unsigned depth = cells * ((n + 1 < to_limit) ? n + 1 : to_limit);
      bit admit = n < to_limit;
      frames.push_back(frame);
      env.send(0, frame);
      wait_sent(0);
      if (frame.cells() != cells) env.error($sformatf("frame of %0d cells", frame.cells()));
      if (frame.admitted != admit || frame.may_drop)
        env.error($sformatf(
                  "model decision for frame %0d is admitted %0d uncertain %0d, expected admitted %0d",
                  n,
                  frame.admitted,
                  frame.may_drop,
                  admit
                  ));
      expect_status(1, krn_regs::QueueDepth + 4 * 2, "QUEUE_DEPTH[2]", depth);
      tests.env.expect_counter(0, krn_regs::CntDropQueue, "DROP_QUEUE",
                               (n + 1 > to_limit) ? n + 1 - to_limit : 0);
    end

    // release and drain
    tests.pfc_to_block(1, 8'h04, 0);
    tests.finish_traffic();
    env.expect_counter(0, krn_regs::CntDropQueue, "DROP_QUEUE", 2);
  endtask

  // Priority of a frame from the settings, without the model's classifier
  function int expected_prio(krn_port_regs_t cfg, bit ip, int dscp, int tags, int outer_pcp);
    if (cfg.live.trust_dscp && ip) return cfg.live.dscp_prio[dscp];
    if (tags > 0) return cfg.live.pcp_prio[outer_pcp];
    return cfg.live.default_prio;
  endfunction

  // DSCP trust on port 0 and PCP trust on port 2, read back through SHARED_USE
  task classify_dscp();
    int unsigned expected[NumPorts][krn_pkg::NumGroups];
    int ingress_ports[2] = '{0, 2};
    int sent = 0;
    tests.start(25.0, 0);
    foreach (expected[p, g]) expected[p][g] = 0;
    for (int p = 0; p < NumPorts; p++)
      for (int r = 0; r < 8; r++) model.port_cfg[p].live.prio_group[r] = 3'(r % 5);
    model.port_cfg[0].live.trust_dscp   = 1'b1;
    model.port_cfg[0].live.default_prio = 3'd5;
    for (int d = 0; d < 64; d++) model.port_cfg[0].live.dscp_prio[d] = 3'($urandom % 8);
    model.port_cfg[2].live.default_prio = 3'd6;
    for (int c = 0; c < 8; c++) model.port_cfg[2].live.pcp_prio[c] = 3'((c * 5 + 3) % 8);
    env.configure();

    // hold every unicast queue of port 1
    tests.pfc_to_block(1, 8'hFF, 16'hFFFF);
    env.wait_cycles(300);

    // tag layouts 0 none, 1 0x8100, 2 0x88A8, 3 two tags
    foreach (ingress_ports[k]) begin
      int p = ingress_ports[k];
      env.note($sformatf("port %0d trusts %s", p, model.port_cfg[p].live.trust_dscp ? "DSCP" : "PCP"));
      for (int layout = 0; layout < 4; layout++) begin
        for (int ip_version = 0; ip_version <= 6; ip_version += 2) begin
          if (ip_version == 2) continue;
          for (int n = 0; n < 3; n++) begin
            int tags = (layout == 3) ? 2 : ((layout == 0) ? 0 : 1);
            int pcp = $urandom % 8;
            int inner = (pcp + 1 + $urandom % 7) % 8;
            int dscp = $urandom % 64;
            int prio;
            int group;
            krn_frame frame = krn_frame_builder::build(
                128 + $urandom % 600, tags, pcp, ip_version, dscp, 0, 0, 0
            );
            if (layout == 2) begin
              frame.data[12] = 8'h88;
              frame.data[13] = 8'hA8;
            end
            if (layout == 3) frame.data[18] = (frame.data[18] & 8'h1F) | byte'(inner << 5);
            frame.dest = 16'h0002;
            frame.tc = 3'($urandom % 8);
            prio = expected_prio(model.port_cfg[p], ip_version != 0, dscp, tags, pcp);
            group = prio % 5;
            env.send(p, frame);
            sent++;
            if (frame.prio != prio || frame.group != group)
              env.error($sformatf(
                        "model puts %s in priority %0d group %0d, expected %0d and %0d",
                        frame.describe(),
                        frame.prio,
                        frame.group,
                        prio,
                        group
                        ));
            expected[p][group] += frame.cells();
          end
        end
      end
    end
    wait_all_sent(500);
    env.note($sformatf("%0d frames held at port 1", sent));

    // compare every group's cells
    foreach (ingress_ports[k])
      for (int g = 0; g < krn_pkg::NumGroups; g++)
        expect_status(ingress_ports[k], krn_regs::SharedUse + 4 * g, $sformatf("SHARED_USE[%0d]", g
                      ), expected[ingress_ports[k]][g]);

    // release and drain
    tests.pfc_to_block(1, 8'hFF, 0);
    tests.finish_traffic();
  endtask

  // Wait a number of cycles, counting those with rx_tready low on a port
  task count_rx_held(int port, int cycles, inout longint low);
    repeat (cycles) begin
      env.wait_cycles(1);
      #1;
      if (!env.vif.rx_tready[port]) low++;
    end
  endtask

  // Descriptors of one ingress port used up behind a paused queue
  //
  // No copy of the paused queue is popped, so its descriptors stay taken and
  // exactly the first descriptors less DESC_RESERVE frames are admitted. Every
  // later frame of the port is dropped for descriptors, whatever its egress.
  task desc_exhaust();
    int unsigned descs = Cfg.descs_per_port;
    int unsigned held = descs + 300;
    int unsigned others = 40;
    int unsigned reserve;
    int unsigned admit_expected;
    int unsigned drop_expected;
    longint ready_low = 0;
    longint admitted = 0;
    krn_frame late[$];
    tests.start(25.0, 0);
    env.max_cycles = 300000;
    reserve = model.port_cfg[0].live.desc_reserve;
    admit_expected = descs - reserve;
    drop_expected = held + others - admit_expected;
    env.note($sformatf(
             "%0d descriptors, DESC_RESERVE %0d, expecting %0d frames admitted and %0d dropped",
             descs,
             reserve,
             admit_expected,
             drop_expected
             ));

    // fill queue 0 of port 1 with 64 B frames, then frames for port 2 behind them
    tests.pfc_to_block(1, 8'h01, 16'hFFFF);
    env.wait_cycles(300);
    for (int n = 0; n < held; n++) env.send(0, tests.frame_of(0, 1, 0, 64));
    for (int n = 0; n < others; n++) begin
      krn_frame frame = tests.frame_of(0, 2, 3, 64 + $urandom % 400);
      late.push_back(frame);
      env.send(0, frame);
    end

    // watch the receive port until the peer has sent everything
    while (!env.rx[0].idle()) begin
      count_rx_held(0, 5000, ready_low);
      env.read_counter(0, krn_regs::CntAdmit, admitted);
      env.note($sformatf(
               "port 0 ADMIT %0d, %0d frames waiting at the peer", admitted, env.rx[0].backlog()));
    end
    count_rx_held(0, 500, ready_low);
    if (ready_low != 0)
      env.error($sformatf("rx_tready of port 0 was low for %0d cycles after initialization",
                          ready_low));

    // the model must reach the same figures
    env.note($sformatf(
             "model: ADMIT %0d (%0d uncertain), DROP_DESC %0d (%0d uncertain)",
             model.count_admit[0],
             model.count_admit_maybe[0],
             model.count_drop[0][DropDesc],
             model.count_drop_maybe[0][DropDesc]
             ));
    if (model.count_admit[0] != admit_expected || model.count_admit_maybe[0] != 0 ||
        model.count_drop[0][DropDesc] != drop_expected || model.count_drop_maybe[0][DropDesc] != 0)
      env.error($sformatf(
                "model predicts %0d admitted and %0d dropped for descriptors, expected %0d and %0d",
                model.count_admit[0],
                model.count_drop[0][DropDesc],
                admit_expected,
                drop_expected
                ));
    foreach (late[i])
      if (late[i].admitted || late[i].may_drop)
        env.error($sformatf("model admits %s behind the full pool", late[i].describe()));

    // the block while the pool is full
    env.expect_counter(0, krn_regs::CntAdmit, "ADMIT", admit_expected);
    env.expect_counter(0, krn_regs::CntDropDesc, "DROP_DESC", drop_expected);
    env.expect_counter(0, krn_regs::CntDiscAlloc, "DISC_ALLOC", 0);
    expect_status(1, krn_regs::QueueDepth, "QUEUE_DEPTH[0]", admit_expected);
    expect_free_cells(Cfg.num_cells - admit_expected);

    // release and drain
    tests.pfc_to_block(1, 8'h01, 0);
    tests.finish_traffic(100000);
    env.expect_counter(0, krn_regs::CntDropDesc, "DROP_DESC", drop_expected);
    env.expect_counter(0, krn_regs::CntDiscAlloc, "DISC_ALLOC", 0);
    foreach (late[i])
      if (late[i].tx_start_cycle != 0)
        env.error($sformatf("%s was sent although dropped", late[i].describe()));
    if (env.scoreboard.matched != admit_expected)
      env.error($sformatf(
                "%0d frames delivered intact, %0d admitted", env.scoreboard.matched, admit_expected));
    check_outcomes(0, held + others);
  endtask

  // 64 B lossless multicast from port 0 to every other port at line rate
  task mc_lossless_flood();
    int unsigned headroom = tests.budget_headroom(25.0);
    int unsigned count = 3000;
    tests.start(25.0, 0);
    env.max_cycles = 600000;
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[3] = 3'd0;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.shared_limit[0] = 20'd200;
      model.port_cfg[p].live.headroom[0] = 20'(headroom);
      model.port_cfg[p].live.hysteresis[0] = 20'd32;
      model.port_cfg[p].live.refresh = 16'h1000;
    end
    env.configure();
    env.note(
        $sformatf(
        "%0d frames of 64 B to ports 1 to %0d, headroom %0d cells", count, NumPorts - 1, headroom));
    for (int n = 0; n < count; n++)
      env.send(0, traffic.make(0, 16'((1 << NumPorts) - 2), 64, 3, 3));
    tests.finish_traffic(800000);

    // no loss of any kind on a lossless group
    env.expect_counter(0, krn_regs::CntDropPfc, "DROP_PFC", 0);
    env.expect_counter(0, 12, "DROP_REPL", 0);
    env.expect_counter(0, krn_regs::CntDiscAlloc, "DISC_ALLOC", 0);
    env.expect_counter(0, krn_regs::CntAdmit, "ADMIT", count);
    if (env.scoreboard.matched != count * (NumPorts - 1))
      env.error($sformatf(
                "%0d copies matched, expected %0d", env.scoreboard.matched, count * (NumPorts - 1)
                ));
    env.note($sformatf("port 0 sent %0d PFC frames", env.scoreboard.pfc_seen[0]));
  endtask

  // Long multicast frames flagged bad on the last beat among good ones
  task mc_bad_discard();
    int unsigned good = 0;
    int unsigned copies = 0;
    tests.start(25.0, 0);
    env.max_cycles = 600000;
    for (int n = 0; n < 16; n++) begin
      int p = (n % 2 == 0) ? 0 : 2;
      logic [15:0] dest = (p == 0) ? 16'b1110 : 16'b1011;
      krn_frame frame = traffic.make(p, dest, 8000 + $urandom % 1217, n % 8, n % 8);
      frame.bad = (n % 4) < 2;
      if (!frame.bad) begin
        good++;
        copies += 3;
      end
      env.send(p, frame);
      if (n % 4 == 3) env.send(p, traffic.make(p, dest, 64 + $urandom % 200, 1, 1));
      if (n % 4 == 3) begin
        good++;
        copies += 3;
      end
    end
    env.note($sformatf("%0d good frames, %0d copies expected", good, copies));
    tests.finish_traffic(600000);
    if (env.scoreboard.matched != copies)
      env.error($sformatf("%0d copies matched, expected %0d", env.scoreboard.matched, copies));
    env.expect_counter(0, krn_regs::CntDiscBad, "DISC_BAD", 4);
    env.expect_counter(2, krn_regs::CntDiscBad, "DISC_BAD", 4);
  endtask

  // Strict queues 2 and 5 and the CNP queue released together on port 1
  task strict_cnp();
    krn_frame held[$];
    int rank[int unsigned];
    int senders[3] = '{0, 2, 3};
    longint release_cycle;
    int last_rank = 0;
    int unsigned ordered = 0;
    tests.start(25.0, 0);
    env.max_cycles = 600000;
    for (int p = 0; p < NumPorts; p++) model.port_cfg[p].live.strict = 13'h0024;

    // the CNP queue is made pausable by priority 7 so that it can be held too
    model.port_cfg[1].live.queue_prios[krn_pkg::CnpQueue] = 8'h80;
    env.configure();

    // free-running traffic first
    env.note("strict and CNP traffic on every port");
    for (int n = 0; n < 20; n++)
      foreach (senders[k]) begin
        int p = senders[k];
        env.send(p, strict_frame(p, (p + 1 + n % 3) % NumPorts, n % 3));
      end
    env.drain(100000);

    // hold all three queues of port 1, then release them at once
    env.note("port 1 held with priorities 2, 5 and 7 paused");
    tests.pfc_to_block(1, 8'hA4, 16'hFFFF);
    env.wait_cycles(300);
    for (int n = 0; n < 12; n++)
      foreach (senders[k]) begin
        int kind = (n + k) % 3;
        krn_frame frame = strict_frame(senders[k], 1, kind);
        rank[frame.id] = kind;
        held.push_back(frame);
        env.send(senders[k], frame);
      end
    wait_all_sent(1000);
    foreach (held[i])
      if (held[i].tx_start_cycle != 0)
        env.error($sformatf("%s left while paused", held[i].describe()));
    release_cycle = env.cycle;
    tests.pfc_to_block(1, 8'hA4, 0);
    tests.finish_traffic();

    // CNP first, then queue 2, then queue 5
    held.sort() with (item.tx_start_cycle);
    foreach (held[i]) begin
      if (held[i].tx_start_cycle <= release_cycle) continue;
      if (rank[held[i].id] < last_rank)
        env.error($sformatf(
                  "%s (rank %0d) left after a frame of rank %0d",
                  held[i].describe(),
                  rank[held[i].id],
                  last_rank
                  ));
      else ordered++;
      last_rank = rank[held[i].id];
    end
    env.note($sformatf("%0d of %0d held frames left in strict order", ordered, held.size()));
    if (ordered != held.size()) env.error("not every held frame left in strict order");
  endtask

  // Kind 0 a CNP frame, 1 a frame of queue 2, 2 a frame of queue 5
  function krn_frame strict_frame(int ingress, int egress, int kind);
    krn_frame frame;
    int prio = (kind == 0) ? 7 : ((kind == 1) ? 2 : 5);
    frame = krn_frame_builder::build(100 + $urandom % 400, 1, prio, ($urandom % 2) ? 4 : 6,
                                     $urandom % 64, 0, 1, kind == 0);
    frame.dest = 16'(1 << egress);
    frame.tc = 3'(prio);
    return frame;
  endfunction

  // Oversize frames while paused port 1 holds most of the buffer
  task oversize_near_full();
    int senders[3] = '{0, 2, 3};
    int unsigned per_port = 35;
    int unsigned jumbo_cells = (9212 + 63) / 64;
    int unsigned held_cells = 3 * per_port * jumbo_cells;
    int unsigned oversize = 0;
    int unsigned lengths[4] = '{9217, 9300, 12000, 20000};
    tests.start(25.0, 0);
    env.max_cycles = 800000;

    // fill the buffer behind priority 1 of port 1
    tests.pfc_to_block(1, 8'h02, 16'hFFFF);
    env.wait_cycles(300);
    foreach (senders[k])
      repeat (per_port) env.send(senders[k], tests.frame_of(senders[k], 1, 1, 9216));
    wait_all_sent(1000);
    env.note($sformatf(
             "%0d cells held, %0d free in the model", held_cells, Cfg.num_cells - model.used_cells
             ));
    expect_free_cells(Cfg.num_cells - held_cells);

    // oversize frames to the paused and to a free port, good frames behind them on port 0
    foreach (lengths[i])
      foreach (senders[k]) begin
        int p = senders[k];
        env.send(p, tests.frame_of(p, (i % 2 == 0) ? 1 : 2 + (p == 2), 1, lengths[i] + p));
        oversize++;
        if (p == 0) env.send(p, tests.frame_of(p, 2, 4, 64 + $urandom % 300));
      end
    wait_all_sent(3000);
    env.note($sformatf("%0d oversize frames sent", oversize));
    expect_free_cells(Cfg.num_cells - held_cells);
    foreach (senders[k])
      expect_status(senders[k], krn_regs::SharedUse + 4 * krn_pkg::LossyGroup, "SHARED_USE[4]",
                    per_port * jumbo_cells);

    // release and drain
    tests.pfc_to_block(1, 8'h02, 0);
    tests.finish_traffic(600000);
    foreach (senders[k])
      env.expect_counter(senders[k], krn_regs::CntDiscOversize, "DISC_OVERSIZE", $size(lengths));
  endtask

  // Lossy frames of port 0 still waiting at the peer or on the wire
  function bit lossy_pending(int prio);
    krn_mac_rx peer = env.rx[0];
    if (peer.frames.num() != 0 || peer.prio_q[prio].size() != 0) return 1;
    return peer.current != null && peer.current.prio == prio;
  endfunction

  // Lossy frames beside a lossless group that holds headroom on the same port
  task lossy_beside_headroom();
    int unsigned headroom = tests.budget_headroom(25.0);
    int unsigned limit = 42;
    int unsigned lossless_count = 80;
    int unsigned lossy_count = 600;
    int unsigned lossy_prio = 5;
    int unsigned held_samples = 0;
    int unsigned lossy_sent_while_held = 0;
    int worst_above = 0;
    int worst_below = 0;
    longint first_held = 0;
    longint last_held = 0;
    longint waited = 0;
    krn_frame lossy[$];
    tests.start(25.0, 0);
    env.max_cycles = 400000;

    // group 0 lossless with a static limit that 4-cell frames cross in the middle of a frame
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[3] = 3'd0;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.shared_limit[0] = 20'(limit);
      model.port_cfg[p].live.headroom[0] = 20'(headroom);
      model.port_cfg[p].live.hysteresis[0] = 20'd8;
      model.port_cfg[p].live.quanta_inc = model.quanta_inc_value(25.0);
    end
    env.configure();
    env.note($sformatf(
             "group 0 shared limit %0d cells, headroom %0d cells, lossy priority %0d to port 2",
             limit,
             headroom,
             lossy_prio
             ));

    // pause priority 3 at port 1
    tests.pfc_to_block(1, 8'h08, 16'hFFFF);
    env.wait_cycles(300);

    // queue lossless frames ahead of the lossy ones at the peer of port 0
    repeat (lossless_count) env.send(0, tests.frame_of(0, 1, 3, 256));
    for (int n = 0; n < lossy_count; n++) begin
      krn_frame frame = traffic.make(0, 16'h0004, -1, lossy_prio, lossy_prio);
      env.send(0, frame);
      lossy.push_back(frame);
      if (frame.group != krn_pkg::LossyGroup || frame.lossless)
        env.error($sformatf("model puts lossy %s in a lossless group", frame.describe()));
    end

    // wait for group 0 to take headroom
    while (!(model.xoff[0][0] && model.head_use[0][0] > 0) && waited < 20000) begin
      env.wait_cycles(100);
      waited += 100;
    end
    env.note($sformatf(
             "group 0 of port 0: xoff %0d, shared %0d, headroom %0d in the model",
             model.xoff[0][0],
             model.shared_use[0][0],
             model.head_use[0][0]
             ));
    if (!model.xoff[0][0] || model.head_use[0][0] == 0)
      env.error("the model never put group 0 of port 0 into headroom");

    // sample the lossy group while the lossy frames flow
    while (lossy_pending(
        lossy_prio
    )) begin
      logic [31:0] shared;
      logic [31:0] held;
      logic [31:0] state;
      int low;
      int high;
      int in_transit = 12;
      env.wait_cycles(1500 + $urandom % 500);
      low  = model.shared_use[0][krn_pkg::LossyGroup];
      high = low;
      env.read_reg(krn_regs::port_status(0, krn_regs::SharedUse + 4 * krn_pkg::LossyGroup), shared);
      if (model.shared_use[0][krn_pkg::LossyGroup] < low)
        low = model.shared_use[0][krn_pkg::LossyGroup];
      if (model.shared_use[0][krn_pkg::LossyGroup] > high)
        high = model.shared_use[0][krn_pkg::LossyGroup];
      env.read_reg(krn_regs::port_status(0, krn_regs::HeadroomUse), held);
      env.read_reg(krn_regs::port_status(0, krn_regs::PfcState), state);
      env.note($sformatf(
               "port 0 SHARED_USE[4] %0d (model %0d to %0d), HEADROOM_USE[0] %0d (model %0d), XOFF %0d",
               shared,
               low,
               high,
               held,
               model.head_use[0][0],
               state[8]
               ));
      if (int'(shared) - high > worst_above) worst_above = int'(shared) - high;
      if (low - int'(shared) > worst_below) worst_below = low - int'(shared);

      // allow the receive FIFO (8 cells) and a few cells on the release path
      if (int'(shared) > high + in_transit || int'(shared) + in_transit < low)
        env.error(
            $sformatf(
            "port 0 SHARED_USE[4] is %0d, model holds %0d to %0d lossy cells", shared, low, high));
      if (int'(held) > model.head_use[0][0] + in_transit ||
          int'(held) + in_transit < model.head_use[0][0])
        env.error($sformatf("port 0 HEADROOM_USE[0] is %0d, model %0d", held, model.head_use[0][0]
                  ));
      if (model.head_use[0][0] == 0 || held == 0 || !state[8]) continue;
      if (held_samples == 0) first_held = env.cycle;
      last_held = env.cycle;
      held_samples++;
    end

    // lossy frames that left port 2 while group 0 held headroom
    foreach (lossy[i])
      if (lossy[i].tx_start_cycle > first_held && lossy[i].tx_start_cycle <= last_held)
        lossy_sent_while_held++;
    env.note($sformatf(
             "%0d samples with headroom held, %0d lossy frames sent meanwhile, worst %0d above and %0d below the model",
             held_samples,
             lossy_sent_while_held,
             worst_above,
             worst_below
             ));
    if (held_samples < 4) env.error("fewer than four samples were taken with headroom held");
    if (lossy_sent_while_held < 100)
      env.error("fewer than 100 lossy frames were sent while headroom was held");

    // lossy group empty while group 0 still holds headroom
    env.wait_cycles(3000);
    expect_status(0, krn_regs::SharedUse + 4 * krn_pkg::LossyGroup, "SHARED_USE[4]",
                  model.shared_use[0][krn_pkg::LossyGroup]);
    expect_status(0, krn_regs::SharedUse, "SHARED_USE[0]", model.shared_use[0][0]);
    expect_status(0, krn_regs::HeadroomUse, "HEADROOM_USE[0]", model.head_use[0][0]);

    // release and drain
    tests.pfc_to_block(1, 8'h08, 0);
    tests.finish_traffic(300000);
    env.expect_counter(0, krn_regs::CntDropPfc, "DROP_PFC", 0);
    env.expect_counter(0, krn_regs::CntAdmit, "ADMIT", lossless_count + lossy_count);
    if (env.scoreboard.matched != lossless_count + lossy_count)
      env.error(
          $sformatf(
          "%0d frames matched, expected %0d", env.scoreboard.matched, lossless_count + lossy_count
          ));
  endtask
endclass
`include "krn_tests_order.svh"
