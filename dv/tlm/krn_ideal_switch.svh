// Ideal output-queued switch

typedef struct {
  krn_frame frame;
  int       prio;
  int       egress;
} krn_ideal_entry_t;

typedef enum int {
  TxIdle,
  TxData,
  TxPfc
} krn_ideal_tx_e;

typedef struct {
  longint     apply_cycle;
  int         port;
  logic [7:0] enables;
  logic [7:0] xoff;
} krn_ideal_pause_t;

// Every frame is enqueued at its last beat and every egress port sends
// whenever its queue holds a frame. Admission, accounting, PFC and the peers
// follow the settings that the model holds at configure.
class krn_ideal_switch;
  krn_model model;
  int       num_ports;
  int       width;
  real      bytes_per_cycle;
  real      cycles_per_quantum;
  longint   link_delay;
  int       pool;

  // a commit later in the test does not reach these
  krn_port_regs_t port_cfg[krn_pkg::MaxCopies];

  // peers
  krn_ideal_entry_t src_q        [krn_pkg::MaxCopies][$];
  krn_ideal_entry_t rx_entry     [krn_pkg::MaxCopies];
  bit               rx_busy      [krn_pkg::MaxCopies];
  bit               rx_drop      [krn_pkg::MaxCopies];
  int               rx_offset    [krn_pkg::MaxCopies];
  real              rx_credit    [krn_pkg::MaxCopies];
  real              pause_until  [krn_pkg::MaxCopies] [8];
  krn_ideal_pause_t pending_pause[$];

  // accounting
  int               shared_use   [krn_pkg::MaxCopies] [krn_pkg::NumGroups];
  int               head_use     [krn_pkg::MaxCopies] [krn_pkg::NumGroups];
  int               shared_total;
  int               used_cells;
  bit               xoff         [krn_pkg::MaxCopies] [krn_pkg::NumLossless];
  longint           drops;

  // egress
  krn_ideal_entry_t tx_q         [krn_pkg::MaxCopies][$];
  krn_ideal_entry_t tx_entry     [krn_pkg::MaxCopies];
  krn_ideal_tx_e    tx_kind      [krn_pkg::MaxCopies];
  int               tx_offset    [krn_pkg::MaxCopies];
  int               tx_length    [krn_pkg::MaxCopies];
  logic [7:0]       tx_pfc_xoff  [krn_pkg::MaxCopies];
  real              tx_credit    [krn_pkg::MaxCopies];
  bit               pfc_pending  [krn_pkg::MaxCopies];
  longint           pfc_last     [krn_pkg::MaxCopies];
  longint           tx_wire      [krn_pkg::MaxCopies];
  longint           pfc_frames   [krn_pkg::MaxCopies];
  bit               egress_hold;

  function new(krn_model model, int num_ports, int width, real gbps, longint link_delay);
    this.model = model;
    this.num_ports = num_ports;
    this.width = width;
    this.link_delay = link_delay;
    bytes_per_cycle = gbps * 3.125 / 8.0;
    cycles_per_quantum = 512.0 / (gbps * 3.125);
    for (int p = 0; p < krn_pkg::MaxCopies; p++) begin
      rx_busy[p] = 0;
      rx_credit[p] = 0.0;
      tx_kind[p] = TxIdle;
      tx_credit[p] = 0.0;
      pfc_pending[p] = 0;
      pfc_last[p] = 0;
      tx_wire[p] = 0;
      pfc_frames[p] = 0;
      foreach (pause_until[p][r]) pause_until[p][r] = 0.0;
      foreach (shared_use[p][g]) begin
        shared_use[p][g] = 0;
        head_use[p][g] = 0;
      end
      foreach (xoff[p][g]) xoff[p][g] = 0;
    end
    shared_total = 0;
    egress_hold = 0;
    used_cells = 0;
    drops = 0;
  endfunction

  // Take the settings once the model is configured
  function void configure();
    pool = model.shared_pool();
    foreach (port_cfg[p]) port_cfg[p] = model.port_cfg[p];
  endfunction

  function void push(int port, krn_frame frame, int prio);
    krn_ideal_entry_t entry;
    entry.frame = frame;
    entry.prio = prio;
    entry.egress = 0;
    for (int e = 0; e < num_ports; e++) if (frame.dest[e]) entry.egress = e;
    src_q[port].push_back(entry);
  endfunction

  function int backlog(int port);
    return src_q[port].size();
  endfunction

  // Accounting
  function int free_pool();
    int by_pool = pool - shared_total;
    int by_cells = int'(model.total_cells) - used_cells - int'(model.glb_cfg.global_reserve);
    if (by_cells < by_pool) by_pool = by_cells;
    return (by_pool > 0) ? by_pool : 0;
  endfunction

  function int limit(int p, int g, int free_cells);
    krn_port_regs_t cfg = port_cfg[p];
    int code = cfg.live.alpha_code[g];
    if (!cfg.live.dynamic[g]) return cfg.live.shared_limit[g];
    if (code >= 6) return free_cells << (code - 6);
    return free_cells >> (6 - code);
  endfunction

  function int group_of(int p, int prio);
    return port_cfg[p].live.prio_group[prio];
  endfunction

  function bit lossless(int p, int g);
    return g < krn_pkg::NumLossless && port_cfg[p].live.lossless[g];
  endfunction

  function void charge_cell(int p, int g);
    int free_cells = free_pool();
    used_cells++;
    if (lossless(p, g) && (shared_use[p][g] >= limit(p, g, free_cells) || free_cells == 0))
      head_use[p][g]++;
    else begin
      shared_use[p][g]++;
      shared_total++;
    end
  endfunction

  function void free_cell(int p, int g);
    used_cells--;
    if (head_use[p][g] > 0) head_use[p][g]--;
    else if (shared_use[p][g] > 0) begin
      shared_use[p][g]--;
      shared_total--;
    end
  endfunction

  // Decide a frame at its first cell
  function bit admit(int p, int g);
    int free_cells = free_pool();
    if (lossless(p, g))
      return !(xoff[p][g] && head_use[p][g] >= int'(port_cfg[p].live.headroom[g]));
    return !(shared_use[p][g] >= limit(p, g, free_cells) || free_cells == 0);
  endfunction

  function void update_xoff(longint now);
    int free_cells = free_pool();
    for (int p = 0; p < num_ports; p++) begin
      krn_port_regs_t cfg = port_cfg[p];
      int refresh = int'(cfg.live.refresh);
      int interval = int'(cfg.live.pause_time) - 147;
      bit any_xoff = 0;
      for (int g = 0; g < krn_pkg::NumLossless; g++) begin
        int group_limit = limit(p, g, free_cells);
        bit next = xoff[p][g];
        if (!cfg.live.lossless[g]) next = 0;
        else if (shared_use[p][g] >= group_limit || free_cells == 0) next = 1;
        else if (shared_use[p][g] + head_use[p][g] + int'(cfg.live.hysteresis[g]) < group_limit &&
                 head_use[p][g] == 0)
          next = 0;
        if (next != xoff[p][g]) pfc_pending[p] = 1;
        xoff[p][g] = next;
        any_xoff |= next;
      end

      // refresh while a group is in XOFF
      if (refresh < interval) interval = refresh;
      if (interval < 147) interval = 147;
      if (any_xoff && cfg.live.pfc_tx_en && now - pfc_last[p] >= longint'(interval * cycles_per_quantum))
        pfc_pending[p] = 1;
      if (!cfg.live.pfc_tx_en) pfc_pending[p] = 0;
    end
  endfunction

  // Peers
  function bit peer_paused(int p, int prio, longint now);
    return now < pause_until[p][prio];
  endfunction

  function bit next_frame(int p, longint now);
    foreach (src_q[p][i])
    if (!peer_paused(p, src_q[p][i].prio, now)) begin
      rx_entry[p] = src_q[p][i];
      src_q[p].delete(i);
      return 1;
    end
    return 0;
  endfunction

  function void receive(int p, longint now);
    int bytes;
    int g;
    rx_credit[p] += bytes_per_cycle;
    if (rx_credit[p] > width + bytes_per_cycle) rx_credit[p] = width + bytes_per_cycle;
    if (!rx_busy[p] && rx_credit[p] > 0) begin
      rx_busy[p] = next_frame(p, now);
      rx_offset[p] = 0;
    end
    if (!rx_busy[p] || rx_credit[p] <= 0) return;
    g = group_of(p, rx_entry[p].prio);
    if (rx_offset[p] == 0) rx_drop[p] = !admit(p, g);
    bytes = rx_entry[p].frame.length() - rx_offset[p];
    if (bytes > width) bytes = width;
    rx_credit[p] -= bytes;
    rx_offset[p] += bytes;
    if (!rx_drop[p] && (rx_offset[p] % 64 == 0 || rx_offset[p] >= rx_entry[p].frame.length()))
      charge_cell(p, g);
    if (rx_offset[p] < rx_entry[p].frame.length()) return;

    // enqueue at the last beat
    rx_credit[p] -= 24;
    rx_busy[p] = 0;
    if (rx_drop[p]) drops++;
    else tx_q[rx_entry[p].egress].push_back(rx_entry[p]);
  endfunction

  // Egress, with PFC frames sent between data frames
  function void transmit(int e, longint now);
    int bytes;
    tx_credit[e] += bytes_per_cycle;
    if (tx_credit[e] > width + bytes_per_cycle) tx_credit[e] = width + bytes_per_cycle;
    if (tx_kind[e] == TxIdle && tx_credit[e] > 0) begin
      tx_offset[e] = 0;
      if (pfc_pending[e]) begin
        tx_kind[e] = TxPfc;
        tx_length[e] = 60;
        tx_pfc_xoff[e] = '0;
        for (int r = 0; r < 8; r++) begin
          int g = group_of(e, r);
          if (lossless(e, g) && xoff[e][g]) tx_pfc_xoff[e][r] = 1'b1;
        end
        pfc_pending[e] = 0;
        pfc_last[e] = now;
        pfc_frames[e]++;
      end else if (tx_q[e].size() != 0 && !egress_hold) begin
        tx_kind[e] = TxData;
        tx_entry[e] = tx_q[e].pop_front();
        tx_length[e] = tx_entry[e].frame.length();
      end
    end
    if (tx_kind[e] == TxIdle || tx_credit[e] <= 0) return;
    bytes = tx_length[e] - tx_offset[e];
    if (bytes > width) bytes = width;
    tx_credit[e] -= bytes;
    tx_offset[e] += bytes;
    tx_wire[e] += bytes;
    if (tx_kind[e] == TxData && (tx_offset[e] % 64 == 0 || tx_offset[e] >= tx_length[e]))
      free_cell(tx_entry[e].frame.ingress, group_of(tx_entry[e].frame.ingress, tx_entry[e].prio));
    if (tx_offset[e] < tx_length[e]) return;
    tx_credit[e] -= 24;
    tx_wire[e] += 24;

    // the peer applies a PFC frame after the link delay
    if (tx_kind[e] == TxPfc) begin
      krn_ideal_pause_t pause;
      pause.apply_cycle = now + link_delay;
      pause.port = e;
      pause.xoff = tx_pfc_xoff[e];
      pause.enables = '0;
      for (int r = 0; r < 8; r++) pause.enables[r] = lossless(e, group_of(e, r));
      pending_pause.push_back(pause);
    end
    tx_kind[e] = TxIdle;
  endfunction

  // One clock cycle of the whole switch
  function void step(longint now);
    while (pending_pause.size() != 0 && pending_pause[0].apply_cycle <= now) begin
      krn_ideal_pause_t pause = pending_pause.pop_front();
      int unsigned time_quanta = port_cfg[pause.port].live.pause_time;
      for (int r = 0; r < 8; r++)
      if (pause.enables[r])
        pause_until[pause.port][r] = pause.xoff[r] ? now + time_quanta * cycles_per_quantum : 0.0;
    end
    for (int p = 0; p < num_ports; p++) receive(p, now);
    for (int e = 0; e < num_ports; e++) transmit(e, now);
    update_xoff(now);
  endfunction
endclass
