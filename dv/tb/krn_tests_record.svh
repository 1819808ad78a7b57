// Top-level test of a full record store

class krn_tests_record extends krn_tests_sched;
  // bursts of the sending ports
  int unsigned senders = 4;
  int unsigned discard_count = 12;
  int unsigned good_every = 3;
  int unsigned discard_len = 9216;
  int unsigned good_len = 9216;
  int unsigned len_step = 1;
  int unsigned kind = 3;
  int unsigned skew = 0;

  // held frames per paused port and the watchdog restore time
  int unsigned count = 7;
  int unsigned restore = 120;

  // losses and free cells seen while the bursts run
  bit          monitoring;
  longint      lost_seen[NumPorts];
  longint      first_loss_cycle;
  logic [31:0] free_at_loss;
  int          model_free_at_loss;
  logic [31:0] lowest_free;
  int          lowest_model_free;

  function new(krn_tests tests);
    super.new(tests);
  endfunction

  // Discarded frame of a port: bad, cut by the next start of frame, or oversize
  function krn_frame discarded_frame(int port, int index);
    int unsigned wire_len = discard_len - 64 * len_step * port;
    int unsigned frame_kind = (kind == 3) ? (index + port) % 3 : kind;
    int egress = (port + 1) % NumPorts;
    krn_frame frame;

    // keep every length a whole number of cells so the next frame stays in phase
    case (frame_kind)
      0: begin
        frame = tests.frame_of(port, egress, 1, wire_len);
        frame.bad = 1;
      end
      1: begin
        frame = tests.frame_of(port, egress, 1, wire_len + 64);
        frame.open_bytes = (wire_len - 4) / 64 * 64;
      end
      default: frame = tests.frame_of(port, egress, 1, wire_len + 512);
    endcase
    return frame;
  endfunction

  // Sample DISC_ALLOC of every port, FREE_CELLS and the model's free cells
  task watch_losses();
    logic [31:0] value;
    monitoring = 1;
    first_loss_cycle = -1;
    lowest_free = '1;
    lowest_model_free = int'(model.total_cells);
    foreach (lost_seen[p]) lost_seen[p] = 0;
    while (monitoring) begin
      int model_free = int'(model.total_cells) - model.used_cells;
      env.read_reg(krn_regs::FreeCells, value);
      if (value < lowest_free) lowest_free = value;
      if (model_free < lowest_model_free) lowest_model_free = model_free;
      for (int p = 0; p < NumPorts; p++) begin
        longint lost;
        env.read_counter(p, krn_regs::CntDiscAlloc, lost);
        if (lost > lost_seen[p] && first_loss_cycle < 0) begin
          first_loss_cycle = env.cycle;
          free_at_loss = value;
          model_free_at_loss = model_free;
          env.note($sformatf("port %0d lost a frame to DISC_ALLOC, FREE_CELLS %0d, model %0d free, record peak %0d, %0d cycles full",
                             p, value, model_free, krn_tb_pkg::record_probe[p].peak,
                             krn_tb_pkg::record_probe[p].full_cycles));
        end
        lost_seen[p] = lost;
      end
      env.wait_cycles(32);
    end
  endtask

  function void report_banks();
    for (int b = 0; b < krn_pkg::KrnCfgBuild.num_banks; b++)
      $display("measure: top-%s bank %0d: %0d writes, %0d discard releases, %0d other releases, %0d cycles with a discard held back, at most %0d ports' discards waiting at once",
               name, b, krn_tb_pkg::bank_probe[b].writes, krn_tb_pkg::bank_probe[b].discards,
               krn_tb_pkg::bank_probe[b].releases, krn_tb_pkg::bank_probe[b].held,
               krn_tb_pkg::bank_probe[b].most_waiting);
  endfunction

  // Every port streams long discarded frames into bank pair 0 with a good
  // lossless frame after every few, while four drains read their cells from
  // the same pair. Frames lost to DISC_ALLOC while cells are free fail the test.
  task release_record_full();
    int unsigned headroom = tests.budget_headroom(25.0);
    krn_frame held[NumPorts][$];
    krn_frame burst[NumPorts][$];
    krn_frame good[NumPorts][$];
    longint under_start[NumPorts];
    int peak = 0;
    int peak_port = 0;
    int waiting = 0;
    longint held_back = 0;
    longint full_total = 0;
    int unsigned good_total = 0;
    int unsigned reserve;
    if ($value$plusargs("SENDERS=%d", senders));
    if ($value$plusargs("BAD=%d", discard_count));
    if ($value$plusargs("EVERY=%d", good_every));
    if ($value$plusargs("LEN=%d", discard_len));
    if ($value$plusargs("GOODLEN=%d", good_len));
    if ($value$plusargs("STEP=%d", len_step));
    if ($value$plusargs("KIND=%d", kind));
    if ($value$plusargs("SKEW=%d", skew));
    if ($value$plusargs("FRAMES=%d", count));
    pair_count = 1;
    tests.start(25.0, 0);
    env.max_cycles = 1000000;
    bank_phase = -1;
    start_delay = -1;

    // make priority 0 lossless with room for every good frame
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[0] = 3'd0;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.shared_limit[0] = 20'd4000;
      model.port_cfg[p].live.headroom[0] = 20'(headroom);
      model.port_cfg[p].live.hysteresis[0] = 20'd16;
      model.port_cfg[p].live.quanta_inc = model.quanta_inc_value(25.0);
    end
    env.configure();
    reserve = model.glb_cfg.global_reserve;

    // hold priority 3 at every port with the watchdog off
    for (int p = 0; p < NumPorts; p++) begin
      set_watchdog(p, 0, 1, restore);
      void'(add_wd_model(p, 3));
    end
    for (int p = 0; p < NumPorts; p++)
      fork
        automatic int port = p;
        stuck_peer(port, 3, 16'hFFFF, 8000);
      join_none
    fork
      watch_watchdogs();
    join_none
    env.wait_cycles(500);

    // write the held frames one port at a time, one beat a cycle
    env.note($sformatf("%0d frames of 9216 B on priority 3 into every paused port, all in bank pair 0",
                       count));
    for (int p = 0; p < NumPorts; p++) env.rx[p].gbps = 100.0;
    for (int p = 0; p < NumPorts; p++) begin
      int egress = (p + 1) % NumPorts;
      repeat (count) held[egress].push_back(tests.frame_of(p, egress, 3, 9216));
      send_in_phase(p, held[egress]);
      while (held[egress][count-1].rx_end_cycle == 0) env.wait_cycles(10);
    end
    env.wait_cycles(2000);
    read_underruns(under_start);

    // build the bursts, a good lossless frame after every few discarded ones
    for (int p = 0; p < int'(senders); p++)
      for (int i = 0; i < int'(discard_count); i++) begin
        burst[p].push_back(discarded_frame(p, i));
        if (good_every != 0 && (i + 1) % good_every == 0) begin
          krn_frame frame = tests.frame_of(p, (p + 2) % NumPorts, 0, good_len);
          burst[p].push_back(frame);
          good[p].push_back(frame);
          good_total++;
        end
      end
    env.note($sformatf("%0d discarded frames (kind %0d) of %0d B less %0d B per port and %0d good lossless frames of %0d B back to back from ports 0 to %0d, %0d cycles apart, then the watchdog on every port",
                       discard_count, kind, discard_len, 64 * len_step, good_total, good_len,
                       senders - 1, skew));

    // stream the bursts and drain the held frames under them
    krn_tb_pkg::probe_clear = 1;
    fork
      watch_losses();
    join_none
    for (int p = 0; p < int'(senders); p++)
      fork
        automatic int port = p;
        begin
          env.wait_cycles(int'(skew) * port + 1);
          send_in_phase(port, burst[port]);
        end
      join_none
    env.wait_cycles(300);
    for (int p = 0; p < NumPorts; p++) enable_watchdog(p, 1);
    wait_wd_drops(count, 200000);
    env.wait_cycles(100);
    while (!env.senders_idle()) env.wait_cycles(100);
    env.wait_cycles(2000);
    monitoring = 0;
    env.wait_cycles(200);
    check_cell_phases(held, "held");
    check_cell_phases(burst, "streamed");

    // report the record stores and the banks
    for (int p = 0; p < NumPorts; p++) begin
      $display("measure: top-%s port %0d record store peak %0d of 256 cells, %0d cycles full",
               name, p, krn_tb_pkg::record_probe[p].peak, krn_tb_pkg::record_probe[p].full_cycles);
      if (krn_tb_pkg::record_probe[p].peak > peak) begin
        peak = krn_tb_pkg::record_probe[p].peak;
        peak_port = p;
      end
      full_total += krn_tb_pkg::record_probe[p].full_cycles;
    end
    report_banks();
    for (int b = 0; b < krn_pkg::KrnCfgBuild.num_banks; b++) begin
      if (krn_tb_pkg::bank_probe[b].most_waiting > waiting)
        waiting = krn_tb_pkg::bank_probe[b].most_waiting;
      held_back += krn_tb_pkg::bank_probe[b].held;
    end
    $display("target: top-%s highest record store level %0d of 256 cells (port %0d), %0d cycles full, at most %0d ports' discards waiting at one bank, %0d ports discarding, lowest FREE_CELLS %0d (model %0d)",
             name, peak, peak_port, full_total, waiting, senders, lowest_free, lowest_model_free);
    if (waiting < 2 || held_back == 0)
      env.error($sformatf("the discards did not contend: at most %0d ports' discards at one bank, held back in %0d cycles",
                          waiting, held_back));

    // The model holds no frame back for room, so DISC_ALLOC must stay 0 while
    // its free cells stay above the global reserve
    if (lowest_model_free <= int'(reserve))
      env.error($sformatf("the model's free cells fell to %0d, within the global reserve of %0d",
                          lowest_model_free, reserve));
    for (int p = 0; p < NumPorts; p++) begin
      longint lost;
      env.read_counter(p, krn_regs::CntDiscAlloc, lost);
      if (lost != 0)
        env.error($sformatf("port %0d: %0d frames lost to DISC_ALLOC, expected 0, FREE_CELLS %0d (model %0d free) at the first loss in cycle %0d, record peak %0d, %0d cycles full",
                            p, lost, free_at_loss, model_free_at_loss, first_loss_cycle,
                            krn_tb_pkg::record_probe[p].peak,
                            krn_tb_pkg::record_probe[p].full_cycles));
    end
    foreach (good[p, i])
      if (!good[p][i].admitted)
        env.error($sformatf("port %0d: good lossless %s was not admitted", p, good[p][i].describe()));

    // A port may wait for release room once before every frame it starts after the first
    for (int p = 0; p < NumPorts; p++)
      env.underrun_most[p] = under_start[p] + count - 1 + good[(p + 2) % NumPorts].size();

    // the peers go quiet, the priority is restored and every frame is checked at the end
    storm_running = 0;
    for (int p = 0; p < NumPorts; p++) tests.pfc_to_block(p, 8'h08, 0);
    for (int p = 0; p < NumPorts; p++)
      wait_drain_state(p, 3, 0, restore * 256 + 30000, "record");
    for (int p = 0; p < NumPorts; p++) settle_drained(held[p], p, $sformatf("frames held at port %0d", p));
    feeding = 0;
    wd_watching = 0;
    finish();
  endtask

  // Fill the bank pairs of three phases out of four with paused frames from
  // ports 0 to 14, five to a phase. A beat every 4 cycles, with 9192 stream
  // bytes and the 24 B gap making each frame 576 cycles, writes every cell of
  // a port in the pairs of one phase, and a start one cycle later moves the
  // port to the next phase. 45 frames a port leave about 90 cells free in
  // every filled pair, so that no pair runs out while 15 ports write.
  task fill_pairs(int unsigned frames, ref krn_frame fill[NumPorts][$], ref int unsigned leaving[NumPorts]);
    int pair_writes[16];
    int order[$];

    // pace every port at one beat in 4 cycles
    for (int p = 0; p < NumPorts; p++) tests.pfc_to_block(p, 8'h08, 16'hFFFF);
    env.wait_cycles(400);
    while (!env.senders_idle()) env.wait_cycles(1);
    for (int p = 0; p < NumPorts; p++) env.rx[p].gbps = 40.960256;
    env.wait_cycles(20);
    env.note($sformatf("%0d paused frames of 9196 B from each of ports 0 to 14 at one beat in 4 cycles, into the pairs of three phases",
                       frames));

    // start port p in phase p mod 3
    krn_tb_pkg::probe_clear = 1;
    env.wait_cycles(2);
    for (int shift = 0; shift < 4; shift++) begin
      for (int p = 0; p < NumPorts - 1; p++)
        if ((p % 3 - p % 4 + 4) % 4 == shift) begin
          int egress = (p + 1) % NumPorts;
          repeat (frames) begin
            krn_frame frame = tests.frame_of(p, egress, 3, 9196);
            fill[egress].push_back(frame);
            env.send(p, frame);
          end
          leaving[egress] += frames;
        end
      env.wait_cycles(1);
    end
    while (!env.senders_idle()) env.wait_cycles(100);
    env.wait_cycles(500);
    for (int p = 0; p < NumPorts; p++) env.rx[p].gbps = 100.0;

    // report the writes per pair
    for (int x = 0; x < 16; x++) begin
      pair_writes[x] = krn_tb_pkg::bank_probe[x].writes + krn_tb_pkg::bank_probe[x + 16].writes;
      order.push_back(pair_writes[x]);
      $display("measure: top-%s fill: bank pair %0d took %0d writes", name, x, pair_writes[x]);
    end
    order.sort();
    $display("measure: top-%s fill: the four emptiest pairs took %0d to %0d writes, the others %0d to %0d (8192 cells a pair), model %0d cells free",
             name, order[0], order[3], order[4], order[15],
             int'(model.total_cells) - model.used_cells);
  endtask

  // Rounds of 2 to 16 large-build ports discard frames at 100G, every burst
  // starting in the same cycle so that the frames end together and their
  // discards meet at the banks, while every port drains held frames of a
  // paused priority and the senders' good lossless frames leave. The first
  // rounds discard jumbo frames of the three kinds, the next ones frames of
  // two cells and of one cell, which give the record the most discards a cycle.
  // For the last rounds the held frames fill three quarters of the bank pairs
  // and stay paused, so that the bursts can only write into the other pairs.
  task large_release_record();
    int unsigned headroom = tests.budget_headroom(100.0);
    int unsigned round_senders[$] = '{2, 4, 8, 16, 2, 16, 16, 2, 3};
    int unsigned round_len[$] = '{9216, 9216, 9216, 9216, 69, 69, 64, 9216, 9216};
    int unsigned round_kind[$] = '{3, 3, 3, 3, 0, 0, 0, 3, 3};
    int unsigned round_bad[$] = '{12, 12, 12, 12, 1200, 1200, 1200, 12, 12};
    int unsigned round_every[$] = '{3, 3, 3, 3, 150, 150, 150, 3, 3};
    bit round_aimed[$] = '{0, 0, 0, 0, 0, 0, 0, 1, 1};
    int unsigned fill_count = 45;
    bit filled = 0;
    krn_frame fill[NumPorts][$];
    int unsigned fill_total = 0;
    int unsigned fill_admitted = 0;
    int unsigned first_round = 0;
    int unsigned round_count;
    krn_frame held[NumPorts][$];
    krn_frame burst[NumPorts][$];
    krn_frame good[NumPorts][$];
    int unsigned leaving[NumPorts];
    longint under_start[NumPorts];
    int unsigned held_total = 0;
    int unsigned held_admitted = 0;
    int unsigned good_total = 0;
    int unsigned reserve;
    int peak = 0;
    int peak_port = 0;
    int peak_round = 0;
    longint full_total = 0;
    bit contended = 0;
    len_step = 0;
    count = 6;
    round_count = round_senders.size();
    if ($value$plusargs("FIRST=%d", first_round));
    if ($value$plusargs("ROUNDS=%d", round_count));
    if ($value$plusargs("FRAMES=%d", count));
    if ($value$plusargs("FILL=%d", fill_count));
    if (first_round >= round_senders.size()) first_round = 0;
    if (round_count < 1 || first_round + round_count > round_senders.size())
      round_count = round_senders.size() - first_round;
    tests.start(100.0, 0);
    env.max_cycles = 400000;
    foreach (leaving[p]) leaving[p] = 0;

    // make priority 0 lossless with room for every good frame
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[0] = 3'd0;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.shared_limit[0] = 20'd4000;
      model.port_cfg[p].live.headroom[0] = 20'(headroom);
      model.port_cfg[p].live.hysteresis[0] = 20'd16;
      model.port_cfg[p].live.quanta_inc = model.quanta_inc_value(100.0);
    end
    env.configure();
    reserve = model.glb_cfg.global_reserve;
    read_underruns(under_start);
    fork
      watch_losses();
    join_none

    for (int r = int'(first_round); r < int'(first_round + round_count); r++) begin
      int unsigned senders_now = round_senders[r];
      int waiting = 0;
      longint held_back = 0;
      int top = 0;
      int full_cycles = 0;

      // pause priority 3 at every egress and hold frames there
      if (!round_aimed[r]) begin
        for (int p = 0; p < NumPorts; p++) tests.pfc_to_block(p, 8'h08, 16'hFFFF);
        env.wait_cycles(400);
        for (int p = 0; p < NumPorts; p++) held[p].delete();
        for (int p = 0; p < NumPorts; p++) begin
          int egress = (p + 1) % NumPorts;
          repeat (count) held[egress].push_back(tests.frame_of(p, egress, 3, 9216));
          foreach (held[egress][i]) env.send(p, held[egress][i]);
          leaving[egress] += count;
        end
        for (int p = 0; p < NumPorts; p++)
          while (held[p][count-1].rx_end_cycle == 0) env.wait_cycles(10);
        env.wait_cycles(500);
        foreach (held[p, i]) begin
          held_total++;
          if (held[p][i].admitted) held_admitted++;
        end
      end else if (!filled) begin
        fill_pairs(fill_count, fill, leaving);
        foreach (fill[p, i]) begin
          fill_total++;
          if (fill[p][i].admitted) fill_admitted++;
        end
        filled = 1;
      end

      // build the bursts, a good lossless frame of 9216 B after every few discarded ones
      discard_len = round_len[r];
      kind = round_kind[r];
      discard_count = round_bad[r];
      good_every = round_every[r];
      for (int p = 0; p < NumPorts; p++) burst[p].delete();
      for (int p = 0; p < int'(senders_now); p++)
        for (int i = 0; i < int'(discard_count); i++) begin
          burst[p].push_back(discarded_frame(p, i));
          if (good_every != 0 && (i + 1) % good_every == 0) begin
            krn_frame frame = tests.frame_of(p, (p + 2) % NumPorts, 0, good_len);
            burst[p].push_back(frame);
            good[p].push_back(frame);
            leaving[(p + 2) % NumPorts]++;
            good_total++;
          end
        end
      env.note($sformatf("round %0d: %0d discarded frames (kind %0d) of %0d B with a good lossless frame of %0d B after every %0d, from ports 0 to %0d in the same cycle, %s",
                         r, discard_count, kind, discard_len, good_len, good_every,
                         senders_now - 1,
                         round_aimed[r] ? "the fill held"
                                        : $sformatf("%0d held frames of 9216 B drained at every port under them", count)));

      // keep the bursts into the free pairs within the allocation rule
      while (!env.senders_idle()) env.wait_cycles(1);
      if (round_aimed[r]) begin
        int model_free = int'(model.total_cells) - model.used_cells;
        env.note($sformatf("round %0d: model %0d cells free with the fill held", r, model_free));
        if (model_free <= 8192 * (int'(senders_now) - 1))
          env.error($sformatf("round %0d: only %0d cells free, too few for %0d writing ports",
                              r, model_free, senders_now));
      end

      // start every burst in one cycle, then release the pause under them
      krn_tb_pkg::probe_clear = 1;
      env.wait_cycles(2);
      for (int p = 0; p < int'(senders_now); p++)
        foreach (burst[p][i]) env.send(p, burst[p][i]);
      env.wait_cycles(300);
      if (!round_aimed[r])
        for (int p = 0; p < NumPorts; p++) tests.pfc_to_block(p, 8'h08, 0);
      while (!env.senders_idle()) env.wait_cycles(100);
      env.wait_cycles(3000);

      // report the record stores and the banks of the round
      for (int p = 0; p < NumPorts; p++) begin
        if (p < int'(senders_now))
          $display("measure: top-%s round %0d port %0d record store peak %0d of 256 cells, %0d cycles full",
                   name, r, p, krn_tb_pkg::record_probe[p].peak,
                   krn_tb_pkg::record_probe[p].full_cycles);
        if (krn_tb_pkg::record_probe[p].peak > top) top = krn_tb_pkg::record_probe[p].peak;
        full_cycles += krn_tb_pkg::record_probe[p].full_cycles;
        if (krn_tb_pkg::record_probe[p].peak > peak) begin
          peak = krn_tb_pkg::record_probe[p].peak;
          peak_port = p;
          peak_round = r;
        end
      end
      report_banks();
      for (int b = 0; b < krn_pkg::KrnCfgBuild.num_banks; b++) begin
        if (krn_tb_pkg::bank_probe[b].most_waiting > waiting)
          waiting = krn_tb_pkg::bank_probe[b].most_waiting;
        held_back += krn_tb_pkg::bank_probe[b].held;
      end
      full_total += full_cycles;
      if (waiting >= 2 && held_back != 0) contended = 1;
      $display("measure: top-%s round %0d, %0d ports discarding frames of %0d B: record peak %0d of 256 cells, %0d cycles full, at most %0d ports' discards waiting at one bank, a discard held back in %0d bank cycles",
               name, r, senders_now, discard_len, top, full_cycles, waiting, held_back);
    end
    monitoring = 0;
    env.wait_cycles(200);

    // release the fill
    if (filled) begin
      for (int p = 0; p < NumPorts; p++) tests.pfc_to_block(p, 8'h08, 0);
      env.note($sformatf("%0d of %0d fill frames were admitted, released", fill_admitted, fill_total));
      if (fill_admitted == 0) env.error("no fill frame was admitted");
    end

    // summary over the rounds
    $display("target: top-%s highest record store level %0d of 256 cells (port %0d, round %0d), %0d cycles full in all, lowest FREE_CELLS %0d (model %0d, GLOBAL_RESERVE %0d), %0d of %0d held frames admitted",
             name, peak, peak_port, peak_round, full_total, lowest_free, lowest_model_free, reserve,
             held_admitted, held_total);
    if (full_total != 0)
      env.note($sformatf("a record was full in %0d cycles", full_total));
    if (!contended)
      env.error("the discards did not contend: no round had two ports' discards waiting at one bank with a discard held back");
    if (held_admitted == 0)
      env.error("no held frame was admitted, so nothing drained under the bursts");

    // The model holds no frame back for room, so DISC_ALLOC must stay 0 while
    // its free cells stay above the global reserve
    if (lowest_model_free <= int'(reserve))
      env.error($sformatf("the model's free cells fell to %0d, within the global reserve of %0d",
                          lowest_model_free, reserve));
    for (int p = 0; p < NumPorts; p++) begin
      longint lost;
      env.read_counter(p, krn_regs::CntDiscAlloc, lost);
      if (lost != 0)
        env.error($sformatf("port %0d: %0d frames lost to DISC_ALLOC, expected 0, FREE_CELLS %0d (model %0d free) at the first loss in cycle %0d, record peak %0d, %0d cycles full",
                            p, lost, free_at_loss, model_free_at_loss, first_loss_cycle,
                            krn_tb_pkg::record_probe[p].peak,
                            krn_tb_pkg::record_probe[p].full_cycles));
    end
    foreach (good[p, i])
      if (!good[p][i].admitted)
        env.error($sformatf("port %0d: good lossless %s was not admitted", p, good[p][i].describe()));

    // A port may wait for release room once before every frame it starts after the first
    for (int p = 0; p < NumPorts; p++) env.underrun_most[p] = under_start[p] + leaving[p];
    finish();
  endtask
endclass
