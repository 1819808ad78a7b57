// Allocator and cell buffer test environment

module tb_alloc_env
  import krn_pkg::*;
#(
    parameter krn_pkg::krn_cfg_t Cfg = krn_pkg::KrnCfgSmall,
    parameter string Name = "small",
    parameter bit MeasureReleaseRate = 1'b1
) (
    input  logic run,
    output logic finished
);

  `include "krn_params.svh"
  `include "krn_types.svh"

  localparam int unsigned NumSources = 2 * NumPorts;
  localparam int unsigned NumCells = Cfg.num_cells;
  localparam int unsigned NumHalves = 2 * NumBanks;
  localparam int unsigned HalfRows = Cfg.bank_rows / 2;
  localparam int unsigned ReadyRows = 4;
  localparam int unsigned ReadyCycles = 4;

  // Cap long frames so that a frame of every port fits in half the buffer. Two longer frames
  // could each wait for cells that only the other one holds.
  localparam int unsigned LongFrameCells = (MaxFrameCells < NumCells / (2 * NumPorts)) ?
      MaxFrameCells : NumCells / (2 * NumPorts);
  localparam int unsigned Words = CellBits / 32;
  localparam int unsigned ReadLatency = Cfg.bank_read_latency;
  localparam int unsigned MaxCycles = 600000;

  // Receive side of a port at line rate, in 1/64 byte. A 69 B frame is 2 cells in 89 B of
  // wire time with preamble and gap, the most cells per wire byte. The large build runs its
  // ports at 100 Gb/s (39.0625 B a cycle at 320 MHz), the others at 25 Gb/s.
  localparam int unsigned RxFifoCells = 32 / BeatsPerCell;
  localparam int unsigned WireRate64 = (DataBits == 512) ? 2500 : 625;
  localparam int unsigned CellWire64 = 89 * 64 / 2;
  localparam real LineCells = real'(WireRate64) / real'(CellWire64);
  localparam int unsigned WriterLag = 11;
  localparam int unsigned PairCells = 2 * Cfg.bank_rows;
  localparam int unsigned PairWindow = 4000;

  // Frame record kept by the model
  class frame_c;
    int unsigned id;
    int unsigned port;
    int unsigned cells_total;
    int unsigned cells_target;
    bit          discard;
    int unsigned copies;
    int unsigned group;
    int unsigned reads_done;
    int unsigned cells        [$];
  endclass

  class read_c;
    frame_c      frame;
    int unsigned index;
    longint      due;
  endclass

  logic                                          clk;
  logic                                          rst_n;

  // DUT connections
  logic                                          alloc_init_done;
  logic                                          buffer_init_done;
  alloc_req_t   [     NumPorts-1:0]              alloc_req;
  alloc_rsp_t   [     NumPorts-1:0]              alloc_rsp;
  logic         [     NumPorts-1:0]              cell_wr_valid;
  cell_wr_t     [     NumPorts-1:0]              cell_wr;
  logic         [     NumBanks-1:0]              rd_valid;
  bank_rd_req_t [     NumBanks-1:0]              rd_req;
  logic         [     NumBanks-1:0]              rd_rsp_valid;
  bank_rd_rsp_t [     NumBanks-1:0]              rd_rsp;
  logic         [     NumPorts-1:0]              rel_urgent;
  logic         [   NumSources-1:0][        1:0] rel_valid;
  rel_t         [   NumSources-1:0][        1:0] rel;
  logic         [   NumSources-1:0]              rel_ready;
  logic         [     NumBanks-1:0]              free_valid;
  logic         [     NumBanks-1:0][RowBits-1:0] free_row;
  logic         [     NumBanks-1:0]              free_evt_valid;
  free_evt_t    [     NumBanks-1:0]              free_evt;
  logic         [CellCountBits-1:0]              free_cells;

  krn_cell_alloc #(
      .Cfg        (Cfg),
      .cell_addr_t(cell_addr_t),
      .alloc_req_t(alloc_req_t),
      .alloc_rsp_t(alloc_rsp_t)
  ) u_alloc (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (alloc_init_done),
      .alloc_req (alloc_req),
      .alloc_rsp (alloc_rsp),
      .free_valid(free_valid),
      .free_row  (free_row),
      .free_cells(free_cells)
  );

  krn_cell_buffer #(
      .Cfg          (Cfg),
      .cell_addr_t  (cell_addr_t),
      .cell_wr_t    (cell_wr_t),
      .bank_rd_req_t(bank_rd_req_t),
      .bank_rd_rsp_t(bank_rd_rsp_t),
      .rel_t        (rel_t),
      .free_evt_t   (free_evt_t)
  ) u_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (buffer_init_done),
      .cell_wr_valid (cell_wr_valid),
      .cell_wr       (cell_wr),
      .rd_valid      (rd_valid),
      .rd_req        (rd_req),
      .rd_rsp_valid  (rd_rsp_valid),
      .rd_rsp        (rd_rsp),
      .rel_urgent    (rel_urgent),
      .rel_valid     (rel_valid),
      .rel           (rel),
      .rel_ready     (rel_ready),
      .free_valid    (free_valid),
      .free_row      (free_row),
      .free_evt_valid(free_evt_valid),
      .free_evt      (free_evt)
  );

  // Observe release backlog and count forwarding inside the buffer
  logic [NumSources-1:0][3:0] dut_backlog;
  logic [  NumBanks-1:0]      fwd_hit;

  for (genvar source = 0; source < NumSources; source++) begin : g_peek_source
    assign dut_backlog[source] = 4'(u_buffer.u_xbar.g_source[source].u_queue.count);
  end
  logic [NumPorts-1:0] urgent_held_back;
  for (genvar source = 0; source < NumPorts; source++) begin : g_peek_urgent
    assign urgent_held_back[source] = u_buffer.u_xbar.urgent_held[source] &&
        u_buffer.u_xbar.pick_valid[source][0] && !u_buffer.u_xbar.pick_grant[source][0];
  end
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_peek_bank
    assign fwd_hit[bank] = u_buffer.g_unit[bank].u_unit.count_valid &&
        u_buffer.g_unit[bank].u_unit.fwd_valid &&
        (u_buffer.g_unit[bank].u_unit.fwd_row == u_buffer.g_unit[bank].u_unit.count_row);
  end

  // Model state
  bit          cell_used            [  NumCells];
  int unsigned cell_seed            [  NumCells];
  int unsigned cell_rel_need        [  NumCells];
  int unsigned cell_rel_done        [  NumCells];
  frame_c      cell_frame           [  NumCells];
  int unsigned model_free;
  int unsigned half_free            [ NumHalves];
  int unsigned ready_run;
  int unsigned model_leaving;
  int unsigned free_hist            [         3];
  frame_c      port_frame           [  NumPorts];
  int unsigned port_done_wait       [  NumPorts];
  bit          port_ended           [  NumPorts];
  read_c       read_queue           [  NumBanks] [$];
  read_c       read_flight          [  NumBanks] [$];
  frame_c      ready_frames         [         $];
  rel_t        supply               [NumSources] [$];
  rel_t        offered              [NumSources] [$];
  int unsigned credit               [NumSources];
  int unsigned rate_permil          [NumSources];
  int unsigned lanes_shown          [NumSources];
  int unsigned next_frame_id;
  longint      cycle;
  int unsigned errors;

  // Knobs
  int unsigned want_permil;
  bit          new_frames;
  int unsigned free_target;
  int unsigned mc_permil;
  int unsigned mc_copies_max;
  int unsigned discard_permil;
  int unsigned long_permil;
  int unsigned late_done_permil;
  int unsigned fixed_cells;
  logic [NumPorts-1:0] frame_ports;
  logic [NumPorts-1:0] paced_ports;
  logic [NumPorts-1:0] release_pairs;

  // Receive FIFO of each paced port, holding the cycle each cell arrived
  longint      rx_fifo              [NumPorts] [$];
  int unsigned rx_credit            [NumPorts];
  frame_c      held_frames          [$];
  int unsigned urgent_flip_permil;

  // Figures
  longint      stat_wants;
  longint      stat_grants;
  longint      stat_full_cycles;
  longint      stat_all_want_cycles;
  longint      stat_cycles;
  longint      stat_accepted        [NumSources];
  longint      stat_starved         [NumSources];
  longint      stat_fwd_hits;
  longint      stat_free_sum;
  int unsigned backlog_hwm;
  int unsigned offered_hwm;
  longint      stat_rx_arrived      [NumPorts];
  longint      stat_rx_lost         [NumPorts];
  longint      stat_rx_written      [NumPorts];
  int unsigned stat_rx_peak         [NumPorts];
  int unsigned urgent_wait          [  NumPorts];
  int unsigned urgent_wait_hwm;

  function automatic logic [CellBits-1:0] cell_data(int unsigned seed, int unsigned addr);
    logic [CellBits-1:0] data;
    for (int unsigned word = 0; word < Words; word++) begin
      data[32*word+:32] = seed ^ (word * 32'h9e3779b9) ^ (addr << 7);
    end
    return data;
  endfunction

  function automatic int unsigned half_of(int unsigned addr);
    cell_addr_t location;
    location = cell_addr_t'(addr);
    return 2 * int'(location.bank) + int'(location.row[0]);
  endfunction

  function automatic int unsigned bank_of(int unsigned addr);
    return addr % NumBanks;
  endfunction

  function automatic logic [RowBits-1:0] row_of(int unsigned addr);
    return RowBits'(addr / NumBanks);
  endfunction

  task automatic fail(string text);
    errors++;
    $error("[%s] cycle %0d: %s", Name, cycle, text);
    if (errors > 10) $fatal(1, "[%s] too many errors", Name);
  endtask

  // Clear the model for a new reset
  task automatic model_reset();
    for (int unsigned index = 0; index < NumCells; index++) begin
      cell_used[index]     = 1'b0;
      cell_rel_need[index] = 0;
      cell_rel_done[index] = 0;
      cell_frame[index]    = null;
    end
    model_free    = NumCells;
    model_leaving = 0;
    for (int unsigned half = 0; half < NumHalves; half++) half_free[half] = HalfRows;
    ready_run = 0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      port_frame[port]     = null;
      port_done_wait[port] = 0;
      port_ended[port]     = 1'b0;
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      read_queue[bank].delete();
      read_flight[bank].delete();
    end
    ready_frames.delete();
    for (int unsigned source = 0; source < NumSources; source++) begin
      supply[source].delete();
      offered[source].delete();
      credit[source] = 0;
    end
    held_frames.delete();
    for (int unsigned port = 0; port < NumPorts; port++) begin
      rx_fifo[port].delete();
      rx_credit[port] = 0;
    end
    for (int unsigned port = 0; port < NumPorts; port++) urgent_wait[port] = 0;
  endtask

  task automatic stats_clear();
    stat_wants           = 0;
    stat_grants          = 0;
    stat_full_cycles     = 0;
    stat_all_want_cycles = 0;
    stat_cycles          = 0;
    stat_fwd_hits        = 0;
    stat_free_sum        = 0;
    backlog_hwm          = 0;
    offered_hwm          = 0;
    urgent_wait_hwm      = 0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      stat_accepted[source] = 0;
      stat_starved[source]  = 0;
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      stat_rx_arrived[port] = 0;
      stat_rx_lost[port]    = 0;
      stat_rx_written[port] = 0;
      stat_rx_peak[port]    = 0;
    end
  endtask

  // Pick a new frame for a port
  function automatic frame_c new_frame(int unsigned port);
    frame_c frame;
    int unsigned draw;
    frame = new();
    frame.id = next_frame_id++;
    frame.port = port;
    draw = $urandom_range(999);
    if (fixed_cells != 0) begin
      frame.cells_total = fixed_cells;
    end else if (draw < long_permil) begin
      frame.cells_total = $urandom_range(LongFrameCells, 9);
    end else if (draw < 400) begin
      frame.cells_total = $urandom_range(8, 3);
    end else begin
      frame.cells_total = $urandom_range(2, 1);
    end
    frame.discard      = ($urandom_range(999) < discard_permil);
    frame.cells_target = frame.discard ? $urandom_range(frame.cells_total, 0) : frame.cells_total;
    if ($urandom_range(999) < mc_permil) begin
      frame.copies = $urandom_range(mc_copies_max, 2);
    end else begin
      frame.copies = 1;
    end
    frame.group      = $urandom_range(4);
    frame.reads_done = 0;
    return frame;
  endfunction

  // Queue the releases of a frame at its sources
  task automatic schedule_releases(frame_c frame);
    int unsigned sources[$];
    rel_t item;
    if (frame.discard) begin
      sources.push_back(frame.port);
    end else begin
      int unsigned order[$];
      for (int unsigned port = 0; port < NumPorts; port++) order.push_back(port);
      order.shuffle();
      for (int unsigned copy = 0; copy < frame.copies; copy++) begin
        sources.push_back(NumPorts + order[copy]);
      end
    end
    foreach (sources[pick]) begin
      foreach (frame.cells[index]) begin
        item = '0;
        item.addr = cell_addr_t'(frame.cells[index]);
        item.iport = PortBits'(frame.port);
        item.group = 3'(frame.group);
        item.copies = frame.discard ? CopyBits'($urandom_range(NumPorts, 0)) :
            CopyBits'(frame.copies);
        item.discard = frame.discard;
        item.queue_id = QueueBits'($urandom_range(12));
        supply[sources[pick]].push_back(item);
      end
    end
    foreach (frame.cells[index]) begin
      cell_rel_need[frame.cells[index]] = frame.discard ? 1 : frame.copies;
    end
    model_leaving += frame.cells.size();
  endtask

  // End a port's frame
  task automatic end_frame(int unsigned port);
    frame_c frame;
    frame = port_frame[port];
    if (frame.discard) begin
      schedule_releases(frame);
    end else begin
      for (int unsigned index = 0; index < 2 && index < frame.cells_total; index++) begin
        read_c request;
        request = new();
        request.frame = frame;
        request.index = index;
        read_queue[bank_of(frame.cells[index])].push_back(request);
      end
    end
    port_frame[port] = null;
  endtask

  // Frames with every cell in the given bank pairs
  function automatic bit in_pairs(frame_c frame, logic [NumPorts-1:0] pairs);
    foreach (frame.cells[index]) begin
      if (!pairs[bank_of(frame.cells[index]) % NumPorts]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int unsigned free_in_pairs(logic [NumPorts-1:0] pairs);
    int unsigned total;
    total = 0;
    for (int unsigned half = 0; half < NumHalves; half++) begin
      if (pairs[(half / 2) % NumPorts]) total += half_free[half];
    end
    return total;
  endfunction

  // Halves whose links another port still has to write
  function automatic bit owned_by_other(int unsigned port, int unsigned half);
    for (int unsigned other = 0; other < NumPorts; other++) begin
      if (other != port && port_frame[other] != null) begin
        int unsigned written;
        written = port_frame[other].cells.size();
        for (int unsigned back = 1; back <= 2; back++) begin
          if (written >= back && half_of(port_frame[other].cells[written-back]) == half) begin
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  // Drive the cycle's requests before the comb answers
  task automatic drive_requests();
    for (int unsigned port = 0; port < NumPorts; port++) begin
      alloc_req[port].want = 1'b0;
      alloc_req[port].done = 1'b0;
      if (port_frame[port] == null && new_frames && frame_ports[port]) begin
        port_frame[port] = new_frame(port);
        port_ended[port] = 1'b0;
      end

      // Take cells in at line rate, and lose those that find the receive FIFO full
      if (paced_ports[port]) begin
        rx_credit[port] += WireRate64;
        if (rx_credit[port] >= CellWire64) begin
          rx_credit[port] -= CellWire64;
          stat_rx_arrived[port]++;
          if (rx_fifo[port].size() >= RxFifoCells) begin
            stat_rx_lost[port]++;
          end else begin
            rx_fifo[port].push_back(cycle);
          end
        end
        if (rx_fifo[port].size() > stat_rx_peak[port]) stat_rx_peak[port] = rx_fifo[port].size();
      end

      if (port_frame[port] != null && !port_ended[port] &&
          port_frame[port].cells.size() < port_frame[port].cells_target) begin
        if (paced_ports[port]) begin
          alloc_req[port].want = alloc_init_done && buffer_init_done &&
              (rx_fifo[port].size() != 0) && (cycle >= rx_fifo[port][0] + WriterLag);
        end else begin
          alloc_req[port].want = alloc_init_done && buffer_init_done &&
              ($urandom_range(999) < want_permil);
        end
      end
    end

    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      rd_valid[bank] = 1'b0;
      rd_req[bank]   = '0;
      if (read_queue[bank].size() != 0) begin
        read_c request;
        request = read_queue[bank].pop_front();
        request.due = cycle + ReadLatency;
        read_flight[bank].push_back(request);
        rd_valid[bank]   = 1'b1;
        rd_req[bank].row = row_of(request.frame.cells[request.index]);
      end
    end

    for (int unsigned source = 0; source < NumSources; source++) begin
      int unsigned lanes;
      credit[source] += rate_permil[source];
      while (credit[source] >= 1000 && supply[source].size() != 0 && offered[source].size() < 64) begin
        offered[source].push_back(supply[source].pop_front());
        credit[source] -= 1000;
      end
      if (credit[source] >= 1000 && supply[source].size() == 0) begin
        stat_starved[source]++;
      end
      if (credit[source] > 2000) credit[source] = 2000;
      if (offered[source].size() > offered_hwm) offered_hwm = offered[source].size();
      rel_valid[source] = '0;
      rel[source]       = '0;
      lanes             = 0;
      if (offered[source].size() >= 1) begin
        if ($urandom_range(7) == 0) begin
          rel_valid[source][1] = 1'b1;
          rel[source][1]       = offered[source][0];
          lanes                = 1;
        end else begin
          rel_valid[source][0] = 1'b1;
          rel[source][0]       = offered[source][0];
          lanes                = 1;
          if (offered[source].size() >= 2 && $urandom_range(3) != 0) begin
            rel_valid[source][1] = 1'b1;
            rel[source][1]       = offered[source][1];
            lanes                = 2;
          end
        end
      end
      lanes_shown[source] = lanes;
    end

    // flip urgent flags at random
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if ($urandom_range(999) < urgent_flip_permil) rel_urgent[port] = !rel_urgent[port];
    end
  endtask

  // Check the comb answers and complete the cycle
  task automatic check_cycle();
    int unsigned granted;
    int unsigned wanting;
    bit          halves_ready;
    logic [NumPorts-1:0] pairs_taken;
    cell_wr_valid = '0;
    cell_wr       = '0;

    // Count a half as ready once it has held 4 free rows for 4 cycles. This covers the
    // three-row prefetch of its free list and the read behind it.
    halves_ready  = 1'b1;
    for (int unsigned half = 0; half < NumHalves; half++) begin
      if (half_free[half] < ReadyRows) halves_ready = 1'b0;
    end
    ready_run    = halves_ready ? ready_run + 1 : 0;
    halves_ready = (ready_run >= ReadyCycles);

    // grants and writes
    granted      = 0;
    wanting      = 0;
    pairs_taken  = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (alloc_rsp[port].grant && !alloc_req[port].want)
        fail($sformatf("grant without want on port %0d", port));
      if (alloc_rsp[port].grant && !alloc_init_done) fail("grant before init_done");
      if (alloc_req[port].want) begin
        wanting++;
        stat_wants++;
      end
      if (alloc_req[port].want && alloc_rsp[port].grant) begin
        int unsigned addr;
        int unsigned written;
        int unsigned pair;
        frame_c frame;
        frame = port_frame[port];
        addr = int'(alloc_rsp[port].addr);
        written = frame.cells.size();
        granted++;
        stat_grants++;
        if (int'(alloc_rsp[port].addr.bank) >= NumBanks) fail("bank out of range");
        if (cell_used[addr]) fail($sformatf("cell %0h granted twice", addr));
        if (owned_by_other(port, half_of(addr))) begin
          fail($sformatf("port %0d granted cell %0h in a half owned by another port", port, addr));
        end
        pair = int'(alloc_rsp[port].addr.bank) % NumPorts;
        if (pairs_taken[pair]) fail($sformatf("two ports granted cells in bank pair %0d", pair));
        pairs_taken[pair] = 1'b1;
        if (paced_ports[port]) begin
          void'(rx_fifo[port].pop_front());
          stat_rx_written[port]++;
        end
        cell_used[addr]     = 1'b1;
        cell_seed[addr]     = $urandom;
        cell_rel_done[addr] = 0;
        cell_rel_need[addr] = 0;
        cell_frame[addr]    = frame;
        model_free--;
        half_free[half_of(addr)]--;
        cell_wr_valid[port]      = 1'b1;
        cell_wr[port].addr       = alloc_rsp[port].addr;
        cell_wr[port].data       = cell_data(cell_seed[addr], addr);
        cell_wr[port].link_valid = (written >= 2);
        if (written >= 2) cell_wr[port].link_addr = cell_addr_t'(frame.cells[written-2]);
        frame.cells.push_back(addr);
        if (frame.cells.size() == frame.cells_target) begin
          port_ended[port] = 1'b1;
          port_done_wait[port] = ($urandom_range(999) < late_done_permil) ? $urandom_range(3, 1) :
              0;
        end
      end
    end
    if (wanting == NumPorts && halves_ready) begin
      stat_all_want_cycles++;
      if (granted == NumPorts) stat_full_cycles++;
    end

    // done pulses
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (port_frame[port] != null && port_frame[port].cells_target == 0 && !port_ended[port]) begin
        port_ended[port]     = 1'b1;
        port_done_wait[port] = $urandom_range(2);
      end
      if (port_frame[port] != null && port_ended[port]) begin
        if (port_done_wait[port] == 0) begin
          alloc_req[port].done = 1'b1;
          end_frame(port);
        end else begin
          port_done_wait[port]--;
        end
      end
    end

    // read responses
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (rd_rsp_valid[bank]) begin
        read_c request;
        int unsigned addr;
        if (read_flight[bank].size() == 0 || read_flight[bank][0].due != cycle) begin
          fail($sformatf("unexpected read response on bank %0d", bank));
        end else begin
          request = read_flight[bank].pop_front();
          addr = request.frame.cells[request.index];
          if (rd_rsp[bank].data !== cell_data(cell_seed[addr], addr)) begin
            fail($sformatf("data of cell %0h read back wrong", addr));
          end
          if (request.index + 2 < request.frame.cells_total) begin
            read_c next;
            if (rd_rsp[bank].link !== cell_addr_t'(request.frame.cells[request.index+2])) begin
              fail($sformatf(
                   "link of cell %0h is %0h, expected %0h",
                   addr,
                   rd_rsp[bank].link,
                   request.frame.cells[request.index+2]
                   ));
            end
            next = new();
            next.frame = request.frame;
            next.index = request.index + 2;
            read_queue[bank_of(request.frame.cells[next.index])].push_back(next);
          end
          request.frame.reads_done++;
          if (request.frame.reads_done == request.frame.cells_total) begin
            ready_frames.push_back(request.frame);
          end
        end
      end else if (read_flight[bank].size() != 0 && read_flight[bank][0].due == cycle) begin
        fail($sformatf("missing read response on bank %0d", bank));
        void'(read_flight[bank].pop_front());
      end
    end

    // releases accepted this cycle
    for (int unsigned source = 0; source < NumSources; source++) begin
      if (rel_ready[source]) begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          if (rel_valid[source][lane]) begin
            rel_t item;
            item = offered[source].pop_front();
            cell_rel_done[int'(item.addr)]++;
            stat_accepted[source]++;
          end
        end
      end
    end

    // frees
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (free_valid[bank] != free_evt_valid[bank]) fail("free_valid and free_evt_valid differ");
      if (free_valid[bank]) begin
        cell_addr_t  location;
        int unsigned addr;
        location.row = free_row[bank];
        location.bank = BankBits'(bank);
        addr = int'(location);
        if (!cell_used[addr]) begin
          fail($sformatf("cell %0h freed while free", addr));
        end else begin
          if (cell_rel_need[addr] == 0 || cell_rel_done[addr] != cell_rel_need[addr]) begin
            fail($sformatf(
                 "cell %0h freed after %0d of %0d releases",
                 addr,
                 cell_rel_done[addr],
                 cell_rel_need[addr]
                 ));
          end
          if (int'(free_evt[bank].iport) != cell_frame[addr].port ||
              int'(free_evt[bank].group) != cell_frame[addr].group) begin
            fail($sformatf(
                 "free event of cell %0h names port %0d group %0d",
                 addr,
                 free_evt[bank].iport,
                 free_evt[bank].group
                 ));
          end
          cell_used[addr]  = 1'b0;
          cell_frame[addr] = null;
          model_free++;
          half_free[half_of(addr)]++;
          model_leaving--;
        end
      end
    end

    // free count, two cycles behind
    if (alloc_init_done && free_cells != CellCountBits'(free_hist[1])) begin
      fail($sformatf("free_cells %0d, model %0d", free_cells, free_hist[1]));
    end
    free_hist[1] = free_hist[0];
    free_hist[0] = model_free;

    // pass frames on to release while the buffer is full enough
    while (ready_frames.size() != 0 &&
           (free_target == 0 || model_free + model_leaving < free_target)) begin
      frame_c frame;
      frame = ready_frames.pop_front();
      if (in_pairs(frame, release_pairs)) begin
        schedule_releases(frame);
      end else begin
        held_frames.push_back(frame);
      end
    end

    // figures
    stat_cycles++;
    stat_free_sum += model_free;
    stat_fwd_hits += $countones(fwd_hit);

    // An urgent source's oldest release loses its bank only to the other urgent sources, each
    // once per round.
    for (int unsigned port = 0; port < NumPorts; port++) begin
      urgent_wait[port] = urgent_held_back[port] ? urgent_wait[port] + 1 : 0;
      if (urgent_wait[port] > urgent_wait_hwm) urgent_wait_hwm = urgent_wait[port];
      if (urgent_wait[port] > NumPorts - 1) begin
        fail($sformatf("urgent discards of port %0d waited %0d cycles", port, urgent_wait[port]));
      end
    end
    for (int unsigned source = 0; source < NumSources; source++) begin
      if (dut_backlog[source] > backlog_hwm) backlog_hwm = dut_backlog[source];
    end
  endtask

  // Run the model every cycle
  always begin
    @(negedge clk);
    drive_requests();
    #3;
    check_cycle();
    @(posedge clk);
    cycle++;
    if (cycle > MaxCycles) $fatal(1, "[%s] watchdog: %0d cycles", Name, cycle);
  end

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic run_cycles(longint count);
    repeat (count) step();
  endtask

  task automatic set_rates(int unsigned egress_permil, int unsigned ingress_permil);
    for (int unsigned source = 0; source < NumSources; source++) begin
      rate_permil[source] = (source < NumPorts) ? ingress_permil : egress_permil;
    end
  endtask

  function automatic int unsigned pending_work();
    int unsigned total;
    total = ready_frames.size();
    for (int unsigned port = 0; port < NumPorts; port++) total += (port_frame[port] != null);
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      total += read_queue[bank].size() + read_flight[bank].size();
    end
    for (int unsigned source = 0; source < NumSources; source++) begin
      total += supply[source].size() + offered[source].size() + dut_backlog[source];
    end
    return total;
  endfunction

  // Let everything in flight finish and check conservation
  task automatic drain(string label);
    longint start;
    new_frames    = 1'b0;
    want_permil   = 1000;
    free_target   = 0;
    fixed_cells   = 0;
    frame_ports   = '1;
    paced_ports   = '0;
    release_pairs = '1;
    set_rates(2000, 2000);
    foreach (held_frames[index]) ready_frames.push_back(held_frames[index]);
    held_frames.delete();
    start = cycle;
    while (pending_work() != 0 || model_free != NumCells) begin
      step();
      if (cycle - start > 100000) $fatal(1, "[%s] %s: drain did not finish", Name, label);
    end
    run_cycles(4);
    if (model_free != NumCells) fail("cells missing after drain");
    if (free_cells != CellCountBits'(NumCells)) begin
      fail($sformatf("free_cells %0d after drain, expected %0d", free_cells, NumCells));
    end
    for (int unsigned index = 0; index < NumCells; index++) begin
      if (cell_used[index]) fail($sformatf("cell %0h still used after drain", index));
    end
    $display("[%s] %s: drained in %0d cycles, free cells %0d of %0d", Name, label, cycle - start,
             free_cells, NumCells);
  endtask

  // Nothing moves but the frames held back
  function automatic bit settled();
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (read_queue[bank].size() != 0 || read_flight[bank].size() != 0) return 1'b0;
    end
    for (int unsigned source = 0; source < NumSources; source++) begin
      if (supply[source].size() != 0 || offered[source].size() != 0 || dut_backlog[source] != 0) begin
        return 1'b0;
      end
    end
    return ready_frames.size() == 0;
  endfunction

  // Leave free rows in the given number of bank pairs only, then write 69 B frames at line rate
  // on the given number of ports
  task automatic pair_case(int unsigned pairs, int unsigned ports);
    logic [NumPorts-1:0] chosen;
    int unsigned base;
    longint start;
    longint written;
    real share;
    string label;
    label = $sformatf("free rows in %0d of %0d pairs, %0d ports at line rate", pairs, NumPorts,
                      ports);

    // fill the other pairs with one-cell frames and hold them
    base          = $urandom_range(NumPorts - 1);
    release_pairs = '0;
    for (int unsigned index = 0; index < pairs; index++) begin
      release_pairs[(base+index)%NumPorts] = 1'b1;
    end
    fixed_cells      = 1;
    mc_permil        = 0;
    discard_permil   = 0;
    late_done_permil = 0;
    want_permil      = 1000;
    new_frames       = 1'b1;
    free_target      = 0;
    set_rates(2000, 2000);
    start = cycle;
    while (free_in_pairs(~release_pairs) != 0) begin
      step();
      if (cycle - start > 4 * NumCells / NumPorts + 20000) begin
        $fatal(1, "[%s] %s: the other pairs did not fill", Name, label);
      end
    end
    new_frames  = 1'b0;
    want_permil = 0;
    while (!settled() || free_in_pairs(release_pairs) != pairs * PairCells) begin
      step();
      if (cycle - start > 4 * NumCells / NumPorts + 40000) begin
        $fatal(1, "[%s] %s: the chosen pairs did not settle", Name, label);
      end
    end
    $display("[%s] %s: %0d free cells, all in pairs %0h (mask), filled in %0d cycles", Name,
             label, model_free, release_pairs, cycle - start);
    if (model_free != pairs * PairCells) fail("free cells outside the chosen pairs");

    // start the paced ports on two-cell frames
    base   = $urandom_range(NumPorts - 1);
    chosen = '0;
    for (int unsigned index = 0; index < ports; index++) begin
      chosen[(base+index)%NumPorts] = 1'b1;
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (chosen[port] && port_frame[port] != null && port_frame[port].cells.size() == 0) begin
        port_frame[port] = null;
      end
      rx_fifo[port].delete();
      rx_credit[port] = 0;
    end
    fixed_cells = 2;
    frame_ports = chosen;
    paced_ports = chosen;
    new_frames  = 1'b1;
    run_cycles(300);
    stats_clear();
    run_cycles(PairWindow);

    // report and check against the line rate
    written = 0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (chosen[port]) begin
        written += stat_rx_written[port];
        $display(
            "[%s] %s: port %0d took %0d cells in %0d cycles (%.3f a cycle), wrote %.3f a cycle, lost %0d at its FIFO of %0d, peak %0d",
            Name, label, port, stat_rx_arrived[port], PairWindow,
            ratio(stat_rx_arrived[port], PairWindow), ratio(stat_rx_written[port], PairWindow),
            stat_rx_lost[port], RxFifoCells, stat_rx_peak[port]);
      end
    end
    share = real'(pairs) / real'(ports);
    if (share > 1.0) share = 1.0;
    $display(
        "[%s] %s: %.3f writes a cycle in all, line rate %.3f cells a cycle per port, a pair in %.3f of the cycles per port",
        Name, label, ratio(written, PairWindow), LineCells, share);

    // A port that gets a pair often enough for the line rate must lose nothing. Otherwise
    // every pair must take a write each cycle, shared in turn by the backlogged ports. Allow
    // 5% of a port's share for the cycles in which a pair goes to the port whose home it is.
    if (LineCells <= share) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (chosen[port] && stat_rx_lost[port] != 0) begin
          fail($sformatf("%s: port %0d lost %0d cells at its receive FIFO", label, port,
                         stat_rx_lost[port]));
        end
      end
    end else begin
      if (written < longint'(pairs) * PairWindow) begin
        fail($sformatf("%s: %0d writes in %0d cycles, expected one per pair and cycle", label,
                       written, PairWindow));
      end
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (chosen[port] && real'(stat_rx_written[port]) < 0.95 * share * real'(PairWindow)) begin
          fail($sformatf("%s: port %0d wrote %0d cells, below its share of %.3f a cycle", label,
                         port, stat_rx_written[port], share));
        end
      end
    end
    drain("after the pair case");
  endtask

  // Apply reset and count the cycles until both units are ready
  task automatic reset_and_init(output longint init_cycles);
    rst_n = 1'b0;
    model_reset();
    for (int unsigned port = 0; port < NumPorts; port++) alloc_req[port] = '0;
    cell_wr_valid = '0;
    rd_valid      = '0;
    rel_valid     = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    init_cycles = 0;
    free_hist[0] = NumCells;
    free_hist[1] = NumCells;
    while (!(alloc_init_done && buffer_init_done)) begin
      step();
      init_cycles++;
      if (init_cycles > 4 * longint'(Cfg.bank_rows)) $fatal(1, "[%s] init did not finish", Name);
    end
  endtask

  function automatic real ratio(longint part, longint whole);
    return (whole == 0) ? 0.0 : real'(part) / real'(whole);
  endfunction

  task automatic report_releases(string label, int unsigned egress_permil, output real min_rate,
                                 output longint starved);
    real sum_rate;
    min_rate = 1000.0;
    sum_rate = 0.0;
    starved  = 0;
    for (int unsigned source = NumPorts; source < NumSources; source++) begin
      real rate;
      rate = ratio(stat_accepted[source], stat_cycles);
      sum_rate += rate;
      if (rate < min_rate) min_rate = rate;
      starved += stat_starved[source];
    end
    $display(
        "[%s] %s: offered %.2f per egress source, accepted min %.3f mean %.3f per cycle, starved %0d, backlog high-water %0d of 8, waiting at sources %0d",
        Name, label, real'(egress_permil) / 1000.0, min_rate, sum_rate / NumPorts, starved,
        backlog_hwm, offered_hwm);
  endtask

  // Test sequence
  initial begin
    longint init_cycles;
    int unsigned near_full_targets[3] = '{40, 20, 5};
    real sustained_min;
    longint sustained_starved;
    finished      = 1'b0;
    clk           = 1'b0;
    rst_n         = 1'b0;
    errors        = 0;
    cycle         = 0;
    next_frame_id = 0;
    alloc_req     = '0;
    cell_wr_valid = '0;
    cell_wr       = '0;
    rd_valid      = '0;
    rd_req        = '0;
    rel_valid     = '0;
    rel           = '0;
    rel_urgent    = '0;
    wait (run);
    $display("[%s] ports %0d, banks %0d, rows %0d, cells %0d", Name, NumPorts, NumBanks,
             Cfg.bank_rows, NumCells);

    // reset and init
    want_permil      = 1000;
    new_frames       = 1'b1;
    free_target      = 0;
    mc_permil        = 100;
    mc_copies_max    = (NumPorts < 4) ? NumPorts : 4;
    discard_permil   = 50;
    long_permil      = 30;
    late_done_permil = 500;
    fixed_cells      = 0;
    frame_ports      = '1;
    paced_ports      = '0;
    release_pairs    = '1;
    urgent_flip_permil = 0;
    set_rates(2000, 2000);
    reset_and_init(init_cycles);
    $display("[%s] init: %0d cycles from reset release to init_done", Name, init_cycles);

    // all ports want every cycle
    late_done_permil = 0;
    discard_permil   = 0;
    stats_clear();
    run_cycles(2000);
    $display(
        "[%s] full rate: %.3f writes per cycle of %0d, all %0d ports granted in %0d of %0d cycles where all wanted and every half was ready",
        Name, ratio(stat_grants, stat_cycles), NumPorts, NumPorts, stat_full_cycles,
        stat_all_want_cycles);
    if (stat_all_want_cycles == 0)
      fail("no cycle in which every port wanted and every half was ready");
    if (stat_full_cycles != stat_all_want_cycles)
      fail("a port was refused while every half was ready");
    late_done_permil = 500;
    discard_permil   = 50;

    // hold releases until the buffer is nearly full
    set_rates(2000, 2000);
    foreach (near_full_targets[pick]) begin
      // Scale the target down where a half holds too few rows for it
      if (near_full_targets[pick] > (HalfRows >> (pick + 1))) begin
        near_full_targets[pick] = HalfRows >> (pick + 1);
      end
      free_target = near_full_targets[pick] * NumHalves;
      while (model_free >= free_target) step();
      run_cycles(300);
      stats_clear();
      run_cycles(2000);
      $display(
          "[%s] near full, %0d free cells per half wanted: refused %.2f%% of %0d requests, %.1f free per half on average",
          Name, near_full_targets[pick], 100.0 * (1.0 - ratio(stat_grants, stat_wants)),
          stat_wants, real'(stat_free_sum) / real'(stat_cycles) / real'(NumHalves));
    end

    // releases at 0.88 per source into random banks
    free_target = 0;
    want_permil = 880;
    set_rates(880, 1000);
    run_cycles(200);
    stats_clear();
    run_cycles(4000);
    report_releases("sustained releases", 880, sustained_min, sustained_starved);
    if (!MeasureReleaseRate) begin
      $display(
          "[%s] sustained releases: rate not measured at %0d cells, sources ran dry in %0d cycles",
          Name, NumCells, sustained_starved);
    end else if (sustained_starved != 0) begin
      fail("release sources ran dry, so the sustained rate was not measured");
    end
    // A source that cannot keep up fills its waiting queue to the cap of 64 and loses offers.
    if (offered_hwm >= 64) fail("releases offered at 0.88 per source were not all accepted");

    // urgent discards beside saturated egress releases
    discard_permil = 500;
    want_permil    = 1000;
    set_rates(2000, 2000);
    rel_urgent = '1;
    stats_clear();
    run_cycles(4000);
    rel_urgent = '0;
    report_releases("urgent discards", 2000, sustained_min, sustained_starved);
    $display("[%s] urgent discards: oldest held back at most %0d cycles (limit %0d)", Name,
             urgent_wait_hwm, NumPorts - 1);
    if (urgent_wait_hwm == 0) fail("no urgent discard was held back behind another port's");
    discard_permil = 50;

    // every copy of one cell at once, so each bank sees back-to-back releases
    drain("before multicast burst");
    mc_permil      = 1000;
    mc_copies_max  = NumPorts;
    discard_permil = 0;
    new_frames     = 1'b1;
    want_permil    = 1000;
    free_target    = NumCells / 2;
    while (model_free >= free_target) step();
    new_frames  = 1'b0;
    free_target = 0;
    stats_clear();
    set_rates(2000, 2000);
    run_cycles(2000);
    report_releases("saturated multicast releases", 2000, sustained_min, sustained_starved);
    $display("[%s] multicast burst: %0d back-to-back releases of one cell forwarded", Name,
             stat_fwd_hits);
    if (stat_fwd_hits == 0) fail("no back-to-back release of one cell was seen");
    drain("after multicast burst");

    // free rows in few bank pairs
    pair_case(1, 1);
    pair_case(2, 2);
    if (NumPorts >= 8) pair_case(4, 4);
    pair_case(1, 2);
    long_permil      = 30;
    late_done_permil = 500;

    // reset in mid-traffic
    mc_permil      = 100;
    mc_copies_max  = (NumPorts < 4) ? NumPorts : 4;
    discard_permil = 50;
    new_frames     = 1'b1;
    want_permil    = 900;
    set_rates(900, 1000);
    urgent_flip_permil = 20;
    run_cycles(1500 + $urandom_range(50));
    $display("[%s] reset in mid-traffic at cycle %0d", Name, cycle);
    reset_and_init(init_cycles);
    $display("[%s] init after reset: %0d cycles", Name, init_cycles);
    new_frames = 1'b1;
    run_cycles(2000);
    urgent_flip_permil = 0;
    rel_urgent = '0;
    drain("after reset");

    if (errors != 0) $fatal(1, "[%s] %0d errors", Name, errors);
    $display("[%s] done after %0d cycles", Name, cycle);
    finished = 1'b1;
  end

  always begin
    wait (run);
    #5 clk = ~clk;
  end

endmodule
