// Top-level tests of lowered settings

class krn_tests_review2;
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
      "headroom_lowered": headroom_lowered();
      default: begin
        krn_tests_headroom next = new(tests);
        next.run();
      end
    endcase
  endtask

  // Charge of one lossless frame by the text, with a static shared limit:
  // cells go to the shared pool up to the limit and then to headroom, and the
  // frame is dropped when its first cell would go to a full headroom
  static function bit rule_admit(int limit, int headroom, int cells, inout int shared,
                                 inout int held);
    if (shared >= limit && held >= headroom) return 0;
    for (int c = 0; c < cells; c++)
    if (shared < limit) shared++;
    else held++;
    return 1;
  endfunction

  // A freed cell leaves headroom first, then the shared pool
  static function void rule_free(int cells, inout int shared, inout int held);
    for (int c = 0; c < cells; c++)
    if (held > 0) held--;
    else shared--;
  endfunction

  // Send lossless frames from port 0 one at a time, each against the rule and the model
  task send_spaced(string phase, int count, int egress, int limit, int headroom, ref int shared,
                   ref int held, ref krn_frame frames[$], ref bit expected[$]);
    int admitted = 0;
    for (int n = 0; n < count; n++) begin
      krn_frame frame = tests.frame_of(0, egress, 3, 256);
      bit admit = rule_admit(limit, headroom, frame.cells(), shared, held);

      // let the previous frame's cells be charged before the next decision
      env.send(0, frame);
      while (frame.rx_end_cycle == 0) env.wait_cycles(1);
      env.wait_cycles(80);
      frames.push_back(frame);
      expected.push_back(admit);
      admitted += admit;
      if (!frame.lossless || frame.group != 0)
        env.error($sformatf("%s: model puts %s outside lossless group 0", phase, frame.describe()));
      if (frame.may_drop)
        env.error($sformatf("%s: model uncertain of %s", phase, frame.describe()));
      else if (frame.admitted != admit)
        env.error($sformatf("%s: model %s %s, the rule %s it (shared %0d, headroom %0d)", phase,
                            frame.admitted ? "admits" : "drops", frame.describe(),
                            admit ? "admits" : "drops", shared, held));
    end
    env.note($sformatf("%s: %0d of %0d frames admitted by the rule, group 0 shared %0d headroom %0d",
                       phase, admitted, count, shared, held));
  endtask

  // SHARED_USE[0], HEADROOM_USE[0] and the XOFF bit of port 0 against the rule and the model
  task check_group(string phase, int shared, int held);
    logic [31:0] shared_read;
    logic [31:0] held_read;
    logic [31:0] state;
    env.read_reg(krn_regs::port_status(0, krn_regs::SharedUse), shared_read);
    env.read_reg(krn_regs::port_status(0, krn_regs::HeadroomUse), held_read);
    env.read_reg(krn_regs::port_status(0, krn_regs::PfcState), state);
    env.note($sformatf("%s: SHARED_USE[0] %0d HEADROOM_USE[0] %0d XOFF %0d, model %0d %0d %0d, rule %0d %0d",
                       phase, shared_read, held_read, state[8], model.shared_use[0][0],
                       model.head_use[0][0], model.xoff[0][0], shared, held));
    if (int'(shared_read) != shared || int'(held_read) != held || state[8] !== 1'b1)
      env.error($sformatf("%s: block shared %0d headroom %0d XOFF %0d, the rule gives %0d %0d in XOFF",
                          phase, shared_read, held_read, state[8], shared, held));
    if (model.shared_use[0][0] != shared || model.head_use[0][0] != held || !model.xoff[0][0])
      env.error($sformatf("%s: model shared %0d headroom %0d XOFF %0d, the rule gives %0d %0d in XOFF",
                          phase, model.shared_use[0][0], model.head_use[0][0], model.xoff[0][0],
                          shared, held));
  endtask

  // HEADROOM lowered by a commit below the headroom use of a group that stays lossless
  //
  // Group 0 of port 0 (priority 3) is lossless with a static shared limit of
  // 40 cells and 600 cells of headroom, and the peer of port 0 ignores PFC.
  // Frames held at paused ports 1 and 2 put 120 cells into headroom, and a
  // commit then lowers HEADROOM[0] to 60. The cells must stay, and lossless
  // frames must be dropped in DROP_PFC until the frees of port 2 bring the
  // use below 60, after which frames are admitted until it reaches 60 again.
  task headroom_lowered();
    int limit = 40;
    int headroom = 600;
    int lowered = 60;
    int shared = 0;
    int held = 0;
    int admitted = 0;
    int dropped = 0;
    int early_drops = 0;
    int late_admits = 0;
    int freed = 0;
    longint waited = 0;
    longint drops_before;
    longint drops_after;
    krn_frame frames[$];
    bit expected[$];
    int first_late;
    tests.start(25.0, 0);
    env.max_cycles = 400000;
    for (int p = 0; p < NumPorts; p++) begin
      model.port_cfg[p].live.prio_group[3] = 3'd0;
      model.port_cfg[p].live.lossless[0] = 1'b1;
      model.port_cfg[p].live.shared_limit[0] = 20'(limit);
      model.port_cfg[p].live.headroom[0] = 20'(headroom);
      model.port_cfg[p].live.hysteresis[0] = 20'd8;
      model.port_cfg[p].live.quanta_inc = model.quanta_inc_value(25.0);
      model.port_cfg[p].live.refresh = 16'h1000;
    end
    env.configure();
    env.rx[0].honour_pfc = 0;
    env.note($sformatf("group 0 of port 0 lossless, shared limit %0d, HEADROOM %0d, peer of port 0 ignores PFC",
                       limit, headroom));

    // hold group 0 at ports 1 and 2, 80 cells at each
    tests.pfc_to_block(1, 8'h08, 16'hFFFF);
    tests.pfc_to_block(2, 8'h08, 16'hFFFF);
    env.wait_cycles(300);
    send_spaced("fill through port 2", 20, 2, limit, headroom, shared, held, frames, expected);
    send_spaced("fill through port 1", 20, 1, limit, headroom, shared, held, frames, expected);
    env.wait_cycles(300);
    check_group("filled", shared, held);
    if (held <= lowered) env.error("the headroom use does not pass the lowered HEADROOM");

    // lower HEADROOM[0] of port 0 while nothing moves
    env.write_reg(krn_regs::port_setting(0, krn_regs::Headroom), lowered);
    env.commit();
    model.port_cfg[0].live.headroom[0] = 20'(lowered);
    env.wait_cycles(100);
    env.note($sformatf("HEADROOM[0] of port 0 lowered to %0d with %0d cells in headroom", lowered,
                       held));
    check_group("HEADROOM lowered", shared, held);

    // frames meet the lowered headroom, which the cells above it keep full
    env.read_counter(0, krn_regs::CntDropPfc, drops_before);
    first_late = frames.size();
    send_spaced("over the lowered headroom", 4, 1, limit, lowered, shared, held, frames, expected);
    for (int i = first_late; i < frames.size(); i++) early_drops += !expected[i];
    env.read_counter(0, krn_regs::CntDropPfc, drops_after);
    env.note($sformatf("DROP_PFC of port 0 rose by %0d, the rule drops %0d frames",
                       drops_after - drops_before, early_drops));
    if (early_drops != 4) env.error("the rule does not drop every frame over the lowered headroom");
    if (drops_after - drops_before != early_drops)
      env.error($sformatf("DROP_PFC of port 0 rose by %0d, expected %0d", drops_after - drops_before,
                          early_drops));
    check_group("frames dropped", shared, held);

    // free the 80 cells held at port 2, which leave headroom first
    for (int i = 0; i < 20; i++) freed += frames[i].cells();
    rule_free(freed, shared, held);
    tests.pfc_to_block(2, 8'h08, 0);
    while (model.queue_use[2][3] != 0 && waited < 50000) begin
      env.wait_cycles(100);
      waited += 100;
    end
    env.wait_cycles(500);
    if (model.queue_use[2][3] != 0) env.error("the frames held at port 2 did not leave");
    check_group("port 2 released", shared, held);
    if (held >= lowered) env.error("the frees did not bring the headroom use below the lowered HEADROOM");

    // frames are admitted to headroom again until it is full, then dropped
    first_late = frames.size();
    send_spaced("below the lowered headroom", 8, 1, limit, lowered, shared, held, frames, expected);
    for (int i = first_late; i < frames.size(); i++) late_admits += expected[i];
    if (late_admits == 0 || late_admits == frames.size() - first_late)
      env.error($sformatf("%0d of %0d frames admitted below the lowered headroom, the rule must admit some and drop some",
                          late_admits, frames.size() - first_late));
    env.wait_cycles(300);
    check_group("headroom full again", shared, held);

    // release group 0 and drain
    tests.pfc_to_block(1, 8'h08, 0);
    tests.finish_traffic(200000);

    // every frame sent or dropped as the rule gives
    foreach (frames[i]) begin
      bit sent = frames[i].sent_ports != 0 || env.scoreboard.unexpected_tag.exists(frames[i].id);
      admitted += expected[i];
      dropped += !expected[i];
      if (sent != expected[i])
        env.error($sformatf("%s %s by the block, the rule %s it", frames[i].describe(),
                            sent ? "sent" : "dropped", expected[i] ? "admits" : "drops"));
    end
    env.expect_counter(0, krn_regs::CntDropPfc, "DROP_PFC", dropped);
    env.expect_counter(0, krn_regs::CntAdmit, "ADMIT", admitted);
    $display("measure: top-%s %0d frames, %0d admitted and %0d dropped, %0d dropped over the lowered headroom, %0d admitted after the frees",
             name, frames.size(), admitted, dropped, early_drops, late_admits);
  endtask
endclass
