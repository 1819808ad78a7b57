// Karnal-TM transaction-level model

typedef struct {
  longint cycle;
  bit     xoff;
} krn_xoff_step_t;

// Cycles in which a copy may wait, and surely waits, for replication
typedef struct {
  longint enter_early;
  longint enter_late;
  longint leave_early;
  longint leave_late;
  bit     sure;
} krn_repl_copy_t;

typedef struct {
  int unsigned id;
  int          index;
  longint      due;
  bit          split;
  bit          in_shared;
  bit          to_shared;
  bit          to_head;
  bit          after_own;
  longint      after_key;
  bit          after_free;
  int          others_low;
  int          others_high;
} krn_charge_lag_t;

class krn_model;
  int unsigned num_ports;
  int unsigned total_cells;
  krn_port_regs_t port_cfg[krn_pkg::MaxCopies];
  krn_glb_cfg_t glb_cfg;
  real speed_gbps[krn_pkg::MaxCopies];
  longint now;

  // expected frames per (egress, ingress, queue) in arrival order
  krn_frame expect_q[krn_pkg::MaxCopies][krn_pkg::MaxCopies][krn_pkg::NumQueues][$];
  krn_frame by_id[int unsigned];
  int copies_left[int unsigned];
  int cell_copies_left[int unsigned][$];

  // copies whose cells count in the model depth although the block may have dropped them
  bit unsure_copy[longint];

  // cells of copies that the block may have kept and the model depth leaves
  // out, per copy and per queue, until the copy is sent or found cut
  int uncharged_cells[longint];
  int queue_uncharged[krn_pkg::MaxCopies][krn_pkg::NumQueues];

  // Frames discarded after their first cell. The block takes their cells off
  // the depth at the cycle that queue_charge.discard_gone gives, and a cut is
  // only known at the next start of frame on the port, so a due cycle below
  // zero waits for it.
  krn_frame discard_wait[$];
  longint discard_due[$];

  // admission state per (ingress, group), cells
  int min_use[krn_pkg::MaxCopies][krn_pkg::NumGroups];
  int shared_use[krn_pkg::MaxCopies][krn_pkg::NumGroups];
  int head_use[krn_pkg::MaxCopies][krn_pkg::NumGroups];
  int head_peak[krn_pkg::MaxCopies][krn_pkg::NumGroups];
  int queue_use[krn_pkg::MaxCopies][krn_pkg::NumQueues];

  // admitted depth of the queue-limit check, from the charged cells of admitted
  // copies not yet released and the recent releases the block may not have applied
  int used_cells;
  bit xoff[krn_pkg::MaxCopies][krn_pkg::NumLossless];
  logic [7:0] leaving[krn_pkg::MaxCopies];
  krn_xoff_step_t xoff_log[krn_pkg::MaxCopies][krn_pkg::NumLossless][$];

  // a group whose cells a watchdog drain may still be releasing can be in
  // either state up to this cycle
  longint xoff_open_until[krn_pkg::MaxCopies][krn_pkg::NumLossless];
  bit drained_copies[longint];
  longint xoff_rise_cycle[krn_pkg::MaxCopies][$];
  bit xoff_rise_first[krn_pkg::MaxCopies][$];
  krn_frame xoff_rise_frame[krn_pkg::MaxCopies][$];
  int xoff_rise_cell[krn_pkg::MaxCopies][$];
  int xoff_rise_group[krn_pkg::MaxCopies][$];
  bit charging_first_cell;
  krn_frame charging_frame;
  int xoff_send_after;
  int decision_slack;
  bit queue_drop_sure;
  bit queue_drop_possible;

  // Cells that admission may not have charged or freed yet, and each lossless
  // group's shared use in admission from the settled charges and every free.
  // A group is in either XOFF state while xoff_either is set.
  krn_charge_lag_t charge_lag[krn_pkg::MaxCopies][krn_pkg::NumGroups][$];
  longint free_lag[krn_pkg::MaxCopies][krn_pkg::NumGroups][$];
  int shared_least[krn_pkg::MaxCopies][krn_pkg::NumGroups];
  int shared_most[krn_pkg::MaxCopies][krn_pkg::NumGroups];
  int charge_after;
  int first_charge_after;
  int free_after;
  longint lag_settled;

  // Charges and frees that the group counts hold and admission's free shared
  // pool does not yet, each with the last cycle in which it may be missing.
  // The pool takes them pool_after cycles after the group counts.
  longint pool_charge_lag[$];
  longint pool_free_lag[$];
  int pool_after;

  // Latest write of each port's last charged cell, with its group and key,
  // and per group the last settled charge and whether it may be in the shared pool
  longint last_write[krn_pkg::MaxCopies];
  int last_write_group[krn_pkg::MaxCopies];
  longint last_write_key[krn_pkg::MaxCopies];
  longint settled_key[krn_pkg::MaxCopies][krn_pkg::NumGroups];
  bit settled_in_pool[krn_pkg::MaxCopies][krn_pkg::NumGroups];
  bit xoff_either[krn_pkg::MaxCopies][krn_pkg::NumLossless];

  // a group that admission has surely put in XOFF, until the XON rule may hold
  bit xoff_sure[krn_pkg::MaxCopies][krn_pkg::NumLossless];

  // Cells that admission may have freed before the model, set each cycle by
  // the caller for a frame read ahead of the wire beside a watchdog drain
  int early_free[krn_pkg::MaxCopies][krn_pkg::NumGroups];

  // PFC frames whose priority changed state from the previous frame, sent
  // while the model held one state for sure or while either was allowed
  int unsigned pfc_turns_sure[krn_pkg::MaxCopies][krn_pkg::NumLossless];
  int unsigned pfc_turns_open[krn_pkg::MaxCopies][krn_pkg::NumLossless];

  // open turns while cells freed ahead of the model held the band open
  int unsigned pfc_turns_early[krn_pkg::MaxCopies][krn_pkg::NumLossless];
  longint early_open_until[krn_pkg::MaxCopies][krn_pkg::NumLossless];

  // descriptors per ingress port, one per copy from admission to its first beat
  int unsigned descs_per_port;
  int unsigned window_frames;
  int unsigned desc_epoch;
  int desc_used[krn_pkg::MaxCopies];
  int desc_soft[krn_pkg::MaxCopies];
  int desc_extra[krn_pkg::MaxCopies];
  int desc_cancel_copies[krn_pkg::MaxCopies];
  longint desc_cancel_cycle[krn_pkg::MaxCopies];
  int desc_cancel_window;
  krn_frame desc_q[krn_pkg::MaxCopies][krn_pkg::MaxCopies][krn_pkg::NumQueues][$];

  // Last change of each counter, as only a recent change makes a decision uncertain
  longint group_change[krn_pkg::MaxCopies][krn_pkg::NumGroups];
  longint queue_change[krn_pkg::MaxCopies][krn_pkg::NumQueues];
  longint queue_fall[krn_pkg::MaxCopies][krn_pkg::NumQueues];
  longint pool_change;
  longint xoff_swept;
  longint recent_window;

  // receive pause per (port, priority), cycles
  longint pause_from[krn_pkg::MaxCopies][krn_pkg::NumPrios];
  real pause_until[krn_pkg::MaxCopies][krn_pkg::NumPrios];
  longint pause_rx_cycle[krn_pkg::MaxCopies][krn_pkg::NumPrios];

  // counts
  int unsigned count_rx[krn_pkg::MaxCopies];
  int unsigned count_bad[krn_pkg::MaxCopies];
  int unsigned count_runt[krn_pkg::MaxCopies];
  int unsigned count_oversize[krn_pkg::MaxCopies];
  int unsigned count_empty[krn_pkg::MaxCopies];
  int unsigned count_ctrl[krn_pkg::MaxCopies];
  int unsigned count_ctrl_drop[krn_pkg::MaxCopies];
  int unsigned count_pfc_rx[krn_pkg::MaxCopies][krn_pkg::NumPrios];
  int unsigned count_pause_rx[krn_pkg::MaxCopies];
  int unsigned count_drop[krn_pkg::MaxCopies][8];
  int unsigned count_drop_maybe[krn_pkg::MaxCopies][8];
  int unsigned count_tx[krn_pkg::MaxCopies];
  int unsigned count_pfc_tx[krn_pkg::MaxCopies];
  int unsigned count_admit[krn_pkg::MaxCopies];
  int unsigned count_cut[krn_pkg::MaxCopies];
  int unsigned count_admit_maybe[krn_pkg::MaxCopies];
  int queue_peak[krn_pkg::MaxCopies][krn_pkg::NumQueues];
  int shared_peak[krn_pkg::MaxCopies][krn_pkg::NumGroups];

  // WRED and ECN decisions
  krn_wred_model wred;
  krn_queue_charge_model queue_charge;
  bit wred_drop_sure;
  bit wred_drop_possible;

  // Replication limit, with the copies of each port's last admitted frames.
  // It is off unless a test turns it on, because it does not follow the
  // replication queue, so between the extremes the rule only leaves a frame
  // uncertain.
  bit repl_rule;
  // frames the replicator of one ingress port can hold
  int unsigned repl_frames;
  int repl_recent[krn_pkg::MaxCopies][$];

  // port-wide XOFF causes, as the model counts them and whether the block may differ
  krn_repl_copy_t repl_wait[krn_pkg::MaxCopies][$];
  longint repl_free_early[krn_pkg::MaxCopies];
  longint repl_free_late[krn_pkg::MaxCopies];
  krn_frame desc_fresh[krn_pkg::MaxCopies][$];
  bit port_cause[krn_pkg::MaxCopies];
  bit port_cause_open[krn_pkg::MaxCopies];
  int desc_count_lag;
  int desc_count_lag_single;
  int repl_enter_lag;
  int repl_after_decision;
  int enqueue_overlap;
  int port_open_margin;

  // A commit that a test has written and the block has not yet put into
  // force. The apply cycle is known once the block has taken the COMMIT
  // write, and until then frames are decided with the set in force, which
  // holds while their latest decision comes before the apply cycle.
  bit commit_tracking;
  krn_port_regs_t staged_cfg[krn_pkg::MaxCopies];
  krn_glb_cfg_t staged_glb;
  longint commit_at;
  longint old_decided_until;

  // The set that the last commit replaced, and its apply cycle
  krn_port_regs_t replaced_cfg[krn_pkg::MaxCopies];
  krn_glb_cfg_t replaced_glb;
  longint applied_at;

  // Cycles from an apply cycle until admission's free shared pool follows the
  // new set, and the set that gives the pool while a decision is checked
  // against the new set in those cycles
  int pool_settle;
  bit pool_from_old;
  krn_port_regs_t pool_cfg[krn_pkg::MaxCopies];
  krn_glb_cfg_t pool_glb;

  // Cells whose write may fall on either side of an apply cycle and that
  // the two sets send to different buckets. The block may hold each of
  // them in the other bucket until its group is empty.
  int bucket_doubt[krn_pkg::MaxCopies][krn_pkg::NumGroups];

  // Cycles from the first beat to the group map read, from the beat that
  // completes the first cell to the decision at that cell, and from the beat
  // that completes the second cell to the decision at that cell. A test can
  // set other values to find the block's own.
  int group_after_first_beat;
  int decision_after_first_cell;
  int decision_after_cell;

  // PFC sent, the priorities last sent in XOFF and the XON owed when sending is disabled
  logic [7:0] last_sent_xoff[krn_pkg::MaxCopies];
  logic [7:0] xon_owed[krn_pkg::MaxCopies];
  logic [7:0] xon_listed[krn_pkg::MaxCopies];

  // copies received whole for each egress port, and copies started there
  longint ended_for[krn_pkg::MaxCopies];
  longint started_for[krn_pkg::MaxCopies];

  function new(int unsigned ports, int unsigned cells, int unsigned banks,
               int unsigned descs = Cfg.descs_per_port, int unsigned window = Cfg.window_frames);
    num_ports = ports;
    total_cells = cells;
    wred = new(ports);
    queue_charge = new(ports);
    wred.timing = queue_charge;
    descs_per_port = descs;
    window_frames = window;
    decision_slack = 4;
    charge_after = 6;
    first_charge_after = 4;
    xoff_send_after = 8;
    free_after = 32;
    pool_after = 4;
    pool_settle = 6;
    recent_window = 64;
    desc_cancel_window = 16;
    desc_count_lag = 12;
    desc_count_lag_single = 13;
    repl_enter_lag = 6;
    repl_after_decision = 3;
    repl_frames = (ports > 4) ? 1024 : 16;
    enqueue_overlap = 5;
    port_open_margin = 16;
    group_after_first_beat = 0;
    decision_after_first_cell = 8;
    decision_after_cell = 7;
    reset();
    for (int p = 0; p < krn_pkg::MaxCopies; p++) begin
      port_cfg[p] = default_port_cfg(p);
      port_cfg[p].live.repl_xoff = 16'(ports);
      port_cfg[p].live.repl_full = 16'(2 * ports);
      speed_gbps[p] = 100.0;
    end
    glb_cfg = '0;
    glb_cfg.global_reserve = 20'(ports * 145 + 10 * banks);
    wred.reload(port_cfg);
  endfunction

  // Register reset values of one port
  static function krn_port_regs_t default_port_cfg(int port);
    krn_port_regs_t cfg = '0;
    for (int r = 0; r < 8; r++) begin
      cfg.live.pcp_prio[r] = 3'(r);
      cfg.live.prio_group[r] = 3'(krn_pkg::LossyGroup);
      cfg.live.tc_mc_queue[r] = 2'(r / 2);
    end
    for (int d = 0; d < 64; d++) cfg.live.dscp_prio[d] = 3'(d >> 3);
    for (int g = 0; g < krn_pkg::NumGroups; g++) begin
      cfg.live.shared_limit[g] = 20'hFFFFF;
      cfg.live.alpha_code[g]   = krn_pkg::AlphaCodeOne;
    end
    for (int q = 0; q < krn_pkg::NumQueues; q++) begin
      cfg.live.queue_limit[q] = 20'hFFFFF;
      cfg.live.quantum[q] = 16'd2048;
      cfg.wred_max[q] = 20'hFFFFF;
      if (q < krn_pkg::McQueueBase) cfg.live.queue_prios[q] = 8'(1 << q);
      else if (q < krn_pkg::CnpQueue)
        cfg.live.queue_prios[q] = 8'(3 << (2 * (q - krn_pkg::McQueueBase)));
    end
    cfg.live.pfc_rx_en = 1'b1;
    cfg.live.pfc_tx_en = 1'b1;
    cfg.live.quanta_inc = 20'd40000;
    cfg.live.pause_time = 16'hFFFF;
    cfg.live.refresh = 16'h7FFF;
    cfg.live.station = 48'h02_00_00_00_00_00 | 48'(port);
    cfg.lfsr_seed = 32'h1D872B41 ^ 32'(port);
    return cfg;
  endfunction

  function void reset();
    foreach (expect_q[e, i, q]) expect_q[e][i][q].delete();
    by_id.delete();
    copies_left.delete();
    cell_copies_left.delete();
    wred.cell_times.delete();
    unsure_copy.delete();
    foreach (min_use[p, g]) begin
      min_use[p][g] = 0;
      shared_use[p][g] = 0;
      head_use[p][g] = 0;
      shared_least[p][g] = 0;
      shared_most[p][g] = 0;
      charge_lag[p][g].delete();
      free_lag[p][g].delete();
      early_free[p][g] = 0;
      settled_key[p][g] = -1;
      settled_in_pool[p][g] = 0;
    end
    lag_settled = -1;
    pool_charge_lag.delete();
    pool_free_lag.delete();
    foreach (last_write[p]) begin
      last_write[p] = -1000000;
      last_write_group[p] = -1;
      last_write_key[p] = -1;
    end
    uncharged_cells.delete();

    // a reset ends a commit that the block has not yet put into force
    commit_at = -1;
    old_decided_until = -1;
    applied_at = -1;
    foreach (bucket_doubt[p, g]) bucket_doubt[p][g] = 0;
    discard_wait.delete();
    discard_due.delete();
    foreach (queue_use[e, q]) begin
      queue_use[e][q] = 0;
      queue_uncharged[e][q] = 0;
      queue_change[e][q] = -1000000;
      queue_fall[e][q] = -1000000;
    end
    foreach (group_change[p, g]) group_change[p][g] = -1000000;
    pool_change = -1000000;
    xoff_swept = -1;
    foreach (xoff[p, g]) begin
      xoff[p][g] = 0;
      xoff_log[p][g].delete();
      xoff_open_until[p][g] = -1;
      xoff_either[p][g] = 0;
      xoff_sure[p][g] = 0;
    end
    drained_copies.delete();
    foreach (leaving[p]) begin
      leaving[p] = '0;
      last_sent_xoff[p] = '0;
      xon_owed[p] = '0;
      xon_listed[p] = '0;
    end

    // frames still open from before the reset give nothing back
    desc_epoch++;
    foreach (desc_used[p]) begin
      desc_used[p] = 0;
      desc_soft[p] = 0;
      desc_extra[p] = 0;
      desc_cancel_copies[p] = 0;
      desc_cancel_cycle[p] = -1000000;
    end
    foreach (desc_q[p, e, q]) desc_q[p][e][q].delete();
    foreach (pause_until[p, r]) begin
      pause_from[p][r]  = 0;
      pause_until[p][r] = 0.0;
    end
    foreach (repl_recent[p]) repl_recent[p].delete();
    foreach (repl_wait[p]) begin
      repl_wait[p].delete();
      desc_fresh[p].delete();
      repl_free_early[p] = 0;
      repl_free_late[p] = 0;
      port_cause[p] = 0;
      port_cause_open[p] = 0;
    end
    used_cells = 0;
    wred.clear();
    wred.reload(port_cfg);
  endfunction

  // Counters clear at reset
  function void clear_counts();
    foreach (count_rx[p]) begin
      count_rx[p] = 0;
      count_bad[p] = 0;
      count_runt[p] = 0;
      count_oversize[p] = 0;
      count_empty[p] = 0;
      count_ctrl[p] = 0;
      count_ctrl_drop[p] = 0;
      count_pause_rx[p] = 0;
      count_tx[p] = 0;
      count_pfc_tx[p] = 0;
      foreach (count_pfc_rx[p][r]) count_pfc_rx[p][r] = 0;
      foreach (count_drop[p][r]) begin
        count_drop[p][r] = 0;
        count_drop_maybe[p][r] = 0;
      end
    end
    foreach (head_peak[p, g]) head_peak[p][g] = 0;
    foreach (shared_peak[p, g]) shared_peak[p][g] = 0;
    foreach (queue_peak[p, q]) queue_peak[p][q] = 0;
    foreach (count_admit[p]) begin
      count_admit[p] = 0;
      count_cut[p] = 0;
      count_admit_maybe[p] = 0;
    end
    foreach (xoff_rise_cycle[p]) begin
      xoff_rise_cycle[p].delete();
      xoff_rise_first[p].delete();
      xoff_rise_frame[p].delete();
      xoff_rise_cell[p].delete();
      xoff_rise_group[p].delete();
    end
    foreach (pause_rx_cycle[p, r]) pause_rx_cycle[p][r] = 0;
    foreach (pfc_turns_sure[p, g]) begin
      pfc_turns_sure[p][g] = 0;
      pfc_turns_open[p][g] = 0;
      pfc_turns_early[p][g] = 0;
      early_open_until[p][g] = -1;
    end
  endfunction

  // Quanta of 512 bit times per core cycle of 3.125 ns
  function real quanta_per_cycle(int port);
    return speed_gbps[port] * 3.125 / 512.0;
  endfunction

  // Register value for quanta_inc, 4.16 fixed point
  function logic [19:0] quanta_inc_value(real gbps);
    return 20'($rtoi(gbps * 3.125 / 512.0 * 65536.0 + 0.5));
  endfunction

  // Classify
  function void classify(krn_frame frame);
    krn_port_regs_t cfg = port_cfg[frame.ingress];
    int unsigned offset = 12;
    int unsigned ethertype = frame.word16(12);
    int pcp = -1;
    int dscp = -1;
    int unsigned l4 = 0;
    bit udp = 0;

    frame.vlan = 0;
    frame.ip   = 0;
    frame.cnp  = 0;
    if (ethertype == 16'h8808) begin
      frame.kind = FrameControl;
      return;
    end

    // walk up to two tags
    for (int t = 0; t < 2; t++) begin
      if (ethertype == 16'h8100 || ethertype == 16'h88A8) begin
        if (pcp < 0) pcp = frame.data[offset+2] >> 5;
        offset += 4;
        ethertype  = frame.word16(offset);
        frame.vlan = 1;
      end
    end

    // find DSCP and the UDP header
    if (ethertype == 16'h0800 && frame.length() >= offset + 22) begin
      int unsigned l3 = offset + 2;
      frame.ip = 1;
      dscp = frame.data[l3+1] >> 2;
      udp = (frame.data[l3+9] == 8'd17);
      l4 = l3 + 4 * (frame.data[l3] & 4'hF);
    end else if (ethertype == 16'h86DD && frame.length() >= offset + 42) begin
      int unsigned l3 = offset + 2;
      frame.ip = 1;
      dscp = ((frame.data[l3] & 4'hF) << 2) | (frame.data[l3+1] >> 6);
      udp = (frame.data[l3+6] == 8'd17);
      l4 = l3 + 40;
    end
    if (udp && frame.length() > l4 + 8 && frame.word16(l4 + 2) == 4791 && frame.data[l4+8] == 8'h81)
      frame.cnp = 1;
    frame.cnp_check_end = -1;
    if (udp) frame.cnp_check_end = (frame.word16(l4 + 2) == 4791) ? l4 + 8 : l4 + 3;

    if (cfg.live.trust_dscp && dscp >= 0) frame.prio = cfg.live.dscp_prio[dscp];
    else if (pcp >= 0) frame.prio = cfg.live.pcp_prio[pcp];
    else frame.prio = cfg.live.default_prio;
    frame.group = cfg.live.prio_group[frame.prio];
    if (frame.group > krn_pkg::LossyGroup) frame.group = krn_pkg::LossyGroup;
    frame.lossless = (frame.group < krn_pkg::NumLossless) && cfg.live.lossless[frame.group];
    frame.multicast = $countones(frame.dest) >= 2;
    frame.copies = $countones(frame.dest);
    if (frame.multicast) begin
      frame.queue = krn_pkg::McQueueBase + cfg.live.tc_mc_queue[frame.tc];
      frame.cnp   = 0;
    end else if (frame.cnp) frame.queue = krn_pkg::CnpQueue;
    else frame.queue = frame.tc;

    if (frame.bad) frame.kind = FrameBad;
    else if (frame.length() > 9212) frame.kind = FrameOversize;
    else if (frame.length() < 60) frame.kind = FrameRunt;
    else if (frame.dest == 0) frame.kind = FrameEmpty;
    else frame.kind = FrameGood;
  endfunction

  // Admission
  function int shared_limit(int port, int group);
    return limit_at(port, group, free_shared_pool());
  endfunction

  function int limit_at(int port, int group, int free_pool);
    krn_port_regs_t cfg = port_cfg[port];
    if (cfg.live.dynamic[group]) begin
      int code = cfg.live.alpha_code[group];
      if (free_pool < 0) free_pool = 0;
      if (code >= 6) return free_pool << (code - 6);
      return free_pool >> (6 - code);
    end
    return cfg.live.shared_limit[group];
  endfunction

  // Buffer less the global reserve, every minimum reserve or its larger use, the headroom of
  // every lossless group and the headroom use of every other group
  function int shared_pool();
    int pool = int'(total_cells) - int'(pool_from_old ? pool_glb.global_reserve : glb_cfg.global_reserve);
    for (int p = 0; p < num_ports; p++) begin
      krn_port_regs_t cfg = pool_from_old ? pool_cfg[p] : port_cfg[p];
      for (int g = 0; g < krn_pkg::NumGroups; g++) begin
        int reserve = int'(cfg.live.min_reserve[g]);
        pool -= (min_use[p][g] > reserve) ? min_use[p][g] : reserve;
      end
      for (int g = 0; g < krn_pkg::NumLossless; g++)
      if (cfg.live.lossless[g]) pool -= int'(cfg.live.headroom[g]);
      else pool -= head_use[p][g];
    end
    return pool;
  endfunction

  // Smaller of the unused shared pool and the free cells above the global
  // reserve, with shift cells more in the shared pool than the model holds
  function int free_shared_pool(int shift = 0);
    int shared_total = shift;
    int by_pool;
    int by_cells;
    foreach (shared_use[p, g]) shared_total += shared_use[p][g];
    by_pool  = shared_pool() - shared_total;
    by_cells = int'(total_cells) - used_cells -
        int'(pool_from_old ? pool_glb.global_reserve : glb_cfg.global_reserve);
    if (by_cells < by_pool) by_pool = by_cells;
    return (by_pool > 0) ? by_pool : 0;
  endfunction

  // Range of the free shared pool that admission can hold now (SHARED_FREE).
  // Charges and frees that admission has not yet seen widen it, also those
  // that its group counts hold and its pool does not yet, and for
  // pool_settle cycles after an apply cycle the pool can still be the one of
  // the replaced set.
  function void free_shared_band(output int low, output int high);
    int charges = 0;
    int frees = 0;
    int shared_low = 0;
    int shared_high = 0;
    settle_lags();
    foreach (charge_lag[p, g]) charges += charge_lag[p][g].size();
    foreach (free_lag[p, g]) frees += free_lag[p][g].size();
    for (int p = 0; p < num_ports; p++)
    for (int g = 0; g < krn_pkg::NumGroups; g++) begin
      int least;
      int most;
      shared_range(p, g, least, most);
      shared_low += least;
      shared_high += most;
    end
    shared_low -= pool_charge_lag.size();
    shared_high += pool_free_lag.size();
    if (shared_low < 0) shared_low = 0;
    pool_band(shared_low, shared_high, charges, frees, low, high);
    if (applied_at >= 0 && now < applied_at + pool_settle) begin
      krn_port_regs_t in_force[krn_pkg::MaxCopies] = port_cfg;
      krn_glb_cfg_t glb_in_force = glb_cfg;
      int old_low;
      int old_high;
      port_cfg = replaced_cfg;
      glb_cfg = replaced_glb;
      pool_band(shared_low, shared_high, charges, frees, old_low, old_high);
      port_cfg = in_force;
      glb_cfg = glb_in_force;
      if (old_low < low) low = old_low;
      if (old_high > high) high = old_high;
    end
  endfunction

  // Free shared pool for a range of shared use and of unseen charges and frees
  function void pool_band(int shared_low, int shared_high, int charges, int frees, output int low,
                          output int high);
    int pool = shared_pool();
    int cells = int'(total_cells) - used_cells - int'(glb_cfg.global_reserve);
    low = pool - shared_high;
    if (cells - frees < low) low = cells - frees;
    high = pool - shared_low;
    if (cells + charges < high) high = cells + charges;
    low = at_least_zero(low);
    high = at_least_zero(high);
  endfunction

  // Decide a frame at its first cell. Returns the drop reason at the model's
  // counts, sets maybe when counts within the uncertain band give another
  // outcome, and sets possible for every outcome in that band. The copies
  // are decided per destination and kept in the frame.
  function krn_drop_e admit(krn_frame frame, output bit maybe, output logic [7:0] possible);
    int s = decision_slack;
    int fewer = -(desc_poppable(frame.ingress) + desc_soft[frame.ingress]);
    int more = desc_unseen(frame.ingress);
    krn_drop_e exact = decide(frame, 0, 0);
    logic [15:0] over_exact = '0;
    logic [15:0] over_maybe = '0;
    logic [15:0] over_sure = '0;
    logic [15:0] wred_sure = wred_removed(frame, 0);
    logic [15:0] wred_maybe = wred_removed(frame, 1);
    possible = '0;
    if (frame.lossless) begin
      possible[DropPfc]  = pfc_full(frame, s);
      possible[DropNone] = !pfc_full(frame, -s);
    end else begin
      bit some_left;
      over_exact = queue_over(frame, 0);
      over_maybe = queue_over(frame, s);
      over_sure = queue_over(frame, -s);
      some_left = (over_sure | wred_sure) != frame.dest;
      possible[DropShared] = shared_full(frame, s);
      possible[DropQueue] = !shared_full(frame, -s) && (over_maybe | wred_maybe) == frame.dest;
      possible[DropDesc] = !shared_full(frame, -s) && some_left && desc_short(frame, more);
      possible[DropRepl] = !shared_full(frame, -s) && some_left && !desc_short(frame, fewer) &&
          repl_may_be_full(frame);
      possible[DropNone] = !shared_full(frame, -s) && some_left && !desc_short(frame, fewer) &&
          !repl_full_sure(frame);
    end
    possible[exact] = 1'b1;
    maybe = $countones(possible) > 1;

    // copies left after the queue limits and WRED
    frame.copy_ports = (exact == DropNone) ? frame.dest & ~over_exact & ~wred_sure : '0;
    frame.expect_ports = frame.dest & ~over_sure & ~wred_sure;
    frame.maybe_ports = frame.dest & (over_maybe | wred_maybe) & ~over_sure & ~wred_sure;

    // DROP_QUEUE counts a frame once, whole or with some copies lost
    queue_drop_possible = (possible[DropQueue] || possible[DropNone]) && over_maybe != 0;
    queue_drop_sure = queue_drop_possible && !possible[DropShared] && !possible[DropDesc] &&
        !possible[DropRepl] &&
        (over_sure != 0 || (!possible[DropNone] && wred_maybe == 0));

    // DROP_WRED likewise, for copies not already removed by a queue limit
    wred_drop_possible = (possible[DropQueue] || possible[DropNone]) &&
        (wred_maybe & ~over_sure) != 0;
    wred_drop_sure = wred_drop_possible && !possible[DropShared] && !possible[DropDesc] &&
        !possible[DropRepl] &&
        (wred_sure & ~over_maybe) != 0;
    return exact;
  endfunction

  // Copies WRED removes for sure, or may remove
  function logic [15:0] wred_removed(krn_frame frame, bit with_maybe);
    logic [15:0] removed = '0;
    if (frame.lossless || !wred.drop_sure.exists(frame.id)) return '0;
    removed = wred.drop_sure[frame.id];
    if (with_maybe) removed |= wred.drop_maybe[frame.id];
    return removed;
  endfunction

  function bit recent(longint cycle);
    return now - cycle <= recent_window;
  endfunction

  function krn_drop_e decide(krn_frame frame, int slack, int desc_shift);
    if (frame.lossless) return pfc_full(frame, slack) ? DropPfc : DropNone;
    if (shared_full(frame, slack)) return DropShared;
    if ((queue_over(frame, slack) | wred_removed(frame, 0)) == frame.dest) return DropQueue;
    if (desc_short(frame, desc_shift)) return DropDesc;
    if (repl_full_sure(frame)) return DropRepl;
    return DropNone;
  endfunction

  // A REPL_FULL of zero is met by an empty replicator
  function bit repl_full_sure(krn_frame frame);
    return repl_rule && frame.multicast && port_cfg[frame.ingress].live.repl_full == 0;
  endfunction

  // At most repl_frames frames wait in the replicator, so the copies of the
  // port's last admitted frames bound its backlog
  function bit repl_may_be_full(krn_frame frame);
    int backlog = 0;
    if (!repl_rule || !frame.multicast) return 0;
    foreach (repl_recent[frame.ingress][i]) backlog += repl_recent[frame.ingress][i];
    return backlog >= int'(port_cfg[frame.ingress].live.repl_full);
  endfunction

  // Record the copies of a frame that may enter the replicator
  function void repl_enter(krn_frame frame, int copies);
    int p = frame.ingress;
    repl_recent[p].push_back(copies);
    while (repl_recent[p].size() > int'(repl_frames)) void'(repl_recent[p].pop_front());
  endfunction

  function int group_slack(int p, int g, int slack);
    if (recent(group_change[p][g]) || (port_cfg[p].live.dynamic[g] && recent(pool_change))) return slack;
    return 0;
  endfunction

  // First cell bound for headroom with the headroom used up
  // XOFF is not part of the rule, because a group held in XOFF below its
  // shared limit takes the frame in the shared pool. A positive slack asks
  // whether some split of the group's cells within the band gives the drop,
  // a negative one whether every split does.
  function bit pfc_full(krn_frame frame, int slack);
    int p = frame.ingress;
    int g = frame.group;
    int fewer = 0;
    int more = 0;
    if (!lossless_group(p, g)) return 0;
    if (slack != 0) split_doubt(p, g, fewer, more);
    for (int shift = -fewer; shift <= more; shift++) begin
      bit full = shared_full(frame, slack, shift) &&
          at_least_zero(head_use[p][g] - shift + group_slack(p, g, slack)) >=
          port_cfg[p].live.headroom[g];
      if (full == (slack >= 0)) return full;
    end
    return slack < 0;
  endfunction

  // A count of the block is never below zero, whatever the band below the model's
  static function int at_least_zero(int count);
    return (count > 0) ? count : 0;
  endfunction

  // Past the minimum reserve and past the shared limit or out of shared pool,
  // with shift cells of the group moved from headroom to the shared pool
  function bit shared_full(krn_frame frame, int slack, int shift = 0);
    int p = frame.ingress;
    int g = frame.group;
    int pool_slack = recent(pool_change) ? slack : 0;
    int group_add = group_slack(p, g, slack);
    int free_pool = free_shared_pool(shift);
    return at_least_zero(min_use[p][g] + group_add) >= port_cfg[p].live.min_reserve[g] &&
        (at_least_zero(shared_use[p][g] + shift + group_add) >= limit_at(p, g, free_pool) ||
         free_pool - pool_slack <= 0);
  endfunction

  // Destinations whose queue is at the egress port's limit
  function logic [15:0] queue_over(krn_frame frame, int slack);
    int q = frame.queue;
    logic [15:0] over = '0;
    for (int e = 0; e < num_ports; e++) begin
      int depth = queue_use[e][q] + (recent(queue_change[e][q]) ? slack : 0);

      // count every copy the block may hold when asking whether a copy may be over
      if (slack > 0) depth += queue_uncharged[e][q];
      over[e] = frame.dest[e] && at_least_zero(depth) >= int'(port_cfg[e].live.queue_limit[q]);

      // a sure drop needs the depth of copies surely admitted and surely counted
      if (frame.dest[e] && slack < 0 && queue_charge.enabled)
        over[e] = at_least_zero(charged_low(e, q) + slack) >= int'(port_cfg[e].live.queue_limit[q]);
    end
    return over;
  endfunction

  // Cells of queue (e, q) that the block counts for sure in the queue-limit
  // check of a frame whose first beat is now. Copies decided with doubt other
  // than at this limit and cells received too late to be counted by then do
  // not count, and a frame that has started on transmit counts nothing.
  //
  // A copy in doubt only at this limit is either cut, so the depth had met
  // the limit at its decision, or admitted, so its cells count. While the
  // depth cannot have fallen since that decision, the frame checked now is
  // over the limit in the first case, and the admitted case gives the bound.
  function int charged_low(int e, int q);
    int depth = 0;
    for (int p = 0; p < num_ports; p++)
      foreach (expect_q[e][p][q][i]) begin
        krn_frame frame = expect_q[e][p][q][i];
        longint ends[$];
        if (!frame.admitted || frame.may_drop) continue;
        if (!wred.cell_times.exists(frame.id)) continue;
        ends = wred.cell_times[frame.id];
        if (frame.maybe_ports[e] && !limit_doubt_only(frame, e, ends)) continue;
        if (!frame.copy_ports[e] && !frame.maybe_ports[e]) continue;
        foreach (ends[c]) begin
          longint early;
          longint late;
          queue_charge.count_window(ends, c, early, late, frame.cells());
          if (late <= now) depth++;
        end
      end
    return depth;
  endfunction

  // The copy to e is in doubt only at its queue limit, its decision came
  // before now, and the queue was paused with no release seen from 64 cycles
  // before its earliest decision. The 64 cycles cover a copy popped before
  // the pause and not yet on the wire.
  function bit limit_doubt_only(krn_frame frame, int e, longint ends[$]);
    int q = frame.queue;
    longint decided_by = queue_charge.latest_decision(ends, frame.cells());
    longint decided_from = frame.rx_start_cycle;
    if (wred.drop_maybe.exists(frame.id) && wred.drop_maybe[frame.id][e]) return 0;
    if (decided_by >= now) return 0;
    if (queue_fall[e][q] >= decided_from - 64) return 0;
    return paused_since(e, q, decided_from - 64);
  endfunction

  // Descriptors
  // The copies do not fit in the free descriptors less DESC_RESERVE, with
  // shift more descriptors in use than the model counts
  function bit desc_short(krn_frame frame, int shift);
    int p = frame.ingress;
    int free_descs = int'(descs_per_port) - desc_used[p] - shift;
    return int'(frame.copies) > free_descs - int'(port_cfg[p].live.desc_reserve);
  endfunction

  function int desc_free(int p);
    return int'(descs_per_port) - desc_used[p];
  endfunction

  // A queue paused without a break since a cycle cannot have been popped since
  function bit paused_since(int e, int q, longint cycle);
    logic [7:0] prios = port_cfg[e].live.queue_prios[q];
    for (int r = 0; r < 8; r++)
    if (prios[r] && pause_from[e][r] <= cycle && now < longint'(pause_until[e][r]) - pause_margin(
            e, r
        ))
      return 1;
    return 0;
  endfunction

  // Copies of port p that the block may have popped, and so freed, ahead of
  // their first beat. Each egress port holds at most window_frames of them.
  function int desc_poppable(int p);
    int total = 0;
    for (int e = 0; e < num_ports; e++) begin
      int copies = 0;
      for (int q = 0; q < krn_pkg::NumQueues; q++)
      if (desc_q[p][e][q].size() != 0 && !paused_since(e, q, desc_q[p][e][q][0].rx_start_cycle))
        copies += desc_q[p][e][q].size();
      total += (copies < int'(window_frames)) ? copies : int'(window_frames);
    end
    return total;
  endfunction

  // Copies the block may hold that the model does not count
  function int desc_unseen(int p);
    if (now - desc_cancel_cycle[p] <= desc_cancel_window)
      return desc_extra[p] + desc_cancel_copies[p];
    return desc_extra[p];
  endfunction

  // Count the copies of a frame from its admission, and the copies the block
  // may hold beside them as extra
  function void desc_take(krn_frame frame, krn_desc_hold_e hold, logic [15:0] ports,
                          logic [15:0] extra_ports = '0);
    int p = frame.ingress;
    frame.desc_hold = hold;
    frame.desc_epoch = desc_epoch;
    frame.desc_ports = '0;
    frame.desc_extra_ports = extra_ports & ~ports;
    for (int e = 0; e < num_ports; e++) if (frame.desc_extra_ports[e]) desc_extra[p]++;
    for (int e = 0; e < num_ports; e++)
    if (ports[e]) begin
      frame.desc_ports[e] = 1'b1;
      if (hold == DescExtra) desc_extra[p]++;
      else begin
        desc_used[p]++;
        if (hold == DescSoft) desc_soft[p]++;
        desc_q[p][e][frame.queue].push_back(frame);
      end
    end
    if (hold != DescExtra && ports != 0) desc_fresh[p].push_back(frame);
  endfunction

  // Give back the descriptor of one copy, once
  function void desc_give(krn_frame frame, int e);
    int p = frame.ingress;
    if (frame.desc_epoch != desc_epoch) return;
    if (frame.desc_extra_ports[e]) begin
      frame.desc_extra_ports[e] = 1'b0;
      desc_extra[p]--;
      return;
    end
    if (!frame.desc_ports[e]) return;
    frame.desc_ports[e] = 1'b0;
    if (frame.desc_hold == DescExtra) begin
      desc_extra[p]--;
      return;
    end
    desc_used[p]--;
    if (frame.desc_hold == DescSoft) desc_soft[p]--;
    foreach (desc_q[p][e][frame.queue][i])
    if (desc_q[p][e][frame.queue][i] == frame) begin
      desc_q[p][e][frame.queue].delete(i);
      break;
    end
  endfunction

  function void desc_give_all(krn_frame frame);
    for (int e = 0; e < num_ports; e++) desc_give(frame, e);
  endfunction

  // A discarded frame's copies come back a few cycles after its end
  function void desc_cancel(krn_frame frame);
    int copies = 0;
    if (frame.desc_epoch == desc_epoch)
      copies = $countones(frame.desc_ports) + $countones(frame.desc_extra_ports);
    desc_give_all(frame);
    if (copies == 0) return;
    if (now - desc_cancel_cycle[frame.ingress] > desc_cancel_window)
      desc_cancel_copies[frame.ingress] = 0;
    desc_cancel_copies[frame.ingress] += copies;
    desc_cancel_cycle[frame.ingress] = now;
  endfunction

  // Charge one cell in the order minimum, shared, headroom, and to the queue of every admitted copy.
  // The buckets follow the settings in force, whatever the class of the frame.
  function void charge_cell(krn_frame frame);
    int p = frame.ingress;
    int g = frame.group;
    int min_before = min_use[p][g];
    int bucket;
    charge_queue_cell(frame);
    group_change[p][g] = now;
    pool_change = now;
    used_cells++;
    bucket = bucket_of(p, g);
    if (write_straddles(frame) && bucket_across(p, g) != bucket) bucket_doubt[p][g]++;
    if (bucket == 0) min_use[p][g]++;
    else if (bucket == 2) begin
      head_use[p][g]++;
      if (head_use[p][g] > head_peak[p][g]) head_peak[p][g] = head_use[p][g];
    end else begin
      shared_use[p][g]++;
      if (shared_use[p][g] > shared_peak[p][g]) shared_peak[p][g] = shared_use[p][g];
    end
    lag_charge(frame, min_use[p][g] == min_before, bucket == 1);
    charging_frame = frame;
    update_xoff_all(p);
    charging_frame = null;
  endfunction

  function bit lossless_group(int p, int g);
    return g < krn_pkg::NumLossless && port_cfg[p].live.lossless[g];
  endfunction

  // Bucket of the next cell of a group (0 minimum, 1 shared, 2 headroom)
  function int bucket_of(int p, int g);
    if (min_use[p][g] < port_cfg[p].live.min_reserve[g]) return 0;
    if (lossless_group(p, g) && (shared_use[p][g] >= shared_limit(p, g) || free_shared_pool() == 0))
      return 2;
    return 1;
  endfunction

  // Bucket of the next cell with the set on the other side of the commit
  function int bucket_across(int p, int g);
    krn_port_regs_t in_force[krn_pkg::MaxCopies] = port_cfg;
    krn_glb_cfg_t glb_in_force = glb_cfg;
    int bucket;
    if (commit_at >= 0) begin
      port_cfg = staged_cfg;
      glb_cfg  = staged_glb;
    end else begin
      port_cfg = replaced_cfg;
      glb_cfg  = replaced_glb;
    end
    bucket = bucket_of(p, g);
    port_cfg = in_force;
    glb_cfg = glb_in_force;
    return bucket;
  endfunction

  // The cell completed now is written between its beat and the cycle before
  // its latest charge, so it may be written on either side of an apply cycle
  // that falls in that span
  function bit write_straddles(krn_frame frame);
    int k = wred.cell_times[frame.id].size() - 1;
    longint last_write = now + charge_after - 1;
    longint after_decision = frame.decide_late + first_charge_after + k - 1;
    if (!commit_tracking) return 0;
    if (after_decision > last_write) last_write = after_decision;
    if (commit_at >= 0) return commit_at <= last_write;
    return applied_at == now;
  endfunction

  // A written cell counts in the depth of each admitted copy's queue. The
  // first cell of a longer frame may wait for the decision at the end of the
  // second, so its step is recorded with the second cell.
  function void charge_queue_cell(krn_frame frame);
    longint ends[$];
    int c;
    count_uncharged_cell(frame);
    if (wred.cell_times.exists(frame.id)) ends = wred.cell_times[frame.id];
    c = ends.size();
    ends.push_back(now);
    wred.cell_times[frame.id] = ends;
    for (int e = 0; e < num_ports; e++)
    if (frame.copy_ports[e]) begin
      queue_change[e][frame.queue] = now;
      queue_use[e][frame.queue]++;
      if (queue_use[e][frame.queue] > queue_peak[e][frame.queue])
        queue_peak[e][frame.queue] = queue_use[e][frame.queue];
    end
    if (c == 1) queue_step(frame, 0, 1);
    queue_step(frame, c, 0);
  endfunction

  // Key of one copy of a frame in the per-copy tables
  function longint copy_key(krn_frame frame, int egress);
    return longint'(frame.id) * krn_pkg::MaxCopies + egress;
  endfunction

  // A received cell of a copy that the block may keep and the model does not charge
  function void count_uncharged_cell(krn_frame frame);
    bit later_fault = frame.kind inside {FrameBad, FrameOversize, FrameRunt};
    if (!later_fault && (!(frame.admitted || frame.may_drop) || frame.kind != FrameGood)) return;
    for (int e = 0; e < num_ports; e++)
    if (frame.expect_ports[e] && !frame.copy_ports[e]) hold_cells(frame, e, 1);
  endfunction

  // Cells of a copy in the upper end of the depth only
  function void hold_cells(krn_frame frame, int e, int cells);
    longint key = copy_key(frame, e);
    if (!uncharged_cells.exists(key)) uncharged_cells[key] = 0;
    uncharged_cells[key] += cells;
    queue_uncharged[e][frame.queue] += cells;
  endfunction

  // Cycle in which the block takes a frame discarded now off the depth
  function longint discard_gone(krn_frame frame);
    return queue_charge.discard_gone(now, frame.rx_cell_cycles);
  endfunction

  // Keep a discarded frame's cells in the upper end of the depth until the
  // block takes them off
  function void hold_discard(krn_frame frame, longint due);
    discard_wait.push_back(frame);
    discard_due.push_back(due);
  endfunction

  // Start the wait of cut frames at the next start of frame on their port,
  // and take off the cells of discards that are due
  function void settle_discards(int ingress, bit frame_started);
    for (int i = discard_wait.size() - 1; i >= 0; i--) begin
      if (frame_started && discard_due[i] < 0 && discard_wait[i].ingress == ingress)
        discard_due[i] = discard_gone(discard_wait[i]);
      if (discard_due[i] >= 0 && now > discard_due[i]) begin
        for (int e = 0; e < num_ports; e++) release_uncharged(e, discard_wait[i], 1);
        discard_wait.delete(i);
        discard_due.delete(i);
      end
    end
  endfunction

  // Take a cell of an uncharged copy off as it leaves, or every cell once the
  // copy is found cut. A cell that leaves is a release like any other, which
  // the block counts a few cycles later.
  function void release_uncharged(int egress, krn_frame frame, bit found_cut);
    longint key = copy_key(frame, egress);
    int q = frame.queue;
    int cells;
    if (!uncharged_cells.exists(key)) return;
    cells = found_cut ? uncharged_cells[key] : 1;
    uncharged_cells[key] -= cells;
    queue_uncharged[egress][q] -= cells;
    if (uncharged_cells[key] == 0) uncharged_cells.delete(key);
    if (!found_cut) begin
      longint early;
      longint late;
      queue_charge.release_window(now, early, late);
      queue_change[egress][q] = now;
      if (queue_fall[egress][q] < late) queue_fall[egress][q] = late;
    end
  endfunction

  // Record a cell's step, or move the last count cycle of the first cell once the second is in
  function void queue_step(krn_frame frame, int c, bit again);
    longint early;
    longint late;
    longint ends[$] = wred.cell_times[frame.id];
    queue_charge.count_window(ends, c, early, late);
    if (c == 0 && frame.cells() > 1 && ends.size() == 1) late = longint'(1) << 60;
    for (int e = 0; e < num_ports; e++)
    if (frame.copy_ports[e]) begin
      bit sure = frame.admitted && !frame.may_drop && !frame.maybe_ports[e] &&
          !(wred.drop_maybe.exists(frame.id) && wred.drop_maybe[frame.id][e]);
      if (again) wred.settle_step(e, frame.queue, frame.id, late);
      else begin
        wred.depth_step(e, frame.queue, 1, now, early, late, frame.id, sure);
        if (!sure) begin
          unsure_copy[copy_key(frame, e)] = 1'b1;
          wred.unsure[e][frame.queue]++;
        end
      end
    end
  endfunction

  // Undo one cell from headroom, the reserve use above the reserve in force, shared, then reserve
  function void release_cell(krn_frame frame);
    int p = frame.ingress;
    int g = frame.group;
    group_change[p][g] = now;
    pool_change = now;
    used_cells--;
    if (head_use[p][g] > 0) head_use[p][g]--;
    else if (min_use[p][g] > int'(port_cfg[p].live.min_reserve[g])) min_use[p][g]--;
    else if (shared_use[p][g] > 0) shared_use[p][g]--;
    else if (min_use[p][g] > 0) min_use[p][g]--;
    if (group_use(p, g) == 0) bucket_doubt[p][g] = 0;
    lag_free(frame);
    update_xoff_all(p);
  endfunction

  function void release_queue_cell(int egress, krn_frame frame, bit sent = 0);
    longint early = now;
    longint late = now;
    if (sent) queue_charge.release_window(now, early, late);
    queue_change[egress][frame.queue] = now;
    queue_fall[egress][frame.queue] = (late > now + 3) ? late : now + 3;
    if (unsure_copy.exists(copy_key(frame, egress)) &&
        wred.unsure[egress][frame.queue] > 0)
      wred.unsure[egress][frame.queue]--;
    if (queue_use[egress][frame.queue] > 0) begin
      queue_use[egress][frame.queue]--;
      wred.depth_step(egress, frame.queue, -1, now, early, late);
    end
  endfunction

  // XOFF at the shared limit or with the free shared pool empty, XON below
  // limit minus hysteresis with no headroom held and the pool not empty
  function void update_xoff(int p);
    int free_pool = free_shared_pool();
    bit pool_empty = free_pool == 0;
    xoff_band(p);
    for (int g = 0; g < krn_pkg::NumLossless; g++) begin
      bit next = xoff_next(p, g, pool_empty);
      if (next != xoff[p][g]) begin
        krn_xoff_step_t step;
        step.cycle = now;
        step.xoff  = next;
        xoff_log[p][g].push_back(step);
        xoff[p][g] = next;
        if (!next) xoff_sure[p][g] = 0;
        if (next) begin
          xoff_rise_cycle[p].push_back(now);
          xoff_rise_first[p].push_back(charging_first_cell);
          xoff_rise_frame[p].push_back(charging_frame);
          xoff_rise_cell[p].push_back((charging_frame == null) ? -1 :
                                      charging_frame.rx_cell_cycles.size() - 1);
          xoff_rise_group[p].push_back(g);
        end
      end
    end
  endfunction

  // XOFF state of a group after one check with the settings in force. The
  // state of the apply cycle still comes from the replaced set, and the next
  // cycle takes the new set as a level.
  function bit xoff_next(int p, int g, bit pool_empty);
    krn_port_regs_t cfg = port_cfg[p];
    int limit = shared_limit(p, g);
    if (now == applied_at) return xoff[p][g];
    if (!cfg.live.lossless[g]) return 0;
    if (shared_use[p][g] >= limit || pool_empty) return 1;
    if (port_cause[p]) return 1;
    if (shared_use[p][g] + head_use[p][g] + cfg.live.hysteresis[g] < limit && head_use[p][g] == 0)
      return 0;
    return xoff[p][g];
  endfunction

  // Group count times
  // Admission counts a cell from its write to its free and checks the counts
  // of the previous cycle, hence the extra cycle. The release path has no
  // stated bound, so a free is given free_after cycles, the testbench's
  // release allowance.
  function longint charge_due(krn_frame frame, longint ends[$], int c);
    int first = (frame.cells() > 1) ? 1 : 0;
    longint due = ends[c] + charge_after + 1;
    longint after_decision;
    if (ends.size() <= first) return longint'(1) << 60;
    after_decision = queue_charge.latest_decision(ends, frame.cells()) + first_charge_after + c + 1;
    return (after_decision > due) ? after_decision : due;
  endfunction

  // Latest first beat on transmit of the PFC frame for an XOFF raised by the
  // charge of cell c, far ahead while the frame's decision cycle is not known.
  // A frame waits for its second cell when its CNP check reads past the first.
  function longint xoff_frame_due(krn_frame frame, int c);
    longint ends[$];
    bit waits;
    longint decision;
    longint charged;
    if (frame == null || c < 0) return longint'(1) << 60;
    ends = frame.rx_cell_cycles;
    waits = !frame.multicast && frame.cnp_check_end >= 64 && frame.cells() > 1;
    if (ends.size() <= c || (waits && ends.size() < 2)) return longint'(1) << 60;
    decision = waits ? ends[1] + decision_after_cell : ends[0] + decision_after_first_cell;
    charged = ends[c] + charge_after;
    if (decision + first_charge_after + c > charged) charged = decision + first_charge_after + c;
    // charged by max(R + 6, t + 4 + k), XOFF check a cycle later, PFC frame within 8 of it
    return charged + 1 + xoff_send_after;
  endfunction

  // Key of one cell of a frame in the charge records
  static function longint cell_key(int unsigned id, int index);
    return longint'(id) * 65536 + index;
  endfunction

  // Earliest write of cell c, from its beat and the earliest decision
  function longint earliest_write(longint ends[$], int c);
    longint by_beat = ends[c] + charge_after - 1;
    longint by_decision = queue_charge.earliest_decision(ends) + first_charge_after - 1 + c;
    return (by_decision > by_beat) ? by_decision : by_beat;
  endfunction

  // Record a charge until its due cycle
  // A cell that the port may write in the cycle after its previous cell of
  // the same group is marked, because the check of its bucket does not yet
  // see that cell in the free shared pool.
  function void lag_charge(krn_frame frame, bit past_min, bit in_shared);
    krn_charge_lag_t item;
    longint ends[$] = wred.cell_times[frame.id];
    int p = frame.ingress;
    int g = frame.group;
    int c = ends.size() - 1;
    longint due = charge_due(frame, ends, c);

    // the first cell's due follows from the second
    if (c == 1) begin
      foreach (charge_lag[p][g][i])
        if (charge_lag[p][g][i].id == frame.id) charge_lag[p][g][i].due = charge_due(frame, ends, 0);
      if (last_write_key[p] == cell_key(frame.id, 0)) last_write[p] = charge_due(frame, ends, 0) - 2;
    end
    item = '{id: frame.id, index: c, due: due, split: lossless_group(p, g) && past_min,
             in_shared: in_shared, to_shared: 0, to_head: 0,
             after_own: last_write_group[p] == g && earliest_write(ends, c) <= last_write[p] + 1,
             after_key: last_write_key[p], after_free: 0, others_low: 1 << 30, others_high: 0};
    charge_lag[p][g].push_back(item);

    // the charge is held from the cycle after the write and seen a cycle later
    last_write[p] = due - 2;
    last_write_group[p] = g;
    last_write_key[p] = cell_key(frame.id, c);
    if (!lossless_group(p, g)) begin
      shared_least[p][g] = shared_use[p][g];
      shared_most[p][g]  = shared_use[p][g];
    end
  endfunction

  // Use past the minimum reserve from settled charges
  function int settled_use(int p, int g);
    int cells = shared_use[p][g] + head_use[p][g];
    foreach (charge_lag[p][g][i]) if (charge_lag[p][g][i].split) cells--;
    return cells;
  endfunction

  // A free takes headroom first, so the shared use becomes at most the use
  // left. An unsettled charge may already be in that use.
  function void lag_free(krn_frame frame);
    int p = frame.ingress;
    int g = frame.group;
    int left = settled_use(p, g);
    int unsettled = shared_use[p][g] + head_use[p][g] - left;
    if (shared_least[p][g] > left) shared_least[p][g] = (left > 0) ? left : 0;
    if (shared_most[p][g] > left + unsettled) shared_most[p][g] = left + unsettled;
    free_lag[p][g].push_back(now + free_after + 1);

    // a frame cut before its second cell
    foreach (charge_lag[p][g][i])
      if (charge_lag[p][g][i].id == frame.id && charge_lag[p][g][i].due > now + 1000000)
        charge_lag[p][g][i].due = now + charge_after + 1;
  endfunction

  // Settle the charges past their due cycle, oldest first. A charge that
  // could take either outcome of the headroom rule moves the shared use by
  // at most one cell and never past the limit that a shared charge needs or
  // below the use that a headroom charge needs.
  //
  // The group's own shared use is exact in the check, but the free shared
  // pool behind a dynamic limit misses the previous cell of the group when
  // the port wrote it in the cycle before and it went to the shared pool. The
  // pool then holds one cell more, which raises the limit that a shared
  // charge needs. A shared cell of the group freed in the cycle before is
  // likewise missing, and the pool one cell short lowers the use at which a
  // cell goes to headroom.
  function void settle_lags();
    if (now == lag_settled) return;
    lag_settled = now;
    pool_charge_lag = pool_charge_lag.find(last) with (last >= now);
    pool_free_lag = pool_free_lag.find(last) with (last >= now);
    foreach (charge_lag[p, g]) begin
      int i = 0;
      while (free_lag[p][g].size() != 0 && free_lag[p][g][0] < now)
        pool_free_lag.push_back(free_lag[p][g].pop_front() + pool_after);
      while (i < charge_lag[p][g].size())
      if (charge_lag[p][g][i].due >= now) i++;
      else begin
        krn_charge_lag_t item = charge_lag[p][g][i];
        bit unseen = item.after_own &&
            (settled_key[p][g] != item.after_key || settled_in_pool[p][g]);
        pool_charge_lag.push_back(item.due + pool_after);
        charge_lag[p][g].delete(i);
        settled_key[p][g] = cell_key(item.id, item.index);
        settled_in_pool[p][g] = item.split && item.to_shared;
        if (!item.split) continue;
        if (!item.to_head) begin
          shared_least[p][g]++;
          shared_most[p][g]++;
        end else if (item.to_shared) begin
          int least = shared_floor(p, g, item.others_low - item.after_free);
          int most = shared_cap(p, g, item.others_high + unseen);
          if (least < shared_least[p][g]) least = shared_least[p][g];
          if (least > shared_least[p][g] + 1) least = shared_least[p][g] + 1;
          shared_least[p][g] = least;
          if (shared_most[p][g] < most) shared_most[p][g]++;
        end
      end
    end
  endfunction

  // Largest shared use left by a shared charge, the free shared pool being
  // others less the group's own shared use
  function int shared_cap(int p, int g, int others);
    int low = 0;
    int high = others - 1;
    if (high < 0 || limit_at(p, g, others) <= 0) return 0;
    while (low < high) begin
      int mid = (low + high + 1) / 2;
      if (mid < limit_at(p, g, others - mid)) low = mid;
      else high = mid - 1;
    end
    return low + 1;
  endfunction

  // Smallest shared use that sends a cell to headroom, likewise
  function int shared_floor(int p, int g, int others);
    int low = 0;
    int high = (others > 0) ? others : 0;
    while (low < high) begin
      int mid = (low + high) / 2;
      if (mid >= limit_at(p, g, others - mid)) high = mid;
      else low = mid + 1;
    end
    return low;
  endfunction

  // Cells by which admission's shared use of a group can fall below or pass
  // the model's own, from the settled charges
  function void split_doubt(int p, int g, output int fewer, output int more);
    int settled_shared = shared_use[p][g];
    settle_lags();
    foreach (charge_lag[p][g][i])
      if (charge_lag[p][g][i].split && charge_lag[p][g][i].in_shared) settled_shared--;
    fewer = at_least_zero(settled_shared - shared_least[p][g]);
    more = at_least_zero(shared_most[p][g] - settled_shared);
  endfunction

  // Shared use that admission can hold now
  function void shared_range(int p, int g, output int least, output int most);
    least = shared_least[p][g];
    most = shared_most[p][g] + free_lag[p][g].size();
    foreach (charge_lag[p][g][i]) if (charge_lag[p][g][i].split) most++;
    if (!(g < krn_pkg::NumLossless && port_cfg[p].live.lossless[g])) begin
      least = shared_use[p][g] - charge_lag[p][g].size();
      most = shared_use[p][g] + free_lag[p][g].size();
    end

    // cells freed ahead of the model leave headroom first
    if (early_free[p][g] > 0 && least > settled_use(p, g) - early_free[p][g])
      least = settled_use(p, g) - early_free[p][g];
    if (least < 0) least = 0;
  endfunction

  // Headroom use that admission can hold once every charge has settled
  function int head_least(int p, int g);
    int least;
    settle_lags();
    least = settled_use(p, g) - early_free[p][g] - shared_most[p][g];
    return (least > 0) ? least : 0;
  endfunction

  function int head_most(int p, int g);
    settle_lags();
    return settled_use(p, g) - shared_least[p][g];
  endfunction

  // Either XOFF state while the counts admission can hold give both outcomes
  // of a rule, and the outcomes of the headroom rule that each pending charge
  // of the port could meet
  function void xoff_band(int p);
    krn_port_regs_t cfg = port_cfg[p];
    int pool_least = shared_pool();
    int pool_most = shared_pool();
    int pool_low;
    int pool_high;
    settle_lags();

    // free shared pool range
    for (int other = 0; other < num_ports; other++)
    for (int g = 0; g < krn_pkg::NumGroups; g++) begin
      int least;
      int most;
      shared_range(other, g, least, most);
      pool_least -= most;
      pool_most -= least;
    end
    pool_low  = (pool_least > 0) ? pool_least : 0;
    pool_high = (pool_most > 0) ? pool_most : 0;

    for (int g = 0; g < krn_pkg::NumLossless; g++) begin
      int charged = charge_lag[p][g].size();
      int freed = free_lag[p][g].size();
      int limit_low = limit_at(p, g, pool_low);
      int limit_high = limit_at(p, g, pool_high);
      int settled = settled_use(p, g) + int'(cfg.live.hysteresis[g]);
      int shared_low;
      int shared_high;
      bit full_may;
      bit full_may_not;
      bit xon_may;
      bit xon_may_not;
      xoff_either[p][g] = 0;
      if (!cfg.live.lossless[g]) begin
        xoff_sure[p][g] = 0;
        continue;
      end

      // both outcomes of the XOFF and XON rules
      shared_range(p, g, shared_low, shared_high);
      full_may = shared_high >= limit_low || pool_low == 0;
      full_may_not = shared_low < limit_high && pool_high > 0;
      xon_may = head_least(p, g) == 0 && settled - early_free[p][g] < limit_high;
      xon_may_not = head_most(p, g) + charged + freed > 0 || settled + charged + freed >= limit_low;

      // Once the use has surely reached the limit, admission holds XOFF until
      // the XON rule may hold. Near the limit the XOFF rule alone then allows
      // no XON, although the use may lie on either side of it.
      if (!full_may_not) xoff_sure[p][g] = 1;
      else if (xon_may) xoff_sure[p][g] = 0;
      xoff_either[p][g] = full_may && full_may_not && !xoff_sure[p][g] ||
          full_may_not && xon_may && xon_may_not;
      if (xoff_either[p][g]) open_xoff(p, g, now + 64);
      if (xoff_either[p][g] && early_free[p][g] > 0) early_open_until[p][g] = now + 64;

      // outcomes of pending charges
      foreach (charge_lag[p][g][i]) begin
        charge_lag[p][g][i].to_shared |= full_may_not;
        charge_lag[p][g][i].to_head |= full_may;
        charge_lag[p][g][i].after_free |= freed != 0 && head_least(p, g) == 0;
        if (pool_least + shared_high < charge_lag[p][g][i].others_low)
          charge_lag[p][g][i].others_low = pool_least + shared_high;
        if (pool_most + shared_low > charge_lag[p][g][i].others_high)
          charge_lag[p][g][i].others_high = pool_most + shared_low;
      end
    end
  endfunction

  // Update the charged port at once and the other ports once a cycle
  // The free shared pool is common to every port, so a cell of one port can
  // empty it or move a dynamic limit and put another port's group into XOFF.
  function void update_xoff_all(int p);
    update_xoff(p);
    if (now == xoff_swept) return;
    xoff_swept = now;
    for (int other = 0; other < num_ports; other++) if (other != p) update_xoff(other);
  endfunction

  // Port-wide causes
  // Headroom of every lossless group of a port, which the free descriptors must cover
  function int lossless_headroom(int p);
    int total = 0;
    for (int g = 0; g < krn_pkg::NumLossless; g++)
    if (port_cfg[p].live.lossless[g]) total += int'(port_cfg[p].live.headroom[g]);
    return total;
  endfunction

  // A copy counts against the descriptors from its frame's admission answer,
  // at the latest desc_count_lag cycles after the beat that completes the
  // frame's second cell (desc_count_lag_single after the first of a one-cell
  // frame)
  function bit desc_counted(krn_frame frame);
    int need = (frame.cells() > 1) ? 2 : 1;
    int lag = (need > 1) ? desc_count_lag : desc_count_lag_single;
    if (frame.desc_epoch != desc_epoch || frame.desc_ports == 0) return 1;
    if (!wred.cell_times.exists(frame.id) || wred.cell_times[frame.id].size() < need) return 0;
    return now > wred.cell_times[frame.id][need-1] + lag;
  endfunction

  // Copies of port p that the block may not count yet
  function int desc_uncounted(int p);
    int copies = 0;
    foreach (desc_fresh[p][i])
    if (!desc_counted(desc_fresh[p][i])) copies += $countones(desc_fresh[p][i].desc_ports);
    return copies;
  endfunction

  // Copies of port p around their enqueue, when the pool and the held count
  // may each show the copy or neither may
  function int enqueue_near(int p);
    int copies = 0;
    foreach (repl_wait[p][i])
    if (now >= repl_wait[p][i].leave_early && now <= repl_wait[p][i].leave_late + enqueue_overlap)
      copies++;
    return copies;
  endfunction

  // Free descriptors less the held copies below the lossless headroom, at the
  // model's count, and open when the block's count may be on the other side.
  // Sets full when the block's pool may have no free entry.
  function void desc_cause(int p, output bit cause, output bit open, output bit full);
    int limit = int'(descs_per_port) - lossless_headroom(p);
    int overlap = enqueue_near(p);
    int most = desc_used[p] + desc_unseen(p) + overlap;
    int fewest;
    cause = desc_used[p] > limit;
    full = most >= int'(descs_per_port);
    open = 0;
    if (most <= limit) return;
    fewest = desc_used[p] - desc_soft[p] - desc_poppable(p) - desc_uncounted(p) - overlap;
    open = fewest <= limit;
  endfunction

  // A frame's copies join the replication queue of its port after its last
  // beat, and no earlier than its last write after the decision, and the
  // queue enqueues one copy per cycle
  function void repl_queue(krn_frame frame);
    int p = frame.ingress;
    longint enter_early = now + 1;
    longint enter_late = now + repl_enter_lag;
    if (wred.cell_times.exists(frame.id) && wred.cell_times[frame.id].size() != 0) begin
      longint written = queue_charge.latest_decision(wred.cell_times[frame.id], frame.cells()) +
          repl_after_decision + frame.cells();
      if (written > enter_late) enter_late = written;
    end
    for (int e = 0; e < num_ports; e++)
    if (frame.expect_ports[e]) begin
      krn_repl_copy_t copy;
      copy.sure = frame.admitted && !frame.may_drop && frame.copy_ports[e] && !frame.maybe_ports[e];
      copy.enter_early = enter_early;
      copy.enter_late = enter_late;
      copy.leave_early = (repl_free_early[p] > enter_early) ? repl_free_early[p] : enter_early;
      copy.leave_late = (repl_free_late[p] > enter_late + 1) ? repl_free_late[p] : enter_late + 1;
      if (copy.sure) repl_free_early[p] = copy.leave_early + 1;
      repl_free_late[p] = copy.leave_late + 1;
      repl_wait[p].push_back(copy);
    end
  endfunction

  // No copy leaves while the descriptor pool may be full
  function void repl_hold(int p);
    longint free_at = now + 1;
    foreach (repl_wait[p][i])
    if (repl_wait[p][i].leave_late >= now) begin
      if (repl_wait[p][i].leave_late < free_at) repl_wait[p][i].leave_late = free_at;
      free_at = repl_wait[p][i].leave_late + 1;
    end
    if (repl_free_late[p] < free_at) repl_free_late[p] = free_at;
  endfunction

  // More than REPL_XOFF copies wait for replication, counted with the
  // earliest entry and enqueue, and open when the block's count may differ
  function void repl_cause(int p, output bit cause, output bit open);
    int limit = int'(port_cfg[p].live.repl_xoff);
    int fewest = 0;
    int nominal = 0;
    int most = 0;
    foreach (repl_wait[p][i]) begin
      krn_repl_copy_t copy = repl_wait[p][i];
      if (copy.sure && now >= copy.enter_late && now < copy.leave_early) fewest++;
      if (copy.sure && now >= copy.enter_early && now < copy.leave_early) nominal++;
      if (now >= copy.enter_early && now <= copy.leave_late) most++;
    end
    cause = nominal > limit;
    open = (fewest > limit) != (most > limit);
  endfunction

  // Follow the port-wide causes every cycle, and hold the lossless groups of
  // a port open while the block may count on the other side of a limit
  function void tick();
    if (commit_at >= 0 && now >= commit_at) apply_commit();
    if (applied_at >= 0 && now == applied_at + 1)
      for (int p = 0; p < num_ports; p++) update_xoff(p);
    settle_discards(-1, 0);
    for (int p = 0; p < num_ports; p++) begin
      bit desc_on;
      bit desc_open;
      bit full;
      bit repl_on;
      bit repl_open;
      bit sure_on;
      bit sure_off;

      // drop copies surely enqueued and frames surely counted
      while (repl_wait[p].size() != 0 && repl_wait[p][0].leave_late + enqueue_overlap < now)
        void'(repl_wait[p].pop_front());
      while (desc_fresh[p].size() != 0 && desc_counted(desc_fresh[p][0]))
        void'(desc_fresh[p].pop_front());
      if (port_cfg[p].live.lossless == 0) begin
        port_cause[p] = 0;
        port_cause_open[p] = 0;
        continue;
      end

      // combine the two causes
      desc_cause(p, desc_on, desc_open, full);
      if (full) repl_hold(p);
      repl_cause(p, repl_on, repl_open);
      sure_on = (desc_on && !desc_open) || (repl_on && !repl_open);
      sure_off = !desc_on && !desc_open && !repl_on && !repl_open;
      port_cause_open[p] = !sure_on && !sure_off;
      if (port_cause_open[p])
        for (int g = 0; g < krn_pkg::NumLossless; g++)
        if (port_cfg[p].live.lossless[g]) open_xoff(p, g, now + port_open_margin);
      if ((desc_on || repl_on) != port_cause[p]) begin
        port_cause[p] = desc_on || repl_on;
        update_xoff(p);
      end
    end
  endfunction

  // XOFF state of a group at a past cycle
  function bit xoff_at(int p, int g, longint cycle);
    bit value = 0;
    foreach (xoff_log[p][g][i])
    if (xoff_log[p][g][i].cycle <= cycle) value = xoff_log[p][g][i].xoff;
    return value;
  endfunction

  // XOFF state of a group at any point of the window ending now
  function bit xoff_seen(int p, int g, bit state, longint window);
    bit value = 0;
    bit seen = 0;
    if (now <= xoff_open_until[p][g] || xoff_either[p][g]) return 1;
    foreach (xoff_log[p][g][i]) begin
      if (xoff_log[p][g][i].cycle <= now - window) value = xoff_log[p][g][i].xoff;
      else if (xoff_log[p][g][i].xoff == state) seen = 1;
    end
    return seen || (value == state);
  endfunction

  // Frames
  // First beat of a data frame accepted on receive
  function krn_drop_e frame_start(krn_frame frame, output bit maybe);
    krn_drop_e reason;
    logic [7:0] possible;
    maybe = 0;
    settle_discards(frame.ingress, 1);
    classify_at_first_beat(frame);
    count_rx[frame.ingress]++;
    frame.copy_ports = '0;
    frame.maybe_ports = '0;
    frame.expect_ports = frame.dest;
    frame.sent_ports = '0;
    frame.desc_extra_ports = '0;
    wred_drop_sure = 0;
    wred_drop_possible = 0;

    // take the frame's draws before admission, which decides WRED drops with them
    wred.settle(port_cfg, queue_use, now);
    wred.frame_start(frame, port_cfg, queue_use, now);

    // a frame found bad, short or oversize later may have been admitted at its first cell
    if (frame.kind inside {FrameBad, FrameRunt, FrameOversize}) begin
      count_admit_maybe[frame.ingress]++;
      desc_take(frame, DescExtra, frame.dest);
    end
    if (frame.kind != FrameGood) return DropNone;
    reason = commit_tracking ? admit_around_commit(frame, maybe, possible) : admit(frame, maybe, possible);

    // count every outcome the band allows
    if (maybe && possible[DropNone]) count_admit_maybe[frame.ingress]++;
    else if (reason == DropNone) count_admit[frame.ingress]++;
    for (int r = 1; r < 8; r++)
    if (possible[r] && r != DropQueue) begin
      if (maybe) count_drop_maybe[frame.ingress][r]++;
      else count_drop[frame.ingress][r]++;
    end
    if (queue_drop_sure) count_drop[frame.ingress][DropQueue]++;
    else if (queue_drop_possible) count_drop_maybe[frame.ingress][DropQueue]++;
    if (wred_drop_sure) count_drop[frame.ingress][DropWred]++;
    else if (wred_drop_possible) count_drop_maybe[frame.ingress][DropWred]++;
    if (wred_drop_possible)
      for (int e = 0; e < num_ports; e++) begin
        if (wred_drop_sure && wred.drop_sure[frame.id][e]) wred.queue_drops_sure[e][frame.queue]++;
        else if (wred.drop_sure[frame.id][e] || wred.drop_maybe[frame.id][e])
          wred.queue_drops_maybe[e][frame.queue]++;
      end

    // hold descriptors for the copies left, and count the copies near their
    // queue limit as extra
    if (reason == DropNone)
      desc_take(frame, maybe ? DescSoft : DescSure, frame.copy_ports, frame.maybe_ports);
    else if (maybe) desc_take(frame, DescExtra, frame.expect_ports);
    if (possible[DropNone]) repl_enter(frame, $countones(frame.expect_ports));
    return reason;
  endfunction

  // Commits
  // Classify with the map in force when the block reads it
  function void classify_at_first_beat(krn_frame frame);
    krn_port_regs_t in_force;
    if (!commit_tracking || commit_at < 0 || now + group_after_first_beat < commit_at) begin
      classify(frame);
      return;
    end
    in_force = port_cfg[frame.ingress];
    port_cfg[frame.ingress] = staged_cfg[frame.ingress];
    classify(frame);
    port_cfg[frame.ingress] = in_force;
  endfunction

  // The block has taken the COMMIT write. Returns an error text when a frame
  // decided with the set in force may be decided in the apply cycle or later.
  function string commit_taken(longint apply_cycle);
    commit_at = apply_cycle;
    if (old_decided_until >= apply_cycle)
      return $sformatf("a frame decided with the settings in force may be decided at cycle %0d, %s",
                       old_decided_until, "after the commit takes effect");
    return "";
  endfunction

  // Every port, GLOBAL_RESERVE and the LFSRs take the staged set in one cycle
  function void apply_commit();
    replaced_cfg = port_cfg;
    replaced_glb = glb_cfg;
    applied_at = now;
    for (int p = 0; p < num_ports; p++) begin
      krn_port_regs_t old_cfg = port_cfg[p];
      port_cfg[p] = staged_cfg[p];
      note_commit(p, old_cfg);
    end
    glb_cfg = staged_glb;
    wred.reload(port_cfg);
    pool_change = now;
    commit_at = -1;
    for (int p = 0; p < num_ports; p++) update_xoff(p);
  endfunction

  // Earliest and latest decision cycle of a frame whose first beat is now.
  // The decision falls decision_after_first_cell cycles after the beat that
  // completes the first cell, or decision_after_cell cycles after the beat
  // that completes the second cell when the CNP check reads past the first,
  // so no earlier than that many cycles after the beat with the last byte of
  // the check. The latest is decision_after_cell cycles after the beat that
  // completes the second cell (decision_after_first_cell after the first of a
  // one-cell frame). Both are predicted for one beat a cycle after the test's
  // hold, and the latest is checked when that beat arrives.
  function void decision_window(krn_frame frame);
    int width = DataBits / 8;
    int first_cell_beat = ((frame.length() < 64) ? int'(frame.length()) : 64) - 1;
    int last_beat = (int'(frame.decision_bytes()) - 1) / width;
    int hold_beat = int'(frame.hold_offset) / width;
    bit held = frame.hold_cycles != 0 && frame.hold_offset != 0;
    int early = 0;
    first_cell_beat /= width;
    early = first_cell_beat + decision_after_first_cell;
    if (held && hold_beat <= first_cell_beat) early += frame.hold_cycles;
    if (!frame.multicast && frame.cnp_check_end >= 64) begin
      int check_beat = frame.cnp_check_end / width;
      int late_check = check_beat + decision_after_cell;
      if (held && hold_beat <= check_beat) late_check += frame.hold_cycles;
      if (late_check > early) early = late_check;
    end
    frame.decide_early = now + early;
    frame.decide_late = now + last_beat +
        ((frame.cells() > 1) ? decision_after_cell : decision_after_first_cell);
    if (held && hold_beat <= last_beat) frame.decide_late += frame.hold_cycles;
  endfunction

  // The beat that completes the cells of the latest decision
  function string decision_beat(krn_frame frame);
    int after = (frame.cells() > 1) ? decision_after_cell : decision_after_first_cell;
    if (!commit_tracking || frame.kind != FrameGood) return "";
    if (now + after > frame.decide_late)
      return $sformatf("%s: decision bound at cycle %0d, predicted %0d (receive held back)",
                       frame.describe(), now + after, frame.decide_late);
    return "";
  endfunction

  // Decide with the set in force at the decision. A frame whose decision can
  // fall on either side of the apply cycle is decided with both sets and is
  // certain only when they agree. Its group and its class are the ones taken
  // at the first beat in both cases.
  function krn_drop_e admit_around_commit(krn_frame frame, output bit maybe,
                                          output logic [7:0] possible);
    krn_drop_e decided_old;
    krn_drop_e decided_new;
    bit maybe_new;
    logic [7:0] possible_new;
    logic [15:0] copy_old;
    logic [15:0] expect_old;
    logic [15:0] maybe_old;
    bit queue_sure_old;
    bit queue_possible_old;
    bit wred_sure_old;
    bit wred_possible_old;
    decision_window(frame);
    if (commit_at < 0 || frame.decide_late < commit_at) begin
      if (frame.decide_late > old_decided_until) old_decided_until = frame.decide_late;
      return admit(frame, maybe, possible);
    end
    if (frame.decide_early >= commit_at + pool_settle) return admit_staged(frame, maybe, possible);

    // Either side of the commit. In the first pool_settle cycles of the new
    // set admission still takes the free shared pool of the old one, so a
    // decision there is taken with both pools.
    if (frame.decide_early < commit_at) decided_old = admit(frame, maybe, possible);
    else decided_old = admit_staged(frame, maybe, possible, 1);
    copy_old = frame.copy_ports;
    expect_old = frame.expect_ports;
    maybe_old = frame.maybe_ports;
    queue_sure_old = queue_drop_sure;
    queue_possible_old = queue_drop_possible;
    wred_sure_old = wred_drop_sure;
    wred_possible_old = wred_drop_possible;
    for (int variant = 0; variant < 2; variant++) begin
      if (variant == 0 && frame.decide_early >= commit_at) continue;
      decided_new = admit_staged(frame, maybe_new, possible_new, variant == 0);
      possible |= possible_new;
      if (decided_old != decided_new || frame.copy_ports != copy_old) maybe = 1;
      maybe |= maybe_new;
      maybe_old |= frame.maybe_ports | (frame.copy_ports ^ copy_old);
      expect_old |= frame.expect_ports;
      queue_sure_old &= queue_drop_sure;
      queue_possible_old |= queue_drop_possible;
      wred_sure_old &= wred_drop_sure;
      wred_possible_old |= wred_drop_possible;
    end
    frame.expect_ports = expect_old;
    frame.maybe_ports = maybe_old & expect_old;
    frame.copy_ports = copy_old;
    queue_drop_sure = queue_sure_old;
    queue_drop_possible = queue_possible_old;
    wred_drop_sure = wred_sure_old;
    wred_drop_possible = wred_possible_old;
    return decided_old;
  endfunction

  // Admission with the staged set, and with the XOFF states that its first
  // check would give at the current counts
  function krn_drop_e admit_staged(krn_frame frame, output bit maybe, output logic [7:0] possible,
                                   input bit old_pool = 0);
    krn_port_regs_t in_force[krn_pkg::MaxCopies] = port_cfg;
    krn_glb_cfg_t glb_in_force = glb_cfg;
    bit xoff_in_force[krn_pkg::MaxCopies][krn_pkg::NumLossless] = xoff;
    krn_drop_e reason;
    pool_from_old = old_pool;
    pool_cfg = port_cfg;
    pool_glb = glb_cfg;
    port_cfg = staged_cfg;
    glb_cfg = staged_glb;
    for (int p = 0; p < num_ports; p++) begin
      bit pool_empty = free_shared_pool() == 0;
      for (int g = 0; g < krn_pkg::NumLossless; g++) xoff[p][g] = xoff_next(p, g, pool_empty);
    end
    reason = admit(frame, maybe, possible);
    port_cfg = in_force;
    glb_cfg = glb_in_force;
    xoff = xoff_in_force;
    pool_from_old = 0;
    return reason;
  endfunction

  // Queue the copies that will leave, at the last beat
  function void frame_end(krn_frame frame);
    bit admitted = frame.admitted;
    case (frame.kind)
      FrameBad: count_bad[frame.ingress]++;
      FrameRunt: count_runt[frame.ingress]++;
      FrameOversize: count_oversize[frame.ingress]++;
      FrameEmpty: count_empty[frame.ingress]++;
      default: ;
    endcase
    if (frame.kind == FrameControl) return;
    if (frame.kind != FrameGood) begin
      desc_cancel(frame);

      // the block may have written cells of this frame and now takes them off
      for (int e = 0; e < num_ports; e++)
      if (frame.dest[e]) queue_fall[e][frame.queue] = discard_gone(frame);
      hold_discard(frame, discard_gone(frame));
      return;
    end

    // a frame taken out of the expectations since its first beat holds nothing
    if (!(admitted || frame.may_drop) || frame.expect_ports == 0) begin
      desc_give_all(frame);
      return;
    end
    by_id[frame.id] = frame;
    repl_queue(frame);
    copies_left[frame.id] = $countones(frame.copy_ports);
    if (admitted)
      for (int c = 0; c < frame.cells(); c++)
      cell_copies_left[frame.id].push_back($countones(frame.copy_ports));
    for (int e = 0; e < num_ports; e++)
    if (frame.expect_ports[e]) begin
      expect_q[e][frame.ingress][frame.queue].push_back(frame);
      ended_for[e]++;

    end
  endfunction

  // A frame left open on receive and ended by the next start-of-frame beat is
  // discarded, and the cells charged so far are released
  function void frame_cut(krn_frame frame, int unsigned bytes);
    count_cut[frame.ingress]++;
    if (frame.admitted && !frame.may_drop) count_admit[frame.ingress]--;
    count_admit_maybe[frame.ingress]++;
    desc_cancel(frame);
    if (frame.kind == FrameGood && frame.admitted) repeat (bytes / 64) release_cell(frame);

    // the cells leave the lower end of the depth now and the upper end after the next start of frame
    if (wred.cell_times.exists(frame.id)) begin
      for (int e = 0; e < num_ports; e++)
      if (frame.copy_ports[e]) begin
        repeat (wred.cell_times[frame.id].size()) release_queue_cell(e, frame);
        hold_cells(frame, e, wred.cell_times[frame.id].size());
      end
      wred.cell_times.delete(frame.id);
    end
    hold_discard(frame, -1);
  endfunction

  // A copy the block did not send although the model counted it is recorded
  // by the caller. This helper takes it out of the queue depth and frees
  // the frame's cells with the last copy, so that a frame skipped on several
  // ports gives its cells back once.
  function void forget_copy(krn_frame frame, int egress);
    desc_give(frame, egress);
    release_uncharged(egress, frame, 1);
    if (!frame.admitted || !frame.copy_ports[egress]) return;
    frame.copy_ports[egress] = 1'b0;
    repeat (frame.cells()) release_queue_cell(egress, frame);
    if (!cell_copies_left.exists(frame.id)) return;
    foreach (cell_copies_left[frame.id][c])
    if (cell_copies_left[frame.id][c] > 0) begin
      cell_copies_left[frame.id][c]--;
      if (cell_copies_left[frame.id][c] == 0) release_cell(frame);
    end
  endfunction

  // Copy drained by the PFC watchdog, which leaves the expectations and has its
  // cells freed as for a sent copy. Returns 0 for a copy drained before.
  function bit drain_copy(krn_frame frame, int egress);
    longint key = copy_key(frame, egress);
    if (drained_copies.exists(key)) return 0;
    drained_copies[key] = 1;
    foreach (expect_q[egress][frame.ingress][frame.queue][i])
    if (expect_q[egress][frame.ingress][frame.queue][i] == frame) begin
      expect_q[egress][frame.ingress][frame.queue].delete(i);
      break;
    end
    frame.expect_ports[egress] = 1'b0;
    forget_copy(frame, egress);
    return 1;
  endfunction

  function bit copy_drained(krn_frame frame, int egress);
    return drained_copies.exists(copy_key(frame, egress));
  endfunction

  // Keep a group's XOFF state open while a drain may still release its cells
  function void open_xoff(int p, int g, longint open_to);
    if (g < krn_pkg::NumLossless && open_to > xoff_open_until[p][g]) xoff_open_until[p][g] = open_to;
  endfunction

  // Every copy of a frame the block dropped
  function void forget(krn_frame frame);
    for (int e = 0; e < num_ports; e++) forget_copy(frame, e);
    desc_give_all(frame);
  endfunction

  // Receive pause
  function real cycles_for(int port, int quanta);
    return quanta / quanta_per_cycle(port);
  endfunction

  // Good MAC control frame received on a port at cycle end_cycle
  function void control_received(krn_frame frame, longint end_cycle);
    int p = frame.ingress;
    krn_port_regs_t cfg = port_cfg[p];
    int unsigned opcode = frame.word16(14);
    bit good_dest = frame.length() >= 60 && !frame.bad &&
      {frame.data[0], frame.data[1], frame.data[2], frame.data[3], frame.data[4], frame.data[5]}
        == 48'h01_80_C2_00_00_01;
    count_ctrl[p]++;
    if (!good_dest) begin
      count_ctrl_drop[p]++;
      return;
    end
    if (opcode == 16'h0101 && frame.data[17] != 0) begin
      logic [7:0] enables = frame.data[17];
      for (int r = 0; r < 8; r++)
      if (enables[r]) begin
        count_pfc_rx[p][r]++;
        if (cfg.live.pfc_rx_en) load_pause(p, r, frame.word16(18 + 2 * r), end_cycle);
      end
    end else if (opcode == 16'h0001 && cfg.live.link_pause) begin
      count_pause_rx[p]++;
      for (int r = 0; r < 8; r++) load_pause(p, r, frame.word16(16), end_cycle);
    end else count_ctrl_drop[p]++;
  endfunction

  function void load_pause(int p, int r, int quanta, longint end_cycle);
    bit active = paused_at(p, r, end_cycle);
    pause_rx_cycle[p][r] = end_cycle;
    if (quanta == 0) begin
      if (pause_until[p][r] > end_cycle) pause_until[p][r] = end_cycle;
      return;
    end
    if (!active) pause_from[p][r] = end_cycle + 12;
    pause_until[p][r] = end_cycle + cycles_for(p, quanta);
  endfunction

  function bit paused_at(int p, int r, longint cycle);
    return cycle >= pause_from[p][r] && cycle < pause_until[p][r];
  endfunction

  // Allowance for the block's fixed-point timer at the end of a pause
  function longint pause_margin(int p, int r);
    return 16 + longint'((pause_until[p][r] - pause_from[p][r]) / 2000.0);
  endfunction

  // A queue is blocked while any priority of its set is paused
  function bit queue_blocked(int e, int q, longint cycle, output int prio);
    logic [7:0] prios = port_cfg[e].live.queue_prios[q];
    for (int r = 0; r < 8; r++)
    if (prios[r] && cycle >= pause_from[e][r] && cycle < longint'(pause_until[e][r]) - pause_margin(
            e, r
        )) begin
      prio = r;
      return 1;
    end
    return 0;
  endfunction

  // Run the remaining quanta of a pause at the new speed
  function void set_speed(int p, real gbps, longint cycle);
    for (int r = 0; r < 8; r++)
    if (pause_until[p][r] > cycle) begin
      real quanta_left = (pause_until[p][r] - cycle) * quanta_per_cycle(p);
      pause_until[p][r] = cycle + quanta_left / (gbps * 3.125 / 512.0);
    end
    speed_gbps[p] = gbps;
  endfunction

  // Transmitted PFC
  function logic [7:0] lossless_prios(int p);
    logic [7:0] prios = '0;
    for (int r = 0; r < 8; r++) begin
      int g = port_cfg[p].live.prio_group[r];
      if (g < krn_pkg::NumLossless && port_cfg[p].live.lossless[g]) prios[r] = 1'b1;
    end
    return prios;
  endfunction

  // Refresh interval in cycles, max(147, min(REFRESH, PAUSE_TIME - 147)) quanta at the port speed
  function real refresh_cycles(int p);
    return real'(refresh_quanta(p)) * 65536.0 / real'(port_cfg[p].live.quanta_inc);
  endfunction

  function int refresh_quanta(int p);
    int quanta = int'(port_cfg[p].live.refresh);
    if (int'(port_cfg[p].live.pause_time) - 147 < quanta) quanta = int'(port_cfg[p].live.pause_time) - 147;
    return (quanta < 147) ? 147 : quanta;
  endfunction

  // Cycles a received pause of a number of quanta lasts at the port's QUANTA_INC
  function longint pause_cycles(int p, int quanta);
    longint scaled = longint'(quanta) * 65536;
    longint inc = longint'(port_cfg[p].live.quanta_inc);
    return (scaled + inc - 1) / inc;
  endfunction

  // Owe one XON for every priority last sent in XOFF when PFC_CTRL bit 1 is cleared
  function void tx_disable(int p);
    port_cfg[p].live.pfc_tx_en = 1'b0;
    xon_owed[p] = (last_sent_xoff[p] != 0) ? lossless_prios(p) | last_sent_xoff[p] : '0;
  endfunction

  // End every running pause of the port when PFC_CTRL bit 0 is cleared
  function void rx_disable(int p, longint cycle);
    port_cfg[p].live.pfc_rx_en = 1'b0;
    for (int r = 0; r < 8; r++) if (pause_until[p][r] > cycle) pause_until[p][r] = cycle;
  endfunction

  // Any lossless group of a port in XOFF throughout the window ending now
  function bit xoff_held(int p, longint window);
    logic [7:0] prios = lossless_prios(p);
    if (!port_cfg[p].live.pfc_tx_en) return 0;
    for (int r = 0; r < 8; r++)
    if (prios[r] && !xoff_seen(p, port_cfg[p].live.prio_group[r], 0, window)) return 1;
    return 0;
  endfunction

  // Priorities that left the lossless groups while their group was in XOFF
  function void note_commit(int p, krn_port_regs_t old_cfg);
    logic [7:0] after = lossless_prios(p);
    for (int r = 0; r < 8; r++) begin
      int g = old_cfg.live.prio_group[r];
      if (g < krn_pkg::NumLossless && old_cfg.live.lossless[g] && !after[r] && xoff[p][g])
        leaving[p][r] = 1'b1;
    end
  endfunction

  // A leaving priority is listed in one PFC frame only
  function void pfc_sent(int p);
    leaving[p] = '0;
  endfunction

  // Check a PFC frame sent by the block on port p, returning an error text
  function string check_pfc_frame(int p, byte unsigned data[$], longint window);
    logic [ 7:0] prios = lossless_prios(p);
    logic [ 7:0] extra;
    logic [47:0] station = port_cfg[p].live.station;
    if (data.size() != 60) return $sformatf("PFC frame of %0d bytes", data.size());
    for (int i = 0; i < 6; i++) begin
      if (data[i] != (48'h01_80_C2_00_00_01 >> (40 - 8 * i) & 8'hFF))
        return "PFC destination address";
      if (data[6+i] != station[40-8*i+:8]) return "PFC source address";
    end
    if ({data[12], data[13]} != 16'h8808) return "PFC EtherType";
    if ({data[14], data[15]} != 16'h0101) return "PFC opcode";

    // with sending disabled only the one XON owed may leave
    if (!port_cfg[p].live.pfc_tx_en) begin
      logic [7:0] owed = xon_owed[p];
      xon_owed[p] = '0;
      xon_listed[p] = owed;
      if (owed == 0) return "PFC frame sent while PFC_CTRL bit 1 is clear";
      if ({data[16], data[17]} != {8'h00, owed})
        return $sformatf("XON on disable with class-enable %h, model %h", {data[16], data[17]}, owed);
      for (int r = 0; r < 8; r++)
      if ({data[18+2*r], data[19+2*r]} != 0)
        return $sformatf("XON on disable with time %0d for priority %0d", {data[18+2*r], data[19+2*r]}, r);
      last_sent_xoff[p] = '0;
      return "";
    end
    extra = leaving[p] & ~prios;
    if ({data[16], data[17]} != {8'h00, prios | extra})
      return $sformatf("class-enable %h, model %h", {data[16], data[17]}, prios | extra);
    for (int r = 0; r < 8; r++) begin
      int unsigned time_value = {data[18+2*r], data[19+2*r]};
      int g = port_cfg[p].live.prio_group[r];
      if (extra[r]) begin
        if (time_value != 0) return $sformatf("time %0d on leaving priority %0d", time_value, r);
      end else if (!prios[r]) begin
        if (time_value != 0) return $sformatf("time %0d on disabled priority %0d", time_value, r);
      end else if (time_value == port_cfg[p].live.pause_time) begin
        if (!xoff_seen(p, g, 1, window))
          return $sformatf("XOFF for priority %0d while group %0d is XON in the model", r, g);
      end else if (time_value == 0) begin
        if (!xoff_seen(p, g, 0, window))
          return $sformatf("XON for priority %0d while group %0d is XOFF in the model", r, g);
      end else return $sformatf("time %0d on priority %0d", time_value, r);
    end
    for (int i = 34; i < 60; i++) if (data[i] != 0) return "PFC padding";
    count_pfc_turns(p, data, window);
    for (int r = 0; r < 8; r++) last_sent_xoff[p][r] = {data[18+2*r], data[19+2*r]} != 0;
    return "";
  endfunction

  // Count each priority whose state differs from the previous PFC frame, as
  // sure when the model's own state took the sent value within the window,
  // and as open when only an uncertain band allowed it
  function void count_pfc_turns(int p, byte unsigned data[$], longint window);
    logic [7:0] prios = lossless_prios(p);
    for (int r = 0; r < 8; r++) begin
      int g = port_cfg[p].live.prio_group[r];
      bit sent = {data[18+2*r], data[19+2*r]} != 0;
      if (!prios[r] || sent == last_sent_xoff[p][r]) continue;
      if (xoff_held_in(p, g, sent, window)) pfc_turns_sure[p][g]++;
      else begin
        pfc_turns_open[p][g]++;
        if (now <= early_open_until[p][g]) pfc_turns_early[p][g]++;
      end
    end
  endfunction

  // The model's own XOFF state took a value in the window ending now
  function bit xoff_held_in(int p, int g, bit state, longint window);
    bit value = 0;
    bit seen = 0;
    foreach (xoff_log[p][g][i]) begin
      if (xoff_log[p][g][i].cycle <= now - window) value = xoff_log[p][g][i].xoff;
      else if (xoff_log[p][g][i].xoff == state) seen = 1;
    end
    return seen || (value == state);
  endfunction

  // Expected times of a PFC frame, -1 where either value is allowed
  function void expected_pfc_times(int p, longint window, output int times[8],
                                   output logic [7:0] enables);
    logic [7:0] prios = lossless_prios(p);
    enables = port_cfg[p].live.pfc_tx_en ? prios | leaving[p] : xon_listed[p];
    for (int r = 0; r < 8; r++) begin
      int g = port_cfg[p].live.prio_group[r];
      if (!prios[r] || !port_cfg[p].live.pfc_tx_en) times[r] = 0;
      else if (xoff_seen(p, g, 1, window) && xoff_seen(p, g, 0, window)) times[r] = -1;
      else times[r] = xoff[p][g] ? int'(port_cfg[p].live.pause_time) : 0;
    end
  endfunction

  function int group_use(int p, int g);
    return min_use[p][g] + shared_use[p][g] + head_use[p][g];
  endfunction
endclass
