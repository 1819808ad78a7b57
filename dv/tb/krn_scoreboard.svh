// Scoreboard

class krn_scoreboard;
  krn_model    model;
  krn_env      env;
  int unsigned num_ports;

  int unsigned matched;
  int unsigned dropped_maybe;
  bit          unexpected_tag        [int unsigned];
  int unsigned pfc_seen              [krn_pkg::MaxCopies];
  int unsigned pfc_xoff_prio         [krn_pkg::MaxCopies] [8];
  int          pfc_file;
  longint      pfc_window;

  // response measurements
  longint      xoff_latency_worst;
  longint      xoff_latency_bound;
  int unsigned xoff_latency_samples;
  longint      first_latency_worst;
  longint      first_latency_bound;
  int unsigned first_latency_samples;
  int unsigned xoff_latency_late;
  int unsigned xoff_latency_unbounded;
  int unsigned xoff_latency_shown;
  longint      stop_latency_worst;
  int unsigned stop_latency_samples;
  longint      last_start            [krn_pkg::MaxCopies];

  // refresh of the PFC frames the block sends
  longint      pfc_start             [krn_pkg::MaxCopies];
  bit          pfc_carried_xoff      [krn_pkg::MaxCopies];
  bit          refresh_late_seen     [krn_pkg::MaxCopies];
  int unsigned refresh_samples;
  longint      refresh_worst;
  longint      pfc_previous_start    [krn_pkg::MaxCopies];

  // PFC frames against the settled XOFF states of the model, when a test asks for it
  bit          pfc_exact;
  longint      pfc_exact_window;
  longint      commit_cycle;
  longint      pfc_end               [krn_pkg::MaxCopies];
  int          settle_state          [krn_pkg::MaxCopies] [krn_pkg::NumLossless];
  longint      settle_start          [krn_pkg::MaxCopies] [krn_pkg::NumLossless];
  bit          settle_checked        [krn_pkg::MaxCopies] [krn_pkg::NumLossless];
  longint      state_moved           [krn_pkg::MaxCopies] [krn_pkg::NumLossless];
  bit          peer_xoff             [krn_pkg::MaxCopies] [krn_pkg::NumLossless];
  int unsigned settled_checks;
  longint      settled_at            [krn_pkg::MaxCopies] [krn_pkg::NumLossless] [2];
  int unsigned pfc_explained;
  longint      pfc_send_bound;
  longint      pfc_behind_data;

  function new(krn_model model, krn_env env, int unsigned ports);
    this.model = model;
    this.env = env;
    num_ports = ports;
    pfc_window = 64;
    xoff_latency_worst = -1;
    first_latency_worst = -1;
    stop_latency_worst = -1;
    refresh_worst = -1;
    foreach (pfc_start[p]) pfc_start[p] = -1;
    foreach (pfc_previous_start[p]) pfc_previous_start[p] = -1;
    pfc_exact_window = 128;
    pfc_send_bound = 32;
    pfc_behind_data = 32;
    commit_cycle = -1000000;
    foreach (settle_state[p, g]) begin
      settle_state[p][g] = -1;
      state_moved[p][g] = -1000000;
      settled_at[p][g][0] = -1;
      settled_at[p][g][1] = -1;
    end
  endfunction

  // Latest cycle by which a refresh must start on a port, or -1 when none is due
  function longint refresh_deadline(int port, longint cycle);
    real interval;
    longint due;
    if (pfc_start[port] < 0 || !pfc_carried_xoff[port]) return -1;
    if (!model.xoff_held(port, cycle - pfc_start[port] + pfc_window)) return -1;
    interval = model.refresh_cycles(port);
    due = pfc_start[port] + longint'(interval);

    // a data frame that started by then holds the refresh back until it ends
    if (env.tx[port].in_frame && env.tx[port].frame != null && env.tx[port].start_cycle <= due + 16)
      return cycle + 1;
    if (env.tx[port].last_data_start <= due + 16 && env.tx[port].last_data_end > due)
      due = env.tx[port].last_data_end;
    return due + 32 + longint'(interval / 1000.0);
  endfunction

  // Check the refresh interval when a PFC frame starts
  function void check_refresh(int port, longint start);
    longint deadline = refresh_deadline(port, start);
    if (deadline >= 0) begin
      longint interval = start - pfc_start[port];
      refresh_samples++;
      if (interval > refresh_worst) refresh_worst = interval;
      if (start > deadline)
        env.error($sformatf(
                  "tx %0d: PFC refresh %0d cycles after the previous one, due within %0.0f",
                  port,
                  interval,
                  model.refresh_cycles(
                      port
                  )
                  ));
    end
    pfc_start[port] = start;
    refresh_late_seen[port] = 0;
  endfunction

  // No PFC frame at all past the refresh deadline
  function void check_refresh_due(int port, longint cycle);
    longint deadline = refresh_deadline(port, cycle);
    if (deadline >= 0 && cycle > deadline && !refresh_late_seen[port]) begin
      refresh_late_seen[port] = 1;
      env.error($sformatf(
                "tx %0d: no PFC refresh %0d cycles after the previous one while XOFF is held",
                port,
                cycle - pfc_start[port]
                ));
    end
  endfunction

  function void open_pfc_file(string path);
    pfc_file = $fopen(path, "w");
    if (pfc_file == 0) $fatal(1, "cannot open %s", path);
  endfunction

  // Identify a data frame from its first beat and check the pause rule and order
  function krn_frame first_beat(int port, byte unsigned beat[$], longint cycle);
    int unsigned id;
    krn_frame frame;
    int prio;
    int position = -1;

    if ({beat[12], beat[13]} == 16'h8808) begin
      check_xoff_latency(port, cycle);
      pfc_previous_start[port] = pfc_start[port];
      check_refresh(port, cycle);
      return null;
    end
    id = krn_frame::tag_of(beat);
    if (id == 0 || !model.by_id.exists(id)) begin
      string text = "";
      unexpected_tag[id] = 1'b1;
      foreach (beat[i]) if (i < 16) text = {text, $sformatf("%02x", beat[i])};
      env.error(
          $sformatf(
          "tx %0d: frame with unknown tag %0d at cycle %0d, first bytes %s", port, id, cycle, text
          ));
      return null;
    end
    frame = model.by_id[id];
    frame.tx_start_cycle = cycle;
    check_settled_sent(port, cycle);

    if (model.queue_blocked(port, frame.queue, cycle, prio))
      env.error($sformatf(
                "tx %0d: %s started at cycle %0d while priority %0d is paused",
                port,
                frame.describe(),
                cycle,
                prio
                ));
    measure_stop(port, frame, cycle);

    // order per (ingress, egress, queue)
    foreach (model.expect_q[port][frame.ingress][frame.queue][i])
    if (model.expect_q[port][frame.ingress][frame.queue][i] == frame) begin
      position = i;
      break;
    end
    if (position < 0) begin
      if (model.copy_drained(frame, port))
        env.error($sformatf("tx %0d: %s sent at cycle %0d although the watchdog drained it",
                            port, frame.describe(), cycle));
      else env.error($sformatf("tx %0d: %s not expected here", port, frame.describe()));
      return frame;
    end
    for (int i = 0; i < position; i++) begin
      krn_frame ahead = model.expect_q[port][frame.ingress][frame.queue][0];
      if (ahead.copy_uncertain(port)) begin
        dropped_maybe++;
        model.forget_copy(ahead, port);
      end else
        env.error($sformatf("tx %0d: %s overtook %s", port, frame.describe(), ahead.describe()));
      void'(model.expect_q[port][frame.ingress][frame.queue].pop_front());
    end
    void'(model.expect_q[port][frame.ingress][frame.queue].pop_front());
    frame.sent_ports[port] = 1'b1;

    // give back the descriptor that the copy's pop freed
    model.desc_give(frame, port);
    return frame;
  endfunction

  // Release a cell after its last copy has been sent
  function void cell_done(int port, krn_frame frame, int cell_index);
    model.release_uncharged(port, frame, 0);
    if (!frame.admitted || !frame.copy_ports[port]) return;
    model.release_queue_cell(port, frame, 1);
    if (!model.cell_copies_left.exists(
            frame.id
        ) || cell_index >= model.cell_copies_left[frame.id].size())
      return;
    if (model.cell_copies_left[frame.id][cell_index] > 0) begin
      model.cell_copies_left[frame.id][cell_index]--;
      if (model.cell_copies_left[frame.id][cell_index] == 0) model.release_cell(frame);
    end
  endfunction

  function void frame_end(int port, krn_frame frame, byte unsigned data[$], longint start,
                          longint cycle);
    if ({data[12], data[13]} == 16'h8808) begin
      block_pfc(port, data, start, cycle);
      return;
    end
    model.count_tx[port]++;
    if (frame == null) return;
    begin
      // the ECN field and IPv4 checksum follow the model's mark of this copy
      string problem = model.wred.check_bytes(frame, port, data, model.port_cfg, model.queue_use,
                                              cycle);
      if (problem == "") problem = krn_wred_model::checksum_problem(frame, data);
      if (problem != "")
        env.error($sformatf(
                  "tx %0d: %s arrived with different bytes (%0d long): %s",
                  port,
                  frame.describe(),
                  data.size(),
                  problem
                  ));
      else matched++;
    end
  endfunction

  // PFC frame sent by the block, its contents against the model and the peer's reaction
  function void block_pfc(int port, byte unsigned data[$], longint start, longint cycle);
    string problem;
    int times[8];
    int unsigned peer_times[8];
    logic [7:0] enables;
    logic [7:0] expected_enables;
    pfc_seen[port]++;
    problem = model.check_pfc_frame(port, data, pfc_window);
    if (problem != "")
      env.error($sformatf("tx %0d: PFC frame at cycle %0d: %s", port, start, problem));
    model.expected_pfc_times(port, pfc_window, times, expected_enables);
    if (pfc_exact) explain_pfc(port, data, start, cycle);
    note_peer_state(port, data);
    model.pfc_sent(port);
    model.count_pfc_tx[port]++;
    if (pfc_file != 0) begin
      $fwrite(pfc_file, "%0d %0d %0d", port, env.tx_pcap[port].records, expected_enables);
      foreach (times[r]) $fwrite(pfc_file, " %0d", times[r]);
      $fwrite(pfc_file, "\n");
    end
    enables = data.size() >= 18 ? data[17] : 8'h00;
    pfc_carried_xoff[port] = 0;
    for (int r = 0; r < 8; r++) begin
      peer_times[r] = data.size() >= 34 ? {data[18+2*r], data[19+2*r]} : 0;
      if (enables[r] && peer_times[r] != 0) begin
        pfc_xoff_prio[port][r]++;
        pfc_carried_xoff[port] = 1;
      end
    end
    env.peer_pfc(port, enables, peer_times, cycle);
  endfunction

  // Follow the XOFF state of every lossless group in the model. Once a state
  // has stood outside any uncertain band for pfc_exact_window cycles and the
  // port is free, the last PFC frame sent must show it, so a missing frame
  // is caught on a quiet port. check_settled_sent does the same on a busy port.
  function void follow_xoff(longint cycle);
    if (!pfc_exact) return;
    for (int p = 0; p < num_ports; p++) begin
      logic [7:0] prios = model.lossless_prios(p);
      for (int g = 0; g < krn_pkg::NumLossless; g++) begin
        int state;
        if (!group_listed(p, g, prios)) continue;
        state = (cycle <= model.xoff_open_until[p][g]) ? 2 : int'(model.xoff[p][g]);
        if (state == 2 || state != settle_state[p][g]) state_moved[p][g] = cycle;
        if (state != settle_state[p][g]) begin
          settle_state[p][g] = state;
          settle_start[p][g] = cycle;
          settle_checked[p][g] = 0;
        end
        if (state == 2 || settle_checked[p][g] || !model.port_cfg[p].live.pfc_tx_en) continue;
        if (cycle - settle_start[p][g] < pfc_exact_window || env.tx[p].in_frame) continue;
        if (cycle - env.tx[p].last_data_end < 40 || cycle - pfc_end[p] < 40) continue;
        settled_shown_check(p, g, cycle);
      end
    end
  endfunction

  // A PFC frame goes out ahead of the next data frame, so a data frame that
  // starts more than pfc_send_bound cycles after a state has settled must
  // find that state in the last PFC frame sent
  function void check_settled_sent(int port, longint cycle);
    logic [7:0] prios;
    if (!pfc_exact || !model.port_cfg[port].live.pfc_tx_en) return;
    prios = model.lossless_prios(port);
    for (int g = 0; g < krn_pkg::NumLossless; g++) begin
      if (!group_listed(port, g, prios) || settle_checked[port][g]) continue;
      if (settle_state[port][g] < 0 || settle_state[port][g] == 2) continue;
      if (cycle <= model.xoff_open_until[port][g]) continue;
      if (cycle - settle_start[port][g] <= pfc_send_bound) continue;
      settled_shown_check(port, g, cycle);
    end
  endfunction

  function void settled_shown_check(int p, int g, longint cycle);
    bit state = settle_state[p][g] == 1;
    settle_checked[p][g] = 1;
    settled_checks++;
    settled_at[p][g][state] = cycle;
    if (peer_xoff[p][g] != state)
      env.error($sformatf(
                "tx %0d: group %0d %s in the model since cycle %0d, at cycle %0d the last PFC frame sent shows %s",
                p,
                g,
                state_name(state),
                settle_start[p][g],
                cycle,
                state_name(peer_xoff[p][g])
                ));
  endfunction

  static function string state_name(bit xoff);
    if (xoff) return "XOFF";
    return "XON";
  endfunction

  function bit group_listed(int p, int g, logic [7:0] prios);
    for (int r = 0; r < 8; r++) if (prios[r] && model.port_cfg[p].live.prio_group[r] == 3'(g)) return 1;
    return 0;
  endfunction

  // A PFC frame needs a reason: a change or an uncertain band of an XOFF state
  // shortly before it, a refresh due after an XOFF, or a commit
  function void explain_pfc(int port, byte unsigned data[$], longint start, longint cycle);
    bit explained = 0;
    pfc_end[port] = cycle;
    if (sent_since(port, start, commit_cycle)) explained = 1;
    for (int g = 0; g < krn_pkg::NumLossless; g++)
    if (sent_since(port, start, state_moved[port][g])) explained = 1;
    if (pfc_carried_xoff[port] && pfc_previous_start[port] >= 0 &&
        start - pfc_previous_start[port] >= longint'(model.refresh_cycles(port)) - 16)
      explained = 1;
    if (explained) pfc_explained++;
    else
      env.error($sformatf(
                "tx %0d: PFC frame at cycle %0d follows no XOFF change, refresh or commit of the model",
                port,
                start
                ));
  endfunction

  // A PFC frame started within pfc_exact_window cycles of a cause, or just
  // after a data frame that had started by then and ended after the cause,
  // because a PFC frame waits for the data frame on the port
  function bit sent_since(int port, longint start, longint cause);
    if (start - cause <= pfc_exact_window) return 1;
    return env.tx[port].last_data_start <= cause + pfc_exact_window &&
        env.tx[port].last_data_end >= cause &&
        start - env.tx[port].last_data_end <= pfc_behind_data;
  endfunction

  // Record the pause state that the peer holds for each group
  function void note_peer_state(int port, byte unsigned data[$]);
    logic [7:0] enables = data.size() >= 18 ? data[17] : 8'h00;
    for (int r = 0; r < 8; r++) begin
      int g = model.port_cfg[port].live.prio_group[r];
      if (g < krn_pkg::NumLossless && enables[r] && data.size() >= 34)
        peer_xoff[port][g] = {data[18+2*r], data[19+2*r]} != 0;
    end
  endfunction

  // Rising XOFF in the model to the first beat of the PFC frame that carries
  // it, against the latest first beat that the charge of its cell allows
  function void check_xoff_latency(int port, longint cycle);
    while (model.xoff_rise_cycle[port].size() != 0) begin
      longint rise = model.xoff_rise_cycle[port].pop_front();
      bit first_cell = model.xoff_rise_first[port].pop_front();
      krn_frame frame = model.xoff_rise_frame[port].pop_front();
      int cell_index = model.xoff_rise_cell[port].pop_front();
      int g = model.xoff_rise_group[port].pop_front();
      longint latency = cycle - rise;
      longint due = model.xoff_frame_due(frame, cell_index);
      if (frame == null) begin
        xoff_latency_unbounded++;
        env.note($sformatf("XOFF on port %0d reached tx after %0d cycles, raised by no charge",
                           port, latency));
        continue;
      end

      // Skip a rise that the previous PFC frame already showed. Every rise still queued came
      // after that frame started, because each PFC frame start takes the rises before it, and a
      // port-wide cause in an uncertain band of the model can put the block into XOFF first.
      if (peer_xoff[port][g]) begin
        xoff_latency_shown++;
        env.note($sformatf(
                 "XOFF of group %0d on port %0d, raised at %0d by cell %0d, was already shown by the PFC frame at %0d",
                 g,
                 port,
                 rise,
                 cell_index,
                 pfc_start[port]
                 ));
        continue;
      end
      env.note($sformatf(
               "XOFF on port %0d reached tx after %0d cycles, caused by cell %0d, bound %0d",
               port,
               latency,
               cell_index,
               due - rise
               ));
      if (cycle > due) xoff_latency_late++;
      if (first_cell) begin
        first_latency_samples++;
        if (latency > first_latency_worst) begin
          first_latency_worst = latency;
          first_latency_bound = due - rise;
        end
      end else begin
        xoff_latency_samples++;
        if (latency > xoff_latency_worst) begin
          xoff_latency_worst = latency;
          xoff_latency_bound = due - rise;
        end
      end
    end
  endfunction

  // Latest start of a frame blocked by a received PFC, from its last beat
  function void measure_stop(int port, krn_frame frame, longint cycle);
    logic [7:0] prios = model.port_cfg[port].live.queue_prios[frame.queue];
    for (int r = 0; r < 8; r++)
    if (prios[r] && model.pause_rx_cycle[port][r] != 0 && model.paused_at(
            port, r, model.pause_rx_cycle[port][r] + 12
        ) && cycle >= model.pause_rx_cycle[port][r] &&
            cycle < model.pause_rx_cycle[port][r] + 64) begin
      longint latency = cycle - model.pause_rx_cycle[port][r];
      stop_latency_samples++;
      if (latency > stop_latency_worst) stop_latency_worst = latency;
    end
  endfunction

  // Every frame that must leave has left
  function void final_check();
    int missing = 0;
    for (int e = 0; e < num_ports; e++)
    for (int i = 0; i < num_ports; i++)
    for (int q = 0; q < krn_pkg::NumQueues; q++)
    foreach (model.expect_q[e][i][q][k]) begin
      if (model.expect_q[e][i][q][k].copy_uncertain(e)) begin
        dropped_maybe++;
        model.forget_copy(model.expect_q[e][i][q][k], e);
      end else begin
        missing++;
        if (missing <= 5)
          env.error($sformatf("tx %0d: %s never left", e, model.expect_q[e][i][q][k].describe()));
      end
    end
    if (missing > 5) env.error($sformatf("%0d frames never left in all", missing));
    if (pfc_file != 0) $fclose(pfc_file);
    pfc_file = 0;
  endfunction
endclass
