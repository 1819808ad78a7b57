// PFC watchdog unit testbench

module tb_watchdog;
  import krn_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned Unit = 256;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  // DUT ports
  krn_port_cfg_t                 cfg;
  krn_pfc_evt_t                  pfc_evt;
  logic          [ NumPrios-1:0] paused;
  logic          [NumQueues-1:0] nonempty;
  logic          [NumQueues-1:0] held;
  logic          [ NumPrios-1:0] started;
  logic          [ NumPrios-1:0] drain;
  krn_wd_evt_t                   evt;
  krn_wd_state_t                 state;

  // edges seen by the monitor, cycle numbers per priority
  int unsigned rise_seen [NumPrios][$];
  int unsigned fall_seen [NumPrios][$];
  int unsigned fire_seen [NumPrios][$];
  int unsigned back_seen [NumPrios][$];
  int unsigned storm_seen[NumPrios][$];
  int unsigned storm_on_seen [NumPrios][$];
  int unsigned storm_off_seen[NumPrios][$];
  logic [NumPrios-1:0] drain_last;
  logic [NumPrios-1:0] storm_last;

  krn_pfc_watchdog u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .port_cfg(cfg),
      .pfc_evt (pfc_evt),
      .paused  (paused),
      .nonempty(nonempty),
      .held    (held),
      .started (started),
      .drain   (drain),
      .evt     (evt),
      .state   (state)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "FAIL: cycle watchdog at %0d", cycle);
    end
  end

  // record every change of the outputs, sampled in the middle of the cycle
  always @(negedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NumPrios; i++) begin
        if (drain[i] && !drain_last[i]) rise_seen[i].push_back(cycle);
        if (!drain[i] && drain_last[i]) fall_seen[i].push_back(cycle);
        if (evt.fire[i]) fire_seen[i].push_back(cycle);
        if (evt.restore[i]) back_seen[i].push_back(cycle);
        if (evt.storm[i]) storm_seen[i].push_back(cycle);
        if (state.storm[i] && !storm_last[i]) storm_on_seen[i].push_back(cycle);
        if (!state.storm[i] && storm_last[i]) storm_off_seen[i].push_back(cycle);
      end
      if (state.draining != drain) begin
        errors++;
        $display("FAIL: state.draining differs from drain at cycle %0d", cycle);
      end
      drain_last = drain;
      storm_last = state.storm;
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("FAIL: %s", what);
    end
  endtask

  // compare a list of seen cycles with the expected ones
  task automatic expect_list(input string what, input int unsigned seen[$],
                             input int unsigned want[$]);
    string seen_text = "";
    string want_text = "";
    foreach (seen[k]) seen_text = {seen_text, $sformatf(" %0d", seen[k])};
    foreach (want[k]) want_text = {want_text, $sformatf(" %0d", want[k])};
    check(seen == want, $sformatf("%s: seen {%s } expected {%s }", what, seen_text, want_text));
  endtask

  task automatic expect_none(input string what, input int unsigned seen[$]);
    check(seen.size() == 0, $sformatf("%s: %0d unexpected, first at %0d", what, seen.size(),
                                      (seen.size() != 0) ? seen[0] : 0));
  endtask

  task automatic clear_seen();
    for (int i = 0; i < NumPrios; i++) begin
      rise_seen[i].delete();
      fall_seen[i].delete();
      fire_seen[i].delete();
      back_seen[i].delete();
      storm_seen[i].delete();
      storm_on_seen[i].delete();
      storm_off_seen[i].delete();
    end
  endtask

  // step to the middle of cycle n
  task automatic wait_until(input int unsigned n);
    while (cycle < n) @(negedge clk);
  endtask

  task automatic idle(input int unsigned cycles);
    wait_until(cycle + cycles);
  endtask

  // pulse a received PFC frame for one cycle at cycle n
  task automatic pfc_pulse(input int unsigned n, input logic [NumPrios-1:0] enables,
                           input bit link_pause);
    wait_until(n);
    pfc_evt.pfc_rx   = link_pause ? '0 : enables;
    pfc_evt.pause_rx = link_pause;
    @(negedge clk);
    pfc_evt = '0;
  endtask

  task automatic quiet_inputs();
    paused   = '0;
    nonempty = '0;
    held     = '0;
    started  = '0;
    pfc_evt  = '0;
  endtask

  function automatic int unsigned max2(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // default queue priorities: unicast q on q, multicast m on 2m and 2m+1, CNP on none
  task automatic default_cfg();
    cfg = '0;
    cfg.pfc_rx_en = 1'b1;
    for (int q = 0; q < 8; q++) cfg.queue_prios[q] = NumPrios'(1 << q);
    for (int m = 0; m < 4; m++) cfg.queue_prios[8+m] = NumPrios'(3 << (2 * m));
    cfg.queue_prios[CnpQueue] = '0;
  endtask

  initial begin
    int unsigned detect;
    int unsigned restore;
    int unsigned t0;
    int unsigned rise;
    int unsigned fall;
    int unsigned x_last;
    int unsigned start;
    int unsigned window;
    int unsigned share;

    cycle = 0;
    errors = 0;
    drain_last = '0;
    storm_last = '0;
    rst_n = 1'b0;
    default_cfg();
    quiet_inputs();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    $display("tb_watchdog: disabled watchdog never fires");
    clear_seen();
    cfg.wd_en = 1'b0;
    cfg.wd_detect = 24'd1;
    paused = 8'hFF;
    nonempty = '1;
    idle(3 * Unit);
    for (int i = 0; i < NumPrios; i++) expect_none($sformatf("disabled fire %0d", i), fire_seen[i]);
    quiet_inputs();
    idle(8);

    $display("tb_watchdog: detection, restore and fire again on priority 3");
    clear_seen();
    detect = 2;
    restore = 1;
    cfg.wd_en = 1'b1;
    cfg.wd_detect = 24'(detect);
    cfg.wd_restore = 24'(restore);
    t0 = cycle;
    paused[3] = 1'b1;
    nonempty[3] = 1'b1;
    rise = t0 + detect * Unit + 2;
    fall = rise + restore * Unit + 1;
    idle(fall + detect * Unit + 20 - cycle);
    expect_list("detect rise", rise_seen[3], {rise, fall + detect * Unit + 1});
    expect_list("detect fire event", fire_seen[3], {rise, fall + detect * Unit + 1});
    expect_list("restore fall", fall_seen[3], {fall});
    expect_list("restore event", back_seen[3], {fall});
    for (int i = 0; i < NumPrios; i++) begin
      if (i != 3) expect_none($sformatf("quiet priority %0d", i), rise_seen[i]);
    end

    $display("tb_watchdog: clearing the enable restores at once");
    clear_seen();
    check(drain[3], "priority 3 drains before the enable is cleared");
    t0 = cycle;
    cfg.wd_en = 1'b0;
    idle(4);
    expect_list("enable cleared fall", fall_seen[3], {t0 + 1});
    expect_list("enable cleared event", back_seen[3], {t0 + 1});
    quiet_inputs();
    idle(8);
    cfg.wd_en = 1'b1;

    $display("tb_watchdog: a start or an empty queue restarts detection");
    clear_seen();
    detect = 3;
    cfg.wd_detect = 24'(detect);
    t0 = cycle;
    paused[5] = 1'b1;
    held[5] = 1'b1;
    idle(300);
    started[5] = 1'b1;
    t0 = cycle;
    @(negedge clk);
    started[5] = 1'b0;
    idle(500);
    held[5] = 1'b0;
    @(negedge clk);
    held[5] = 1'b1;
    t0 = cycle;
    rise = t0 + detect * Unit + 2;
    idle(rise + 10 - cycle);
    expect_list("restarted detection", rise_seen[5], {rise});
    cfg.wd_en = 1'b0;
    quiet_inputs();
    idle(8);
    cfg.wd_en = 1'b1;

    $display("tb_watchdog: a multicast queue fires only its paused priority");
    clear_seen();
    detect = 1;
    cfg.wd_detect = 24'(detect);
    t0 = cycle;
    paused[7] = 1'b1;
    nonempty[McQueueBase+3] = 1'b1;
    rise = t0 + detect * Unit + 2;
    idle(rise + 10 - cycle);
    expect_list("multicast priority 7", rise_seen[7], {rise});
    expect_none("multicast priority 6", rise_seen[6]);
    cfg.wd_en = 1'b0;
    quiet_inputs();
    idle(8);
    cfg.wd_en = 1'b1;

    $display("tb_watchdog: XOFF frames hold the drain, a zero time does not");
    clear_seen();
    detect = 1;
    restore = 2;
    cfg.wd_detect = 24'(detect);
    cfg.wd_restore = 24'(restore);
    t0 = cycle;
    paused[1] = 1'b1;
    nonempty[1] = 1'b1;
    rise = t0 + detect * Unit + 2;
    pfc_pulse(rise + 100, 8'h02, 1'b0);
    pfc_pulse(rise + 300, 8'h03, 1'b0);
    x_last = rise + 300;
    // a zero time for priority 1, seen as the pause ending after the frame
    pfc_pulse(rise + 400, 8'h02, 1'b0);
    paused[1] = 1'b0;
    // another priority's XOFF does not count
    pfc_pulse(rise + 500, 8'h01, 1'b0);
    fall = max2(rise, x_last + 3) + restore * Unit + 1;
    idle(fall + 20 - cycle);
    expect_list("XOFF rise", rise_seen[1], {rise});
    expect_list("XOFF fall", fall_seen[1], {fall});
    quiet_inputs();
    idle(8);

    $display("tb_watchdog: an 802.3x PAUSE counts as XOFF");
    clear_seen();
    t0 = cycle;
    paused[2] = 1'b1;
    held[2] = 1'b1;
    rise = t0 + detect * Unit + 2;
    pfc_pulse(rise + 50, '0, 1'b1);
    x_last = rise + 50;
    fall = max2(rise, x_last + 3) + restore * Unit + 1;
    idle(fall + 20 - cycle);
    expect_list("PAUSE rise", rise_seen[2], {rise});
    expect_list("PAUSE fall", fall_seen[2], {fall});
    quiet_inputs();
    idle(8);

    $display("tb_watchdog: a PFC frame ignored with PFC_CTRL bit 0 clear is not an XOFF");
    clear_seen();
    cfg.pfc_rx_en = 1'b0;
    t0 = cycle;
    paused[5] = 1'b1;
    nonempty[5] = 1'b1;
    rise = t0 + detect * Unit + 2;
    pfc_pulse(rise + 50, 8'h20, 1'b1);
    x_last = rise + 50;
    pfc_pulse(rise + 200, 8'h20, 1'b0);
    fall = max2(rise, x_last + 3) + restore * Unit + 1;
    idle(fall + 20 - cycle);
    expect_list("ignored PFC rise", rise_seen[5], {rise});
    expect_list("ignored PFC fall", fall_seen[5], {fall});
    cfg.pfc_rx_en = 1'b1;
    quiet_inputs();
    idle(8);

    $display("tb_watchdog: XOFF before the drain begins is not counted");
    clear_seen();
    t0 = cycle;
    paused[4] = 1'b1;
    nonempty[4] = 1'b1;
    rise = t0 + detect * Unit + 2;
    pfc_pulse(rise - 3, 8'h10, 1'b0);
    x_last = rise - 3;
    fall = max2(rise, x_last + 3) + restore * Unit + 1;
    idle(fall + 4 - cycle);
    quiet_inputs();
    idle(8);
    expect_list("early XOFF rise", rise_seen[4], {rise});
    expect_list("early XOFF fall", fall_seen[4], {fall});

    $display("tb_watchdog: zero detection and restore times");
    clear_seen();
    cfg.wd_detect = '0;
    cfg.wd_restore = '0;
    t0 = cycle;
    paused[0] = 1'b1;
    nonempty[0] = 1'b1;
    rise = t0 + 2;
    fall = rise + 1;
    wait_until(fall);
    quiet_inputs();
    idle(8);
    check(rise_seen[0].size() >= 1 && rise_seen[0][0] == rise,
          $sformatf("zero detection rise at %0d", rise));
    check(fall_seen[0].size() >= 1 && fall_seen[0][0] == fall,
          $sformatf("zero restore fall at %0d", fall));
    cfg.wd_en = 1'b0;
    idle(8);

    $display("tb_watchdog: storm windows");
    clear_seen();
    window = 2;
    share = 128;
    cfg.wd_storm_share = 8'(share);
    @(negedge clk);
    start = cycle;
    cfg.wd_storm_window = 24'(window);
    // Window k takes the pause of cycles start - 1 + k x length on, so window 0 begins a cycle
    // before the enable. Priority 2 is paused share x window cycles plus one in window 0,
    // exactly the limit in window 1, more in window 2 and all of window 3. Priority 4 is
    // paused from the enable on.
    paused[4] = 1'b1;
    begin
      int unsigned length;
      int unsigned paused_for[4];
      int unsigned paused_from[4];
      length = window * Unit;
      paused_for[0] = share * window + 1;
      paused_for[1] = share * window;
      paused_for[2] = share * window + 44;
      paused_for[3] = length;
      paused_from[0] = 1;
      paused_from[1] = 7;
      paused_from[2] = 100;
      paused_from[3] = 0;
      for (int unsigned n = start; n < start - 1 + 4 * length; n++) begin
        int unsigned k;
        int unsigned offset;
        k = (n - (start - 1)) / length;
        offset = (n - (start - 1)) % length;
        wait_until(n);
        paused[2] = (offset >= paused_from[k]) && (offset < paused_from[k] + paused_for[k]);
      end
      idle(8);
      expect_list("storm events priority 2", storm_seen[2],
                  {start + length, start + 3 * length});
      expect_list("storm begins priority 2", storm_on_seen[2],
                  {start + length, start + 3 * length});
      expect_list("storm ends priority 2", storm_off_seen[2], {start + 2 * length});
      expect_list("storm events priority 4", storm_seen[4], {start + length});
      expect_list("storm begins priority 4", storm_on_seen[4], {start + length});
      expect_none("no storm priority 3", storm_seen[3]);
    end
    $display("tb_watchdog: a zero window clears the storm state");
    t0 = cycle;
    cfg.wd_storm_window = '0;
    idle(4);
    expect_list("storm cleared priority 4", storm_off_seen[4], {t0 + 1});
    check(drain == '0, "no drain while the watchdog is disabled");

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
