// Top-level tests of a raised reserve

typedef class krn_tests_keep;

class krn_tests_raise;
  krn_tests    tests;
  krn_env      env;
  krn_model    model;
  string       name;

  // Port 0 sends lossless group 0, port 1 lossy group 4 and port 2 group 1, all to the paused
  // queues of port 3. Port 3 fills the rest of the pool with lossy group 2 behind a pause at
  // port 0, the queue that step 2 releases.
  int          senders     [4] = '{0, 1, 2, 3};
  int          targets     [4] = '{3, 3, 3, 0};
  int          prios       [4] = '{3, 0, 1, 2};
  int          headroom_port = 0;
  int          reserve_port = 1;
  int          class_port = 2;
  int          holder = 3;
  int unsigned flood_len = 9216;

  // shared limits of the flooding groups of ports 0 to 2, and the raises
  int unsigned limit = 1500;
  int unsigned reserve_raise = 4000;
  int unsigned headroom_raise = 400;
  int unsigned headroom;
  int unsigned global_reserve;
  int unsigned raise_total;

  // FREE_CELLS may trail or lead the model by the cells in the receive FIFOs and the release
  // path
  int          in_transit = 12;

  // flood frames and the state of the feeders
  krn_frame    fed         [$];
  bit          feed_stop;
  bit          watching;
  longint      watch_from;

  // BVALID of the last commit
  longint      commit_cycle;

  // FREE_CELLS and SHARED_FREE samples against the model
  bit          compare_cells;
  int          model_lowest;
  int          cells_worst;
  int unsigned cells_samples;
  int unsigned pool_samples;
  int unsigned pool_nonzero;

  // the model's free shared pool of the last cycles, newest last
  int          pool_history [$];

  function new(krn_tests tests);
    this.tests = tests;
    env = tests.env;
    model = tests.model;
    name = tests.name;
  endfunction

  task run();
    case (name)
      "reserve_raise_steps": raised(1);
      "reserve_raise_gap": raised(0);
      default: begin
        krn_tests_keep next = new(tests);
        next.run();
      end
    endcase
  endtask

  // Keep a peer busy with frames of one priority to one queue
  task feed(int port, int egress, int prio);
    while (!feed_stop) begin
      if (env.rx[port].backlog() < 2) begin
        krn_frame frame = tests.frame_of(port, egress, prio, flood_len);
        env.send(port, frame);
        fed.push_back(frame);
      end
      env.wait_cycles(8);
    end
  endtask

  // Cells that the block may hold beside the model's count (more) or that the model counts and
  // the block may not hold (fewer), from the frames whose admission the model left open
  function void doubt_cells(output int more, output int fewer);
    more = 0;
    fewer = 0;
    foreach (fed[i])
    if (fed[i].may_drop && fed[i].rx_start_cycle != 0 && fed[i].sent_ports == 0) begin
      if (fed[i].admitted) fewer += fed[i].rx_cell_cycles.size();
      else more += fed[i].rx_cell_cycles.size();
    end
  endfunction

  // Keep the model's free shared pool of the last 64 cycles
  task track_pool();
    forever begin
      pool_history.push_back(model.free_shared_pool());
      if (pool_history.size() > 64) void'(pool_history.pop_front());
      env.wait_cycles(1);
    end
  endtask

  // Cycles back from now to the last cycle in which the model's pool had a value, or -1
  function int pool_age(int value);
    for (int i = pool_history.size() - 1; i >= 0; i--)
      if (pool_history[i] == value) return pool_history.size() - 1 - i;
    return -1;
  endfunction

  // Read FREE_CELLS against the model's free cells around the read
  task sample_cells();
    logic [31:0] value;
    int low = int'(model.total_cells) - model.used_cells;
    int high = low;
    int after;
    int more;
    int fewer;
    env.read_reg(krn_regs::FreeCells, value);
    after = int'(model.total_cells) - model.used_cells;
    if (after < low) low = after;
    if (after > high) high = after;
    if (low < model_lowest) model_lowest = low;
    cells_samples++;

    // once the model may need more cells than are free, the block can discard any frame
    if (low < in_transit) compare_cells = 0;
    if (!compare_cells) return;
    doubt_cells(more, fewer);
    if (int'(value) > high + in_transit + fewer || int'(value) + in_transit + more < low)
      env.error($sformatf("FREE_CELLS is %0d, model %0d to %0d", value, low, high));
    if (int'(value) - high > cells_worst) cells_worst = int'(value) - high;
    if (low - int'(value) > cells_worst) cells_worst = low - int'(value);
  endtask

  // Read SHARED_FREE against the model's band over every cycle of the read
  task sample_pool(string phase, output int value);
    logic [31:0] data;
    int low = 1 << 30;
    int high = -1;
    int more;
    int fewer;
    bit reading = 1;
    fork
      begin
        env.read_reg(krn_regs::SharedFree, data);
        reading = 0;
      end
      while (reading) begin
        int band_low;
        int band_high;
        model.free_shared_band(band_low, band_high);
        if (band_low < low) low = band_low;
        if (band_high > high) high = band_high;
        env.wait_cycles(1);
      end
    join
    value = int'(data);
    pool_samples++;
    if (value != 0) pool_nonzero++;
    doubt_cells(more, fewer);
    if (value > high + fewer || value + more < low)
      env.error($sformatf("%s: SHARED_FREE is %0d, model %0d to %0d (%0d cells open above, %0d below), the model's pool %0d cycles before the R handshake",
                          phase, value, low, high, fewer, more, pool_age(value)));
  endtask

  // Watch the block take the COMMIT write, give the model the apply cycle and check BVALID
  task watch_commit();
    longint address_cycle = -1;
    longint data_cycle = -1;
    longint taken;
    string problem;
    while (address_cycle < 0 || data_cycle < 0) begin
      @(negedge env.vif.clk);
      #1;
      if (address_cycle < 0 && env.vif.awvalid && env.vif.awready) address_cycle = env.cycle;
      if (data_cycle < 0 && env.vif.wvalid && env.vif.wready) data_cycle = env.cycle;
    end
    taken = (address_cycle > data_cycle) ? address_cycle : data_cycle;
    commit_cycle = taken + 86;
    problem = model.commit_taken(commit_cycle);
    if (problem != "") env.error(problem);
    while (!env.vif.bvalid) begin
      @(negedge env.vif.clk);
      #1;
    end
    if (env.cycle != commit_cycle)
      env.error($sformatf("COMMIT taken in cycle %0d raised BVALID in %0d, expected %0d", taken,
                          env.cycle, commit_cycle));
  endtask

  // Commit the staged set while frames arrive, and return 5 cycles after BVALID
  task commit_staged(string phase);
    fork
      watch_commit();
      env.commit();
    join
    while (env.cycle < commit_cycle + 5) env.wait_cycles(1);
    env.note($sformatf("%s: in force from cycle %0d, GLOBAL_RESERVE %0d, shared pool %0d in the model",
                       phase, commit_cycle, model.glb_cfg.global_reserve, model.shared_pool()));
  endtask

  // Stage the current set with another GLOBAL_RESERVE, and the raises when asked
  task stage(int unsigned reserve, bit raise);
    for (int p = 0; p < NumPorts; p++) model.staged_cfg[p] = model.port_cfg[p];
    model.staged_glb = model.glb_cfg;
    model.staged_glb.global_reserve = 20'(reserve);
    env.write_reg(krn_regs::GlobalReserve, 32'(reserve));
    if (!raise) return;
    model.staged_cfg[reserve_port].live.min_reserve[krn_pkg::LossyGroup] = 20'(reserve_raise);
    model.staged_cfg[headroom_port].live.headroom[0] = 20'(headroom + headroom_raise);
    model.staged_cfg[class_port].live.lossless[1] = 1'b1;
    env.write_reg(krn_regs::port_setting(reserve_port, krn_regs::MinReserve + 4 * krn_pkg::LossyGroup),
                  32'(reserve_raise));
    env.write_reg(krn_regs::port_setting(headroom_port, krn_regs::Headroom), 32'(headroom + headroom_raise));
    env.write_reg(krn_regs::port_setting(class_port, krn_regs::Lossless),
                  {28'd0, model.staged_cfg[class_port].live.lossless});
  endtask

  // Sample both registers for a number of cycles
  task sample_for(string phase, longint cycles, int spacing = 500);
    longint end_cycle = env.cycle + cycles;
    int value;
    while (env.cycle < end_cycle) begin
      env.wait_cycles(spacing);
      sample_cells();
      sample_pool(phase, value);
    end
  endtask

  // Wait until queue q of a port is empty
  task wait_queue_empty(int port, int q, longint limit_cycles);
    longint start = env.cycle;
    logic [31:0] depth = '1;
    while (depth != 0 && env.cycle - start < limit_cycles) begin
      env.wait_cycles(1000);
      env.read_reg(krn_regs::port_status(port, krn_regs::QueueDepth + 4 * q), depth);
    end
    if (depth != 0)
      env.error($sformatf("queue %0d of port %0d still holds %0d cells after %0d cycles", q, port,
                          depth, limit_cycles));
  endtask

  // Read a setting back against the set in force
  task expect_setting(int port, int unsigned offset, string label, logic [31:0] expected);
    logic [31:0] value;
    env.read_reg(krn_regs::port_setting(port, offset), value);
    if (value != expected)
      env.error($sformatf("port %0d %s reads %0d, model %0d", port, label, value, expected));
  endtask

  // A raise of MIN_RESERVE, HEADROOM and LOSSLESS with the shared pool full
  //
  // Every port runs at 50G, where the model follows frames across a commit. Priority 3 is
  // lossless group 0 on every port with the budget headroom, priority 1 is group 1, lossy with
  // the same headroom, and priority 2 is group 2. Groups 0 of port 0, 4 of port 1 and 1 of
  // port 2 have a static limit of 1,500 cells and flood paused queues of port 3, and port 3
  // floods group 2 into a paused queue of port 0 until the pool is full. The raise is
  // MIN_RESERVE[4] of port 1 by 4,000 cells, HEADROOM[0] of port 0 by 400 cells, and LOSSLESS
  // bit 1 of port 2 with its headroom. With the steps, GLOBAL_RESERVE is raised by the sum
  // first, the queue of port 0 is released until SHARED_FREE reads non-zero, and the raise
  // comes with GLOBAL_RESERVE lowered again. Without them, the raise comes in one commit.
  // Every flood runs on through the commits.
  task raised(bit steps);
    int value;
    int pool_full;
    int pool_before;
    int pool_after;
    int reads = 0;
    int lossless_lost = 0;
    longint disc_total = 0;
    longint started;
    int unsigned policy[6] = '{krn_regs::CntDropShared, krn_regs::CntDropQueue, krn_regs::CntDropDesc,
                               krn_regs::CntDropWred, krn_regs::CntDropRepl, krn_regs::CntDropPfc};
    tests.start(50.0, 0);
    env.max_cycles = 1500000;
    headroom = tests.budget_headroom(50.0);
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[3] = 3'd0;
      model.port_cfg[p].live.prio_group[1] = 3'd1;
      model.port_cfg[p].live.prio_group[2] = 3'd2;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.shared_limit[0] = 20'hFFFFF;
      model.port_cfg[p].live.headroom[0] = 20'(headroom);
      model.port_cfg[p].live.headroom[1] = 20'(headroom);
      model.port_cfg[p].live.hysteresis[0] = 20'd32;
      model.port_cfg[p].live.hysteresis[1] = 20'd32;
      model.port_cfg[p].live.quanta_inc = model.quanta_inc_value(50.0);
      model.port_cfg[p].live.refresh = 16'h1000;
    end
    model.port_cfg[headroom_port].live.shared_limit[0] = 20'(limit);
    model.port_cfg[reserve_port].live.shared_limit[krn_pkg::LossyGroup] = 20'(limit);
    model.port_cfg[class_port].live.shared_limit[1] = 20'(limit);
    env.configure();
    model.commit_tracking = 1;
    global_reserve = model.glb_cfg.global_reserve;
    raise_total = reserve_raise + headroom_raise + headroom;
    compare_cells = 1;
    model_lowest = 1 << 30;
    env.note($sformatf("GLOBAL_RESERVE %0d, headroom %0d, shared pool %0d, raises %0d in all",
                       global_reserve, headroom, model.shared_pool(), raise_total));

    fork
      track_pool();
    join_none

    // fill the pool behind paused queues
    tests.pfc_to_block(holder, 8'h0B, 16'hFFFF);
    tests.pfc_to_block(0, 8'h04, 16'hFFFF);
    env.wait_cycles(300);
    feed_stop = 0;
    foreach (senders[i]) begin
      automatic int k = i;
      fork
        feed(senders[k], targets[k], prios[k]);
      join_none
    end
    started = env.cycle;
    while (model.free_shared_pool() != 0 && env.cycle - started < 300000) sample_for("fill", 500);
    if (model.free_shared_pool() != 0)
      env.error($sformatf("the model's free shared pool still holds %0d cells", model.free_shared_pool()));
    sample_for("full pool", 12000);
    pool_full = model.shared_pool();
    env.note($sformatf("pool full after %0d cycles: shared use %0d, %0d and %0d at limit %0d, free cells %0d in the model",
                       env.cycle - started, model.shared_use[headroom_port][0],
                       model.shared_use[reserve_port][krn_pkg::LossyGroup],
                       model.shared_use[class_port][1], limit,
                       int'(model.total_cells) - model.used_cells));
    sample_pool("full pool", value);
    if (value != 0) env.error($sformatf("SHARED_FREE reads %0d with the pool full", value));

    if (steps) begin
      // step 1, hold the raise in GLOBAL_RESERVE
      stage(global_reserve + raise_total, 0);
      commit_staged("step 1");
      if (model.shared_pool() != pool_full - int'(raise_total))
        env.error($sformatf("the model's shared pool is %0d after step 1, %0d expected",
                            model.shared_pool(), pool_full - int'(raise_total)));

      // step 2, release the queue of port 0 until the pool has room
      tests.pfc_to_block(0, 8'h04, 0);
      value = 0;
      while (value == 0 && env.cycle - commit_cycle < 200000) begin
        sample_pool("step 2", value);
        reads++;
        if (reads % 50 == 0) sample_cells();
      end
      tests.pfc_to_block(0, 8'h04, 16'hFFFF);
      env.note($sformatf("step 2: SHARED_FREE %0d after %0d reads and %0d cycles", value, reads,
                         env.cycle - commit_cycle));
      if (value == 0) env.error("SHARED_FREE never rose above zero in step 2");
      sample_for("before step 3", 6000);

      // step 3, the raise with GLOBAL_RESERVE back
      pool_before = model.shared_pool();
      stage(global_reserve, 1);
      commit_staged("step 3");
      pool_after = model.shared_pool();
      if (pool_after != pool_before)
        env.error($sformatf("the model's shared pool is %0d after step 3, %0d before", pool_after,
                            pool_before));
    end else begin
      // the raise alone
      pool_before = model.shared_pool();
      stage(global_reserve, 1);
      watch_from = env.cycle - 2000;
      watching = 1;

      // The block can run out of cells, and the model cannot tell which frames find none. The
      // block's counts then differ from the model's, so it can also admit frames that the model
      // drops. Every frame from here on may be admitted or dropped, and every lossless group may
      // be in either state.
      fork
        while (watching) begin
          foreach (fed[i])
          if (fed[i].rx_start_cycle >= watch_from && !fed[i].may_drop) begin
            int p = fed[i].ingress;
            int reason = fed[i].lossless ? DropPfc : DropShared;
            if (fed[i].admitted) begin
              model.count_admit[p]--;
              model.count_drop_maybe[p][reason]++;
            end else begin
              model.count_drop[p][reason]--;
              model.count_drop_maybe[p][reason]++;
            end
            model.count_admit_maybe[p]++;
            fed[i].may_drop = 1;
          end
          env.wait_cycles(1);
        end
      join_none
      for (int p = 0; p < NumPorts; p++)
      for (int g = 0; g < krn_pkg::NumLossless; g++) model.xoff_open_until[p][g] = env.cycle + 10000000;
      commit_staged("raise");
      pool_after = model.shared_pool();
      if (pool_after != pool_before - int'(raise_total))
        env.error($sformatf("the model's shared pool is %0d after the raise, %0d expected", pool_after,
                            pool_before - int'(raise_total)));
    end
    sample_pool("after the raise", value);
    if (value != 0) env.error($sformatf("SHARED_FREE reads %0d after the raise with the pool full", value));

    // floods on with the raise in force
    sample_for("raise in force", 30000);
    env.note($sformatf("raise in force: port 1 group 4 holds %0d reserve and %0d shared cells, port 2 group 1 %0d shared and %0d headroom, model XOFF %0d",
                       model.min_use[reserve_port][krn_pkg::LossyGroup],
                       model.shared_use[reserve_port][krn_pkg::LossyGroup],
                       model.shared_use[class_port][1], model.head_use[class_port][1],
                       model.xoff[class_port][1]));
    if (steps && model.min_use[reserve_port][krn_pkg::LossyGroup] < int'(reserve_raise))
      env.error($sformatf("port 1 group 4 took only %0d cells of its raised reserve",
                          model.min_use[reserve_port][krn_pkg::LossyGroup]));
    if (env.scoreboard.pfc_xoff_prio[class_port][1] == 0)
      env.error("port 2 sent no XOFF for priority 1 after group 1 was made lossless");

    // Stop the floods and let the queue of port 0 go, with port 3 still paused. The lossless
    // peers keep their last frames until port 3 is released.
    feed_stop = 1;
    tests.pfc_to_block(0, 8'h04, 0);
    wait_queue_empty(0, prios[3], 400000);
    env.wait_cycles(3000);
    if (steps) begin
      sample_pool("queue of port 0 empty", value);
      env.note($sformatf("SHARED_FREE %0d with port 3 paused, model %0d", value, model.free_shared_pool()));
      if (value == 0) env.error("SHARED_FREE reads zero with only the queues of port 3 held");
    end

    // Release every queue and wait for the queues to empty, because the drain gives uncertain
    // frames only a short wait.
    tests.pfc_to_block(holder, 8'h0B, 0);
    while (!env.senders_idle() && env.cycle < env.max_cycles - 500000) env.wait_cycles(1000);
    foreach (prios[i]) wait_queue_empty(targets[i], prios[i], 400000);
    tests.finish_traffic(400000);
    watching = 0;

    // the pool of the settings in force with the buffer empty
    sample_pool("empty buffer", value);
    if (value != model.shared_pool())
      env.error($sformatf("SHARED_FREE reads %0d with the buffer empty, model %0d", value,
                          model.shared_pool()));
    begin
      logic [31:0] reserve;
      env.read_reg(krn_regs::GlobalReserve, reserve);
      if (reserve != model.glb_cfg.global_reserve)
        env.error($sformatf("GLOBAL_RESERVE reads %0d, model %0d", reserve, model.glb_cfg.global_reserve));
    end
    expect_setting(reserve_port, krn_regs::MinReserve + 4 * krn_pkg::LossyGroup, "MIN_RESERVE[4]",
                   model.port_cfg[reserve_port].live.min_reserve[krn_pkg::LossyGroup]);
    expect_setting(headroom_port, krn_regs::Headroom, "HEADROOM[0]", model.port_cfg[headroom_port].live.headroom[0]);
    expect_setting(class_port, krn_regs::Lossless, "LOSSLESS", model.port_cfg[class_port].live.lossless);

    // frames not delivered against the policy drops and DISC_ALLOC of each sender
    foreach (senders[i]) begin
      int p = senders[i];
      int lost = 0;
      longint drops = 0;
      longint disc;
      longint count;
      foreach (fed[k])
      if (fed[k].ingress == p && fed[k].sent_ports == 0) begin
        lost++;
        if (fed[k].lossless) lossless_lost++;
      end
      foreach (policy[n]) begin
        env.read_counter(p, policy[n], count);
        drops += count;
      end
      env.read_counter(p, krn_regs::CntDiscAlloc, disc);
      env.note($sformatf("port %0d: %0d frames not delivered, %0d policy drops, DISC_ALLOC %0d", p, lost,
                         drops, disc));
      if (lost != drops + disc)
        env.error($sformatf("port %0d lost %0d frames, %0d counted as policy drops and %0d in DISC_ALLOC",
                            p, lost, drops, disc));
      if (steps && disc != 0) env.error($sformatf("port %0d counts %0d in DISC_ALLOC with the steps", p, disc));
      disc_total += disc;
    end
    for (int p = 0; p < NumPorts; p++) env.expect_counter(p, krn_regs::CntDropPfc, "DROP_PFC", 0);
    if (steps && lossless_lost != 0)
      env.error($sformatf("%0d lossless frames lost with the steps followed", lossless_lost));

    // Without the steps the model needs more cells than the buffer holds, so frames must be lost.
    if (!steps) begin
      if (model_lowest >= 0)
        env.error($sformatf("the model's free cells fell only to %0d, so the raise needed no cell that others held",
                            model_lowest));
      else if (disc_total == 0)
        env.error($sformatf("no frame was discarded although the model's free cells fell to %0d",
                            model_lowest));
    end
    $display("measure: top-%s %0d flood frames, %0d lossless lost, DISC_ALLOC %0d, model free cells at least %0d, FREE_CELLS at most %0d apart in %0d samples, SHARED_FREE %0d reads (%0d non-zero), %0d in step 2",
             name, fed.size(), lossless_lost, disc_total, model_lowest, cells_worst, cells_samples,
             pool_samples, pool_nonzero, reads);
  endtask
endclass
