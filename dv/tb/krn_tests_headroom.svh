// Top-level tests of a lowered headroom

typedef class krn_tests_raise;

class krn_tests_headroom;
  krn_tests    tests;
  krn_env      env;
  krn_model    model;
  string       name;

  // Ports 1 to 3 flood the paused queue 3 of ports 3 and 1 with lossless frames, while group 0
  // of port 0 holds its headroom in the paused queue 3 of port 2
  int          senders     [3] = '{1, 2, 3};
  int          targets     [3] = '{3, 3, 1};
  int          paused      [2] = '{3, 1};
  int          holder = 2;
  int          prio = 3;

  // port 0 fills its headroom with short frames, and the flood sends maximum frames, which
  // leave the most cells in flight after an XOFF
  int unsigned fill_len = 1024;
  int unsigned flood_len = 9216;

  // headroom of port 0 before and after the commit, its shared limit and the cells it holds
  int unsigned old_headroom = 3000;
  int unsigned new_headroom;
  int unsigned limit = 40;
  int unsigned fill = 2800;
  int unsigned global_reserve;

  // FREE_CELLS may trail or lead the model by the cells in the receive FIFOs and the release
  // path
  int          in_transit = 12;

  // flood frames and the state of the feeders
  krn_frame    fed         [$];
  bit          feed_stop;
  bit          watching;
  longint      empty_cycle;

  // FREE_CELLS samples against the model
  int          lowest;
  int          model_lowest;
  int          worst;
  int unsigned samples;

  function new(krn_tests tests);
    this.tests = tests;
    env = tests.env;
    model = tests.model;
    name = tests.name;
  endfunction

  task run();
    case (name)
      "headroom_lower_steps": lowered(1);
      "headroom_pool_gap": lowered(0);
      default: begin
        krn_tests_raise next = new(tests);
        next.run();
      end
    endcase
  endtask

  // Keep a peer busy with lossless frames to a paused queue
  task feed(int port, int egress);
    while (!feed_stop) begin
      if (env.rx[port].backlog() < 2) begin
        krn_frame frame = tests.frame_of(port, egress, prio, flood_len);
        env.send(port, frame);
        fed.push_back(frame);
      end
      env.wait_cycles(8);
    end
  endtask

  // Read FREE_CELLS and compare it with the model's free cells around the read
  task sample_free(bit compare, output int value);
    logic [31:0] free_cells;
    int low = int'(model.total_cells) - model.used_cells;
    int high = low;
    int after;
    env.read_reg(krn_regs::FreeCells, free_cells);
    after = int'(model.total_cells) - model.used_cells;
    if (after < low) low = after;
    if (after > high) high = after;
    value = int'(free_cells);
    samples++;
    if (value < lowest) lowest = value;
    if (low < model_lowest) model_lowest = low;
    if (!compare) return;
    if (value > high + in_transit || value + in_transit < low)
      env.error($sformatf("FREE_CELLS is %0d, model %0d to %0d", value, low, high));
    if (value - high > worst) worst = value - high;
    if (low - value > worst) worst = low - value;
  endtask

  // Read the uses of group 0 of port 0 against the model on a quiet block
  task check_port0(string phase);
    logic [31:0] shared;
    logic [31:0] headroom;
    env.read_reg(krn_regs::port_status(0, krn_regs::SharedUse), shared);
    env.read_reg(krn_regs::port_status(0, krn_regs::HeadroomUse), headroom);
    env.note($sformatf("%s: port 0 SHARED_USE[0] %0d, HEADROOM_USE[0] %0d (model %0d and %0d)",
                       phase, shared, headroom, model.shared_use[0][0], model.head_use[0][0]));
    if (int'(shared) != model.shared_use[0][0] || int'(headroom) != model.head_use[0][0])
      env.error($sformatf("%s: port 0 holds %0d shared and %0d headroom cells, model %0d and %0d",
                          phase, shared, headroom, model.shared_use[0][0],
                          model.head_use[0][0]));
  endtask

  // Wait until the peers are idle and queue 3 of the given ports is empty
  task wait_queues_empty(int ports[$], longint limit_cycles);
    longint start = env.cycle;
    bit empty = 0;
    while (!empty && env.cycle - start < limit_cycles) begin
      logic [31:0] depth;
      empty = env.senders_idle();
      foreach (ports[i]) begin
        env.read_reg(krn_regs::port_status(ports[i], krn_regs::QueueDepth + 4 * prio), depth);
        if (depth != 0) empty = 0;
      end
      if (!empty) env.wait_cycles(1000);
    end
    if (!empty) env.error($sformatf("queue 3 of ports %p still holds cells after %0d cycles", ports,
                                    limit_cycles));
  endtask

  // Flood until the model's free shared pool is empty and for 12,000 cycles more, long enough
  // for the peers to stop on the XOFF of the empty pool. The FREE_CELLS read next to the
  // empty pool is returned, and later samples are compared with the model only on request.
  task flood(string phase, bit compare_after, output int free_at_empty, output int model_at_empty);
    longint start = env.cycle;
    int value;
    feed_stop = 0;
    fork
      feed(senders[0], targets[0]);
      feed(senders[1], targets[1]);
      feed(senders[2], targets[2]);
      begin
        longint next_sample = env.cycle + 500;
        while (model.free_shared_pool() != 0 && env.cycle - start < 200000) begin
          env.wait_cycles(2);
          if (env.cycle >= next_sample) begin
            sample_free(1, value);
            next_sample = env.cycle + 500;
          end
        end
        empty_cycle = env.cycle;
        model_at_empty = int'(model.total_cells) - model.used_cells;
        sample_free(1, free_at_empty);
        env.note($sformatf("%s: free shared pool empty in the model after %0d cycles, FREE_CELLS %0d, model %0d",
                           phase, empty_cycle - start, free_at_empty, model_at_empty));
        if (model.free_shared_pool() != 0)
          env.error($sformatf("%s: the model's free shared pool still holds %0d cells", phase,
                              model.free_shared_pool()));
        repeat (120) begin
          env.wait_cycles(100);
          sample_free(compare_after, value);
        end
        feed_stop = 1;
      end
    join

    // every flooding group went XOFF with the pool and told its peer
    foreach (senders[i]) begin
      int p = senders[i];
      env.note($sformatf("%s: port %0d model XOFF %0d, headroom use %0d, %0d PFC frames with priority 3 in XOFF",
                         phase, p, model.xoff[p][0], model.head_use[p][0],
                         env.scoreboard.pfc_xoff_prio[p][prio]));
      if (env.scoreboard.pfc_xoff_prio[p][prio] == 0)
        env.error($sformatf("%s: port %0d sent no XOFF for priority 3", phase, p));
    end
  endtask

  // A HEADROOM lowered below the use of a group that stays lossless
  //
  // Priority 3 is lossless group 0 on every port with a static limit of 0xFFFFF and the
  // budget headroom, except that group 0 of port 0 has a limit of 40 cells and 3,000 cells of
  // headroom. The peer of port 0 ignores PFC while it fills 2,800 cells of headroom behind a
  // pause at port 2, which stands for a long link. A commit then lowers HEADROOM[0] of port 0
  // to the budget headroom. With the rule, the same commit raises GLOBAL_RESERVE by the cells
  // taken off, and a second commit lowers it once HEADROOM_USE[0] has fallen to the new value.
  // Without it, the pool takes the held cells at once. Ports 1 to 3 then flood paused queues
  // with lossless frames of 9,216 B until the pool is empty, and their frames in flight go to
  // headroom.
  task lowered(bit rule);
    int unsigned cells = 0;
    int unsigned cut;
    int unsigned carved;
    int pool_before;
    int pool_expected;
    int free_at_empty;
    int model_at_empty;
    int held_cells;
    int lost = 0;
    int lost_first = -1;
    int lost_last = -1;
    longint disc_total = 0;
    logic [31:0] headroom;
    krn_frame frame;
    tests.start(25.0, 0);
    env.max_cycles = 1500000;
    new_headroom = tests.budget_headroom(25.0);
    cut = old_headroom - new_headroom;
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[prio] = 3'd0;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.shared_limit[0] = 20'hFFFFF;
      model.port_cfg[p].live.headroom[0] = 20'(new_headroom);
      model.port_cfg[p].live.hysteresis[0] = 20'd32;
      model.port_cfg[p].live.quanta_inc = model.quanta_inc_value(25.0);
      model.port_cfg[p].live.refresh = 16'h1000;
    end
    model.port_cfg[0].live.shared_limit[0] = 20'(limit);
    model.port_cfg[0].live.headroom[0] = 20'(old_headroom);
    env.configure();
    global_reserve = model.glb_cfg.global_reserve;
    carved = $size(senders) * new_headroom;
    lowest = 1 << 30;
    model_lowest = 1 << 30;
    env.note($sformatf("HEADROOM[0] %0d on port 0 and %0d elsewhere, GLOBAL_RESERVE %0d, shared pool %0d",
                       old_headroom, new_headroom, global_reserve, model.shared_pool()));

    // fill the headroom of group 0 of port 0 behind a pause at port 2
    tests.pfc_to_block(holder, 8'h08, 16'hFFFF);
    foreach (paused[i]) tests.pfc_to_block(paused[i], 8'h08, 16'hFFFF);
    env.wait_cycles(300);
    env.rx[0].honour_pfc = 0;
    while (cells < limit + fill) begin
      frame = tests.frame_of(0, holder, prio, fill_len);
      env.send(0, frame);
      cells += frame.cells();
    end
    while (!env.senders_idle()) env.wait_cycles(100);
    env.wait_cycles(500);
    env.rx[0].honour_pfc = 1;
    check_port0("after the fill");
    if (model.shared_use[0][0] != int'(limit) || model.head_use[0][0] != int'(cells - limit))
      env.error($sformatf("the model holds %0d shared and %0d headroom cells, %0d and %0d sent",
                          model.shared_use[0][0], model.head_use[0][0], limit, cells - limit));

    // lower the headroom while nothing moves
    pool_before = model.shared_pool();
    env.write_reg(krn_regs::port_setting(0, krn_regs::Headroom), 32'(new_headroom));
    if (rule) env.write_reg(krn_regs::GlobalReserve, 32'(global_reserve + cut));
    env.commit();
    model.port_cfg[0].live.headroom[0] = 20'(new_headroom);
    if (rule) model.glb_cfg.global_reserve = 20'(global_reserve + cut);
    pool_expected = rule ? pool_before : pool_before + int'(cut);
    env.note($sformatf("HEADROOM[0] of port 0 lowered to %0d%s, shared pool %0d cells in the model, %0d before",
                       new_headroom,
                       rule ? $sformatf(" and GLOBAL_RESERVE raised to %0d", global_reserve + cut) : "",
                       model.shared_pool(), pool_before));
    if (model.shared_pool() != pool_expected)
      env.error($sformatf("the model's shared pool is %0d cells, %0d expected", model.shared_pool(),
                          pool_expected));

    // Without the rule the block runs out of cells, and the model cannot tell which frames
    // find none, so every flood frame is left uncertain and either XOFF state is accepted.
    if (!rule) begin
      watching = 1;
      fork
        while (watching) begin
          foreach (fed[i])
          if (fed[i].rx_start_cycle != 0 && !fed[i].may_drop) begin
            if (fed[i].admitted) begin
              model.count_admit[fed[i].ingress]--;
              model.count_admit_maybe[fed[i].ingress]++;
            end
            fed[i].may_drop = 1;
          end
          env.wait_cycles(1);
        end
      join_none
    end

    // flood with lossless frames until the pool is empty
    flood("first flood", rule, free_at_empty, model_at_empty);
    if (!rule) foreach (senders[i]) model.xoff_open_until[senders[i]][0] = env.cycle + 10000000;
    if (rule && model_at_empty < int'(global_reserve + carved))
      env.error($sformatf("the model has %0d free cells with the pool empty, below GLOBAL_RESERVE %0d and the headroom %0d of ports 1 to 3",
                          model_at_empty, global_reserve, carved));
    if (!rule && model_at_empty >= int'(global_reserve + carved))
      env.error($sformatf("the model has %0d free cells with the pool empty, so the pool did not take the headroom of ports 1 to 3 (%0d) and GLOBAL_RESERVE %0d",
                          model_at_empty, carved, global_reserve));

    if (rule) begin
      // let the flood leave while port 0 keeps its headroom
      foreach (paused[i]) tests.pfc_to_block(paused[i], 8'h08, 0);
      wait_queues_empty('{3, 1}, 400000);

      // free the headroom of port 0 down to the new value and hold the rest
      tests.pfc_to_block(holder, 8'h08, 0);
      headroom = '1;
      while (headroom > new_headroom) begin
        env.wait_cycles(200);
        env.read_reg(krn_regs::port_status(0, krn_regs::HeadroomUse), headroom);
      end
      tests.pfc_to_block(holder, 8'h08, 16'hFFFF);
      env.wait_cycles(3000);
      check_port0("held again");
      held_cells = model.head_use[0][0];
      if (held_cells > int'(new_headroom) || held_cells == 0)
        env.error($sformatf("port 0 holds %0d headroom cells, more than %0d or none", held_cells,
                            new_headroom));

      // second commit of the rule
      env.write_reg(krn_regs::GlobalReserve, 32'(global_reserve));
      env.commit();
      model.glb_cfg.global_reserve = 20'(global_reserve);
      env.note($sformatf("GLOBAL_RESERVE back to %0d with %0d cells in the headroom of port 0, shared pool %0d",
                         global_reserve, held_cells, model.shared_pool()));
      foreach (paused[i]) tests.pfc_to_block(paused[i], 8'h08, 16'hFFFF);
      env.wait_cycles(300);
      flood("second flood", 1, free_at_empty, model_at_empty);
      if (model_at_empty < int'(global_reserve + carved))
        env.error($sformatf("the model has %0d free cells with the pool empty, below GLOBAL_RESERVE %0d and the headroom %0d of ports 1 to 3",
                            model_at_empty, global_reserve, carved));
    end

    // release every queue and drain
    tests.pfc_to_block(holder, 8'h08, 0);
    foreach (paused[i]) tests.pfc_to_block(paused[i], 8'h08, 0);
    wait_queues_empty('{1, 2, 3}, 600000);
    env.wait_cycles(5000);
    tests.finish_traffic(100000);
    watching = 0;

    // lost flood frames against DISC_ALLOC of each sender
    foreach (senders[i]) begin
      int p = senders[i];
      int port_lost = 0;
      longint disc;
      foreach (fed[k])
      if (fed[k].ingress == p && fed[k].sent_ports == 0) begin
        int offset = int'(fed[k].rx_start_cycle - empty_cycle);
        port_lost++;
        if (lost_first < 0 || offset < lost_first) lost_first = offset;
        if (offset > lost_last) lost_last = offset;
      end
      env.read_counter(p, krn_regs::CntDiscAlloc, disc);
      env.note($sformatf("port %0d: %0d lossless frames lost, DISC_ALLOC %0d", p, port_lost, disc));
      if (disc != port_lost)
        env.error($sformatf("port %0d lost %0d lossless frames and counts %0d in DISC_ALLOC", p,
                            port_lost, disc));
      lost += port_lost;
      disc_total += disc;
    end
    env.expect_counter(0, krn_regs::CntDiscAlloc, "DISC_ALLOC", 0);
    for (int p = 0; p < NumPorts; p++) env.expect_counter(p, krn_regs::CntDropPfc, "DROP_PFC", 0);
    // With the rule every cell written after the pool emptied came from the headroom that the
    // pool keeps, so no frame needed GLOBAL_RESERVE. Without it the model, which charges every
    // admitted cell, needs more cells than the buffer holds.
    if (rule) begin
      if (lost != 0) env.error($sformatf("%0d lossless frames lost with the rule followed", lost));
      if (model_lowest < int'(global_reserve) || lowest + in_transit < int'(global_reserve))
        env.error($sformatf("FREE_CELLS fell to %0d and the model's free cells to %0d, below GLOBAL_RESERVE %0d",
                            lowest, model_lowest, global_reserve));
    end else begin
      if (model_lowest >= 0)
        env.error($sformatf("the model's free cells fell only to %0d, so the flood did not need the cells that the pool took",
                            model_lowest));
      if (lost == 0) env.error("no lossless frame was lost with the headroom given back at once");
      else
        env.note($sformatf("the lost frames started %0d to %0d cycles after the pool emptied",
                           lost_first, lost_last));
    end
    $display("measure: top-%s %0d flood frames, %0d lossless lost (DISC_ALLOC %0d), FREE_CELLS at least %0d (model at least %0d, at most %0d apart in %0d samples), GLOBAL_RESERVE %0d",
             name, fed.size(), lost, disc_total, lowest, model_lowest, worst, samples,
             global_reserve);
  endtask
endclass
