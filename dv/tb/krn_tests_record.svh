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
endclass
