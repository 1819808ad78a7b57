// Read engine unit testbench

module tb_read;
  import krn_pkg::*;

  localparam krn_cfg_t Cfg = KrnCfgBuild;
  `include "krn_params.svh"
  `include "krn_types.svh"

  localparam int unsigned Latency = Cfg.bank_read_latency;
  localparam int unsigned GateCells = Cfg.gate_cells;
  localparam int unsigned BeatBytes = DataBits / 8;
  localparam int unsigned TotalCells = NumBanks * Cfg.bank_rows;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned RandomCycles = 30000;
  localparam int unsigned WarmupCycles = 3000;
  localparam int unsigned MeasureCycles = 20000;
  localparam int unsigned MaxPending = 3;

  // Wire bytes per cycle at 320 MHz, in 1/64 byte: 100G is 39.0625 B, 25G is 9.765625 B
  localparam int WireRate64 = (NumPorts > 4) ? 2500 : 625;
  localparam int WireOverhead = 24;
  localparam int CreditCap64 = 64 * (2 * BeatBytes + WireOverhead);

  typedef enum int {
    ModeRandom,
    ModeCapacity,
    ModeLine,
    ModeLatency
  } mode_e;

  class frame_c;
    int unsigned                uid;
    int unsigned                port;
    int unsigned                len;
    int unsigned                cells;
    int unsigned                beats;
    int unsigned                visit;
    int unsigned                arrival;
    int unsigned                needed;
    int unsigned                needed_seen;
    int unsigned                all_seen;
    int                         all_cycle;
    bit                         in_window;
    bit                         skip;
    cell_addr_t                 addr        [];
    logic        [CellBits-1:0] data        [];
    bit                         returned    [];
    bit                         read        [];
    desc_t                      desc;
  endclass

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic         [NumPorts-1:0] frame_valid;
  rd_frame_t    [NumPorts-1:0] frame;
  logic         [NumPorts-1:0] frame_ready;
  logic         [NumPorts-1:0] head_drop;
  logic         [NumPorts-1:0] beat_valid;
  rd_beat_t     [NumPorts-1:0] beat;
  logic         [NumPorts-1:0] beat_ready;
  logic         [NumPorts-1:0] cell_skip;
  rd_stat_t     [NumPorts-1:0] stat;
  logic         [NumBanks-1:0] bank_rd_valid;
  bank_rd_req_t [NumBanks-1:0] bank_rd_req;
  logic         [NumBanks-1:0] bank_rd_rsp_valid;
  bank_rd_rsp_t [NumBanks-1:0] bank_rd_rsp;

  krn_read_engine #(
      .Cfg          (Cfg),
      .cell_addr_t  (cell_addr_t),
      .rd_frame_t   (rd_frame_t),
      .rd_beat_t    (rd_beat_t),
      .rd_stat_t    (rd_stat_t),
      .bank_rd_req_t(bank_rd_req_t),
      .bank_rd_rsp_t(bank_rd_rsp_t)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .frame_valid      (frame_valid),
      .frame            (frame),
      .frame_ready      (frame_ready),
      .head_drop        (head_drop),
      .beat_valid       (beat_valid),
      .beat             (beat),
      .beat_ready       (beat_ready),
      .cell_skip        (cell_skip),
      .stat             (stat),
      .bank_rd_valid    (bank_rd_valid),
      .bank_rd_req      (bank_rd_req),
      .bank_rd_rsp_valid(bank_rd_rsp_valid),
      .bank_rd_rsp      (bank_rd_rsp)
  );

  // Bank model contents and cell ownership
  logic            [CellBits-1:0] bank_data      [int unsigned];
  cell_addr_t                     bank_link      [int unsigned];
  frame_c                         cell_owner     [int unsigned];
  int unsigned                    cell_index     [int unsigned];
  int unsigned                    free_cells     [       $];

  // Bank read pipeline, the last stage drives the responses
  logic                           pipe_valid     [ Latency]     [NumBanks];
  bank_rd_rsp_t                   pipe_rsp       [ Latency]     [NumBanks];
  frame_c                         pipe_owner     [ Latency]     [NumBanks];
  int unsigned                    pipe_index     [ Latency]     [NumBanks];
  int unsigned                    pipe_visit     [ Latency]     [NumBanks];

  // Per-port model state
  frame_c                         pending        [NumPorts]     [       $];
  frame_c                         window         [NumPorts]     [       $];
  int unsigned                    beats_sent     [NumPorts];
  bit                             started        [NumPorts];
  bit                             want           [NumPorts];
  bit                             head_small     [NumPorts];
  bit                             head_known     [NumPorts];
  bit                             head_skip      [NumPorts];
  int unsigned                    head_since     [NumPorts];
  bit                             after_drop     [NumPorts];
  int                             credit         [NumPorts];
  int                             supply         [NumPorts];
  bit                             throttled      [NumPorts];
  bit                             sparse         [NumPorts];
  int unsigned                    frames_done    [NumPorts];
  int unsigned                    cells_done     [NumPorts];
  longint unsigned                wire_bytes     [NumPorts];
  int unsigned                    underruns      [NumPorts];
  int unsigned                    last_progress  [NumPorts];

  // Run control and results
  mode_e                          mode;
  int unsigned                    fixed_len;
  bit                             generating;
  bit                             measuring;
  int unsigned                    cycle;
  int unsigned                    next_uid;
  int unsigned                    drops;
  int unsigned                    skipped_cells;
  int unsigned                    beats_checked;
  int unsigned                    frames_checked;
  int unsigned                    latencies      [       $];
  int                             failures;

  // Gate the head frame the way the egress does, and take every cell of a skipped frame whole
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      logic gate_open;
      cell_skip[port] = head_skip[port];
      gate_open = head_known[port] &&
                  (head_small[port] ? stat[port].head_all :
                                      (stat[port].head_cells >= FrameCellBits'(GateCells)));
      beat_ready[port] = want[port] && !head_drop[port] && (started[port] || gate_open);
    end
  end

  function automatic int unsigned cells_of_len(input int unsigned len);
    return (len + Cfg.cell_bytes - 1) / Cfg.cell_bytes;
  endfunction

  function automatic int unsigned addr_key(input cell_addr_t addr);
    return int'(addr);
  endfunction

  function automatic logic [CellBits-1:0] random_cell();
    logic [CellBits-1:0] value;
    for (int word = 0; word < CellBits / 32; word++) begin
      value[32*word+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic cell_addr_t random_addr();
    cell_addr_t addr;
    addr.bank = BankBits'($urandom_range(0, NumBanks - 1));
    addr.row  = RowBits'($urandom_range(0, Cfg.bank_rows - 1));
    return addr;
  endfunction

  function automatic void fail(input string text);
    failures++;
    $display("ERROR cycle %0d: %s", cycle, text);
    if (failures > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // Pick a stream length for the current mode
  function automatic int unsigned pick_len();
    int unsigned roll;
    if (mode != ModeRandom) begin
      return fixed_len;
    end
    roll = $urandom_range(0, 99);
    if (roll < 25) begin
      return 60;
    end else if (roll < 50) begin
      return $urandom_range(61, 65);
    end else if (roll < 56) begin
      return MaxStreamBytes;
    end else if (roll < 90) begin
      return $urandom_range(60, 1600);
    end
    return $urandom_range(60, MaxStreamBytes);
  endfunction

  // Build a frame in random cells, chained by next-but-one links
  function automatic frame_c make_frame(input int unsigned port, input int unsigned len);
    frame_c      item;
    int unsigned cells;
    cells = cells_of_len(len);
    if (free_cells.size() < cells) begin
      return null;
    end
    item          = new();
    item.uid      = next_uid++;
    item.port     = port;
    item.len      = len;
    item.cells    = cells;
    item.beats    = (len + BeatBytes - 1) / BeatBytes;
    item.skip     = (mode == ModeRandom) && ($urandom_range(0, 3) == 0);
    item.addr     = new[cells];
    item.data     = new[cells];
    item.returned = new[cells];
    item.read     = new[cells];
    for (int cell_number = 0; cell_number < cells; cell_number++) begin
      int unsigned pick;
      pick = $urandom_range(0, free_cells.size() - 1);
      item.addr[cell_number] = cell_addr_t'(free_cells[pick]);
      free_cells[pick] = free_cells[free_cells.size()-1];
      void'(free_cells.pop_back());
      item.data[cell_number] = random_cell();
      bank_data[addr_key(item.addr[cell_number])] = item.data[cell_number];
      cell_owner[addr_key(item.addr[cell_number])] = item;
      cell_index[addr_key(item.addr[cell_number])] = cell_number;
    end

    // The last two links are never written, so leave noise there
    for (int cell_number = 0; cell_number < cells; cell_number++) begin
      bank_link[addr_key(item.addr[cell_number])] = (cell_number + 2 < cells) ?
          item.addr[cell_number+2] : random_addr();
    end

    item.desc       = desc_t'($bits(desc_t)'({$urandom, $urandom, $urandom}));
    item.desc.cell0 = item.addr[0];
    item.desc.cell1 = (cells > 1) ? item.addr[1] : random_addr();
    item.desc.len   = LenBits'(len);
    return item;
  endfunction

  // Hand the cells of a finished frame back to the pool
  function automatic void free_frame(input frame_c item);
    for (int cell_number = 0; cell_number < item.cells; cell_number++) begin
      cell_owner.delete(addr_key(item.addr[cell_number]));
      cell_index.delete(addr_key(item.addr[cell_number]));
      bank_data.delete(addr_key(item.addr[cell_number]));
      bank_link.delete(addr_key(item.addr[cell_number]));
      free_cells.push_back(addr_key(item.addr[cell_number]));
    end
  endfunction

  // Start a new visit of a frame in the window
  function automatic void enter_window(input frame_c item);
    item.visit++;
    item.in_window   = 1'b1;
    item.arrival     = cycle;
    item.needed      = (item.cells > GateCells) ? GateCells : item.cells;
    item.needed_seen = 0;
    item.all_seen    = 0;
    item.all_cycle   = -1;
    for (int cell_number = 0; cell_number < item.cells; cell_number++) begin
      item.returned[cell_number] = 1'b0;
      item.read[cell_number]     = 1'b0;
    end
  endfunction

  // Offer frames rarely on sparse ports, so their window often runs empty
  function automatic bit offer_now(input int unsigned port);
    return sparse[port] ? ($urandom_range(0, 19) == 0) : ($urandom_range(0, 9) < 8);
  endfunction

  // Drop a head that has not started, most often on sparse ports just after it arrives
  function automatic bit drop_now(input int unsigned port);
    if (window[port].size() == 0 || started[port]) begin
      return 1'b0;
    end
    if (sparse[port] && cycle - window[port][0].arrival < 2) begin
      return $urandom_range(0, 2) == 0;
    end
    return $urandom_range(0, 149) == 0;
  endfunction

  // Check a bank read against the frames in the window
  function automatic void check_read(input int unsigned bank);
    cell_addr_t  addr;
    frame_c      item;
    int unsigned index;
    addr.bank = BankBits'(bank);
    addr.row  = bank_rd_req[bank].row;
    if (!cell_owner.exists(addr_key(addr))) begin
      fail($sformatf("read of free cell bank %0d row %0d", bank, addr.row));
      pipe_owner[0][bank] = null;
      pipe_rsp[0][bank]   = '0;
      return;
    end
    item  = cell_owner[addr_key(addr)];
    index = cell_index[addr_key(addr)];
    if (!item.in_window) begin
      fail($sformatf("read of frame %0d cell %0d outside the window", item.uid, index));
    end else if (item.read[index]) begin
      fail($sformatf("second read of frame %0d cell %0d", item.uid, index));
    end
    item.read[index]    = 1'b1;
    pipe_owner[0][bank] = item;
    pipe_index[0][bank] = index;
    pipe_visit[0][bank] = item.visit;
    pipe_rsp[0][bank]   = '{data: bank_data[addr_key(addr)], link: bank_link[addr_key(addr)]};
  endfunction

  // Note a returned cell, for the stat checks and the latency figures
  function automatic void note_return(input int unsigned bank);
    frame_c      item;
    int unsigned index;
    item  = pipe_owner[Latency-1][bank];
    index = pipe_index[Latency-1][bank];
    if (item == null || pipe_visit[Latency-1][bank] != item.visit || !item.in_window) begin
      return;
    end
    item.returned[index] = 1'b1;
    item.all_seen++;
    if (item.all_seen == item.cells) begin
      item.all_cycle = int'(cycle);
    end
    if (index < item.needed) begin
      item.needed_seen++;
      if (item.needed_seen == item.needed && measuring) begin
        latencies.push_back(cycle + 2 - item.arrival);
      end
    end
  endfunction

  // Check the head frame report
  function automatic void check_stat(input int unsigned port);
    frame_c      item;
    int unsigned first;
    int unsigned run;
    int unsigned remaining;
    int          due;
    if (window[port].size() == 0) begin
      if (stat[port].head_valid) begin
        fail($sformatf("port %0d reports a head frame with an empty window", port));
      end
      return;
    end
    item      = window[port][0];
    first     = beats_sent[port] / BeatsPerCell;
    remaining = item.cells - first;
    run       = 0;
    while (first + run < item.cells && item.returned[first+run]) begin
      run++;
    end
    if (!stat[port].head_valid) begin
      fail($sformatf("port %0d hides its head frame", port));
    end
    if (int'(stat[port].head_cells) > run || int'(stat[port].head_cells) > remaining) begin
      fail($sformatf(
           "port %0d head_cells %0d with %0d returned of %0d",
           port,
           stat[port].head_cells,
           run,
           remaining
           ));
    end
    if (stat[port].head_all && run != remaining) begin
      fail($sformatf("port %0d head_all with %0d of %0d returned", port, run, remaining));
    end

    // Expect head_all two cycles after the last cell of a head returns
    if (item.all_cycle >= 0) begin
      due = item.all_cycle + 2;
      if (due < int'(head_since[port]) + int'(after_drop[port])) begin
        due = int'(head_since[port]) + int'(after_drop[port]);
      end
      if (int'(cycle) >= due && !stat[port].head_all) begin
        fail($sformatf("port %0d head frame %0d fully buffered but head_all low", port, item.uid));
      end
    end
  endfunction

  // Check one accepted beat against the frame model
  function automatic void check_beat(input int unsigned port);
    frame_c                     item;
    int unsigned                index;
    int unsigned                cell_number;
    int unsigned                part;
    int unsigned                bytes;
    logic        [KeepBits-1:0] keep;
    logic        [DataBits-1:0] data;
    logic                       last;
    logic                       cell_end;
    if (window[port].size() == 0) begin
      fail($sformatf("port %0d beat with no frame in the window", port));
      return;
    end
    item        = window[port][0];
    index       = beats_sent[port];
    cell_number = index / BeatsPerCell;
    part        = index % BeatsPerCell;
    last        = (index == item.beats - 1);
    bytes       = last ? item.len - index * BeatBytes : BeatBytes;
    cell_end    = last || (part == BeatsPerCell - 1);
    // check a skipped cell by its address alone
    if (item.skip) begin
      last = (cell_number == item.cells - 1);
      if (part != 0 || !beat[port].cell_end || beat[port].last != last ||
          beat[port].cell_addr != item.addr[cell_number]) begin
        fail($sformatf(
             "port %0d frame %0d skipped cell %0d: last %0d cell_end %0d addr %h, expected %0d 1 %h",
             port,
             item.uid,
             cell_number,
             beat[port].last,
             beat[port].cell_end,
             beat[port].cell_addr,
             last,
             item.addr[cell_number]
             ));
      end
      beats_checked++;
      skipped_cells++;
      beats_sent[port] += BeatsPerCell;
      started[port]       = 1'b1;
      last_progress[port] = cycle;
      if (last) begin
        frames_checked++;
        item.in_window = 1'b0;
        void'(window[port].pop_front());
        free_frame(item);
        beats_sent[port] = 0;
        started[port]    = 1'b0;
        head_since[port] = cycle + 1;
        after_drop[port] = 1'b0;
      end
      return;
    end
    data = item.data[cell_number][part*DataBits+:DataBits];
    for (int byte_idx = 0; byte_idx < KeepBits; byte_idx++) begin
      keep[byte_idx] = (byte_idx < bytes);
    end
    if (beat[port].keep != keep || beat[port].last != last || beat[port].cell_end != cell_end ||
        beat[port].cell_addr != item.addr[cell_number]) begin
      fail($sformatf(
           "port %0d frame %0d beat %0d: keep %h last %0d cell_end %0d addr %h, expected %h %0d %0d %h",
           port,
           item.uid,
           index,
           beat[port].keep,
           beat[port].last,
           beat[port].cell_end,
           beat[port].cell_addr,
           keep,
           last,
           cell_end,
           item.addr[cell_number]
           ));
    end
    for (int byte_idx = 0; byte_idx < KeepBits; byte_idx++) begin
      if (keep[byte_idx] && beat[port].data[8*byte_idx+:8] != data[8*byte_idx+:8]) begin
        fail($sformatf(
             "port %0d frame %0d beat %0d byte %0d: %h, expected %h",
             port,
             item.uid,
             index,
             byte_idx,
             beat[port].data[8*byte_idx+:8],
             data[8*byte_idx+:8]
             ));
        break;
      end
    end
    beats_checked++;
    beats_sent[port]++;
    started[port]       = 1'b1;
    last_progress[port] = cycle;
    credit[port] -= 64 * int'(bytes);
    wire_bytes[port] += measuring ? bytes + (last ? WireOverhead : 0) : 0;
    if (last) begin
      credit[port] -= 64 * WireOverhead;
      if (measuring) begin
        frames_done[port]++;
        cells_done[port] += item.cells;
      end
      frames_checked++;
      item.in_window = 1'b0;
      void'(window[port].pop_front());
      free_frame(item);
      beats_sent[port] = 0;
      started[port]    = 1'b0;
      head_since[port] = cycle + 1;
      after_drop[port] = 1'b0;
    end
  endfunction

  // Model every clock edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      frame_valid       <= '0;
      frame             <= '0;
      head_drop         <= '0;
      bank_rd_rsp_valid <= '0;
      bank_rd_rsp       <= '0;
      for (int port = 0; port < NumPorts; port++) begin
        want[port]       <= 1'b0;
        head_known[port] <= 1'b0;
        head_skip[port]  <= 1'b0;
        head_small[port] <= 1'b0;
      end
    end else begin

      // Head reports, responses visible in this cycle, then new reads
      for (int port = 0; port < NumPorts; port++) begin
        check_stat(port);
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (pipe_valid[Latency-1][bank]) begin
          note_return(bank);
        end
      end
      for (int stage = Latency - 1; stage > 0; stage--) begin
        pipe_valid[stage] = pipe_valid[stage-1];
        pipe_rsp[stage]   = pipe_rsp[stage-1];
        pipe_owner[stage] = pipe_owner[stage-1];
        pipe_index[stage] = pipe_index[stage-1];
        pipe_visit[stage] = pipe_visit[stage-1];
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        pipe_valid[0][bank] = bank_rd_valid[bank];
        pipe_owner[0][bank] = null;
        if (bank_rd_valid[bank]) begin
          check_read(bank);
        end
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        bank_rd_rsp_valid[bank] <= pipe_valid[Latency-1][bank];
        bank_rd_rsp[bank]       <= pipe_rsp[Latency-1][bank];
      end

      for (int port = 0; port < NumPorts; port++) begin
        // Underruns of a started frame
        if (started[port] && want[port] && !beat_valid[port]) begin
          underruns[port] += measuring ? 1 : 0;
        end

        // Beats, drops and frame entries
        if (beat_valid[port] && beat_ready[port]) begin
          check_beat(port);
        end
        if (head_drop[port]) begin
          frame_c item;
          item = window[port].pop_front();
          item.in_window = 1'b0;
          pending[port].push_back(item);
          head_since[port] = cycle + 1;
          after_drop[port] = 1'b1;
          drops++;
        end
        if (frame_valid[port] && frame_ready[port]) begin
          frame_c item;
          item = pending[port].pop_front();
          supply[port] -= 64 * (int'(item.len) + WireOverhead);
          enter_window(item);
          last_progress[port] = cycle;
          window[port].push_back(item);
          if (window[port].size() == 1) begin
            head_since[port] = cycle + 1;
          end
        end

        // Keep a few frames waiting
        while (generating && pending[port].size() < MaxPending) begin
          frame_c item;
          item = make_frame(port, pick_len());
          if (item == null) begin
            break;
          end
          if (pending[port].size() == 0 && window[port].size() == 0) begin
            last_progress[port] = cycle;
          end
          pending[port].push_back(item);
        end

        // Drive the next cycle
        supply[port] = supply[port] + WireRate64;
        if (supply[port] > 2 * 64 * (int'(fixed_len) + WireOverhead)) begin
          supply[port] = 2 * 64 * (int'(fixed_len) + WireOverhead);
        end
        case (mode)
          ModeRandom: frame_valid[port] <= (pending[port].size() != 0) && offer_now(port);
          ModeLatency: frame_valid[port] <= (pending[port].size() != 0) && (supply[port] > 0);
          default: frame_valid[port] <= (pending[port].size() != 0);
        endcase
        if (pending[port].size() != 0) begin
          frame[port] <= '{desc: pending[port][0].desc};
        end
        head_known[port] <= (window[port].size() != 0);
        head_skip[port]  <= (window[port].size() != 0) && window[port][0].skip;
        head_small[port] <= (window[port].size() != 0) && (window[port][0].cells <= GateCells);
        head_drop[port]  <= (mode == ModeRandom) && !head_drop[port] && drop_now(port);

        credit[port] = credit[port] + WireRate64;
        if (credit[port] > CreditCap64) begin
          credit[port] = CreditCap64;
        end
        case (mode)
          ModeRandom:   want[port] <= !throttled[port] || ($urandom_range(0, 99) < 60);
          ModeCapacity: want[port] <= 1'b1;
          default:      want[port] <= (credit[port] > 0);
        endcase

        // Stop a port that neither takes a frame nor sends a beat for too long
        if ((window[port].size() != 0 || pending[port].size() != 0) &&
            cycle - last_progress[port] > WatchdogCycles) begin
          $fatal(1, "watchdog: port %0d made no progress for %0d cycles", port, WatchdogCycles);
        end
      end
    end
  end

  // Clear the figures at the start of a measurement
  task automatic clear_figures();
    for (int port = 0; port < NumPorts; port++) begin
      frames_done[port] = 0;
      cells_done[port]  = 0;
      wire_bytes[port]  = 0;
      underruns[port]   = 0;
    end
    latencies.delete();
  endtask

  // Reset in mid-traffic and forget every frame held by the engine
  task automatic reset_in_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    for (int port = 0; port < NumPorts; port++) begin
      while (window[port].size() != 0) begin
        frame_c item;
        item = window[port].pop_front();
        item.in_window = 1'b0;
        free_frame(item);
      end
      while (pending[port].size() != 0) begin
        free_frame(pending[port].pop_front());
      end
      beats_sent[port]    = 0;
      started[port]       = 1'b0;
      head_since[port]    = cycle;
      after_drop[port]    = 1'b0;
      last_progress[port] = cycle;
    end
    for (int stage = 0; stage < Latency; stage++) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        pipe_valid[stage][bank] = 1'b0;
        pipe_owner[stage][bank] = null;
      end
    end
    if (free_cells.size() != TotalCells) begin
      fail("cells lost across the reset");
    end
    rst_n = 1'b1;
    $display("random: reset in mid-traffic at cycle %0d", cycle);
  endtask

  // Wait until every frame has left
  task automatic drain(input string name);
    bit busy;
    generating = 1'b0;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int port = 0; port < NumPorts; port++) begin
        busy |= (pending[port].size() != 0) || (window[port].size() != 0);
      end
    end while (busy);
    repeat (8) @(posedge clk);
    if (free_cells.size() != TotalCells) begin
      fail($sformatf("%s: %0d cells still held after drain", name, TotalCells - free_cells.size()));
    end
    $display("%s: drained at cycle %0d, %0d frames and %0d beats checked so far", name, cycle,
             frames_checked, beats_checked);
  endtask

  // Print the latency distribution of the last run
  task automatic report_latency(input string name);
    int unsigned sorted[$];
    longint      sum;
    sorted = latencies;
    sorted.sort();
    sum = 0;
    foreach (sorted[idx]) sum += sorted[idx];
    if (sorted.size() == 0) begin
      fail($sformatf("%s: no latency samples", name));
      return;
    end
    $display("%s: arrival to gate-ready over %0d frames: mean %0.2f, p99 %0d, max %0d cycles",
             name, sorted.size(), real'(sum) / sorted.size(), sorted[(sorted.size()*99)/100],
             sorted[sorted.size()-1]);
  endtask

  // Run one fixed-size measurement and compare with line rate
  task automatic measure(input mode_e run_mode, input int unsigned wire_len);
    string       name;
    real         target_frames;
    real         worst;
    real         total;
    int unsigned lost;
    string       line;
    mode = run_mode;
    fixed_len = wire_len - 4;
    case (run_mode)
      ModeCapacity: name = $sformatf("capacity %0d B", wire_len);
      ModeLine: name = $sformatf("line-rate %0d B", wire_len);
      default: name = $sformatf("latency %0d B", wire_len);
    endcase
    clear_figures();
    for (int port = 0; port < NumPorts; port++) begin
      credit[port] = 0;
      supply[port] = 0;
    end
    generating = 1'b1;
    $display("%s: started at cycle %0d", name, cycle);
    repeat (WarmupCycles) @(posedge clk);
    measuring = 1'b1;
    clear_figures();
    repeat (MeasureCycles) @(posedge clk);
    measuring = 1'b0;

    // Take the rate from the wire bytes of every accepted beat, so a long frame counts in part
    target_frames = real'(WireRate64) / 64.0 / real'(wire_len + 20);
    worst = 1.0e9;
    total = 0.0;
    lost = 0;
    line = "";
    for (int port = 0; port < NumPorts; port++) begin
      real share;
      share = real'(wire_bytes[port]) * 64.0 / (real'(WireRate64) * MeasureCycles);
      worst = (share < worst) ? share : worst;
      total += share;
      lost += underruns[port];
      line = {
        line,
        $sformatf(
            " %0.4f", share * target_frames * ((wire_len > 1000) ? cells_of_len(fixed_len) : 1)
        )
      };
    end
    $display("%s: %s per cycle per port:%s", name, (wire_len > 1000) ? "cells" : "frames", line);
    $display(
        "%s: worst port %0.4f frames/cycle (%0.3f cells/cycle), mean %0.4f, line rate %0.4f, worst at %0.2f%% of line rate",
        name, worst * target_frames, worst * target_frames * cells_of_len(fixed_len),
        total * target_frames / NumPorts, target_frames, 100.0 * worst);
    if (run_mode != ModeCapacity) begin
      $display("%s: underrun cycles %0d", name, lost);
    end
    if (run_mode == ModeLatency) begin
      report_latency(name);
    end

    // Require capacity above line rate, and line rate without a gap
    if (run_mode == ModeCapacity && worst < 1.0) begin
      fail($sformatf("%s: below line rate by %0.2f%%", name, 100.0 * (1.0 - worst)));
    end
    if (run_mode == ModeLine && worst < 0.999) begin
      fail($sformatf("%s: below line rate by %0.2f%%", name, 100.0 * (1.0 - worst)));
    end
    if (run_mode != ModeCapacity && lost != 0) begin
      fail($sformatf("%s: %0d underrun cycles", name, lost));
    end
    drain(name);
  endtask

  initial begin
    cycle      = 0;
    failures   = 0;
    next_uid   = 0;
    drops      = 0;
    mode       = ModeRandom;
    measuring  = 1'b0;
    generating = 1'b0;
    for (int unsigned key = 0; key < TotalCells; key++) begin
      free_cells.push_back(key);
    end
    for (int stage = 0; stage < Latency; stage++) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        pipe_valid[stage][bank] = 1'b0;
        pipe_owner[stage][bank] = null;
      end
    end
    for (int port = 0; port < NumPorts; port++) begin
      throttled[port] = (port % 2) == 1;
      sparse[port]    = (port % 4) == 0;
    end
    for (int port = 0; port < NumPorts; port++) begin
      beats_sent[port]    = 0;
      started[port]       = 1'b0;
      credit[port]        = 0;
      supply[port]        = 0;
      last_progress[port] = 0;
      head_since[port]    = 0;
      after_drop[port]    = 1'b0;
    end
    clear_figures();
    $display("tb_read: %0d ports, %0d banks, %0d-bit beats, bank latency %0d", NumPorts, NumBanks,
             DataBits, Latency);

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Run mixed sizes with backpressure, sparse offers and random head drops
    $display("random: started, %0d cycles of traffic", RandomCycles);
    generating = 1'b1;
    for (int step = 0; step < RandomCycles / 5000; step++) begin
      repeat (5000) @(posedge clk);
      $display("random: cycle %0d, %0d frames checked, %0d head drops", cycle, frames_checked,
               drops);
      if (step == 2) begin
        reset_in_traffic();
      end
    end
    drain("random");
    if (drops == 0) begin
      fail("random: no head drop was exercised");
    end

    // Measure throughput and latency at the three sizes
    mode = ModeCapacity;
    measure(ModeCapacity, 64);
    measure(ModeCapacity, 69);
    measure(ModeCapacity, 9216);
    measure(ModeLine, 64);
    measure(ModeLine, 69);
    measure(ModeLine, 9216);
    measure(ModeLatency, 64);
    measure(ModeLatency, 69);
    measure(ModeLatency, 9216);

    if (skipped_cells == 0) begin
      fail("no cell was taken whole");
    end
    if (failures != 0) begin
      $fatal(1, "tb_read: %0d errors", failures);
    end
    $display("tb_read: %0d frames, %0d beats checked, %0d cells taken whole, %0d head drops",
             frames_checked, beats_checked, skipped_cells, drops);
    $display("PASS");
    $finish;
  end

endmodule
