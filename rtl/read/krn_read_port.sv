// Read engine port

module krn_read_port
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type cell_addr_t = logic,
    parameter type rd_frame_t = logic,
    parameter type rd_beat_t = logic,
    parameter type rd_stat_t = logic,
    parameter type bank_rd_rsp_t = logic
) (
    input  logic               clk,
    input  logic               rst_n,
    // frames entering the window
    input  logic               frame_valid,
    input  rd_frame_t          frame,
    output logic               frame_ready,
    input  logic               head_drop,
    // beats to egress
    output logic               beat_valid,
    output rd_beat_t           beat,
    input  logic               beat_ready,
    input  logic               cell_skip,
    output rd_stat_t           stat,
    // cell reads, lane 0 for even cells and lane 1 for odd cells of a frame
    output logic         [1:0] req_valid,
    output cell_addr_t   [1:0] req_addr,
    input  logic         [1:0] req_grant,
    input  logic         [1:0] rsp_valid,
    input  bank_rd_rsp_t [1:0] rsp
);

  `include "krn_params.svh"

  localparam int unsigned Frames = Cfg.window_frames;
  localparam int unsigned FrameIdxBits = WindowBits;
  localparam int unsigned FrameCountBits = $clog2(Frames + 1);
  localparam int unsigned Slots = Cfg.prefetch_cells;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned SlotCountBits = $clog2(Slots + 1);
  localparam int unsigned PosBits = $clog2(MaxFrameCells + Slots) + 1;
  localparam int unsigned CellShift = $clog2(Cfg.cell_bytes);
  localparam int unsigned BeatBytes = DataBits / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned BeatCountBits = $clog2(MaxFrameCells * BeatsPerCell + 1);
  localparam int unsigned BeatIdxBits = krn_clog2(BeatsPerCell);
  localparam int unsigned Latency = Cfg.bank_read_latency;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);

  typedef logic [PosBits-1:0] pos_t;
  typedef logic [Slots-1:0] slot_vec_t;

  typedef struct packed {
    logic [CellBits-1:0] data;
    cell_addr_t          addr;
  } slot_t;

  typedef struct packed {
    pos_t       pos;
    cell_addr_t addr;
    logic       link_needed;
  } tag_t;

  // Reject sizes the pointer arithmetic cannot wrap
  if ((Frames & (Frames - 1)) != 0 || (Slots & (Slots - 1)) != 0 || Slots < 4) begin : g_bad_size
    $error("window_frames and prefetch_cells must be powers of two, prefetch_cells at least 4");
  end

  function automatic logic [FrameCellBits-1:0] cells_of(input logic [LenBits-1:0] len);
    logic [LenBits:0] sum;
    sum = {1'b0, len} + (LenBits + 1)'(Cfg.cell_bytes - 1);
    return FrameCellBits'(sum >> CellShift);
  endfunction

  function automatic logic [BeatCountBits-1:0] beats_of(input logic [LenBits-1:0] len);
    logic [LenBits:0] sum;
    sum = {1'b0, len} + (LenBits + 1)'(BeatBytes - 1);
    return BeatCountBits'(sum >> BeatShift);
  endfunction

  // Window ring
  cell_addr_t                      ring_cell0       [ Frames];
  cell_addr_t                      ring_cell1       [ Frames];
  logic       [       LenBits-1:0] ring_len         [ Frames];
  logic       [  FrameIdxBits-1:0] head_idx;
  logic       [  FrameIdxBits-1:0] tail_idx;
  logic       [  FrameIdxBits-1:0] load_idx;
  logic       [FrameCountBits-1:0] ring_count;
  logic       [FrameCountBits-1:0] fetch_offset;
  logic                            accept;

  // Head frame
  logic                            head_valid;
  logic       [       LenBits-1:0] head_len;
  logic       [ FrameCellBits-1:0] head_cells_total;
  logic       [ FrameCellBits-1:0] head_cells_sent;
  logic       [ FrameCellBits-1:0] head_cells_left;
  logic       [ BeatCountBits-1:0] beat_step;
  logic       [ BeatCountBits-1:0] head_beats_total;
  logic       [ BeatCountBits-1:0] head_beats_sent;
  logic       [   BeatIdxBits-1:0] beat_idx;
  logic                            drop;
  logic                            beat_fire;
  logic                            beat_last;
  logic                            beat_cell_end;
  logic                            cell_sent;
  logic                            retire;
  pos_t                            unsent_pos;
  pos_t                            drop_pos;

  // Fetch frame and its two chains
  logic                            fetch_active;
  pos_t                            next_base;
  logic       [       LenBits-1:0] load_len;
  logic       [ FrameCellBits-1:0] load_cells;
  logic                            can_load;
  logic                            load;
  logic                            finish;
  logic       [               1:0] chain_have;
  logic       [               1:0] chain_wait;
  logic       [               1:0] chain_done;
  logic       [               1:0] link_now;
  cell_addr_t                      chain_addr       [      2];
  pos_t                            chain_pos        [      2];
  logic       [ FrameCellBits-1:0] chain_left       [      2];

  // Returns and prefetch slots
  tag_t                            tag_pipe         [      2] [Latency];
  logic       [               1:0] tag_pipe_valid   [Latency];
  tag_t       [               1:0] ret_tag;
  logic       [               1:0] ret_live;
  slot_vec_t                       slot_valid;
  slot_vec_t                       slot_set;
  slot_vec_t                       slot_clear;
  logic       [      SlotBits-1:0] slot_offset      [  Slots];
  logic       [               1:0] ram_wr_en;
  logic       [      SlotBits-2:0] ram_wr_addr      [      2];
  slot_t                           ram_wr_data      [      2];
  slot_t                           ram_rd_data      [      2];

  // Output stage
  pos_t                            rd_ptr;
  logic                            rd_go;
  logic                            rd_busy;
  logic                            rd_parity;
  logic       [  OutCountBits-1:0] out_count;
  logic                            out_valid;
  logic                            out_space;
  slot_t                           out_cell;

  // Head frame report
  pos_t                            frontier;
  logic       [ SlotCountBits-1:0] run_length;
  pos_t                            avail_raw;
  logic       [ SlotCountBits-1:0] avail;

  // Accept frames into the ring
  assign frame_ready = (ring_count != FrameCountBits'(Frames));
  assign accept      = frame_valid && frame_ready;

  always_ff @(posedge clk) begin
    if (accept) begin
      ring_cell0[tail_idx] <= frame.desc.cell0;
      ring_cell1[tail_idx] <= frame.desc.cell1;
      ring_len[tail_idx]   <= frame.desc.len;
    end
  end

  // Describe the head frame
  assign head_valid = (ring_count != '0);
  assign head_len = ring_len[head_idx];
  assign head_cells_total = cells_of(head_len);
  assign head_beats_total = beats_of(head_len);
  assign head_cells_left = head_cells_total - head_cells_sent;
  assign drop = head_drop && head_valid;
  assign drop_pos = unsent_pos + PosBits'(head_cells_total);

  // Form the beat from the front cell. A skipped cell leaves in a single beat, because a drained
  // frame needs only the release of each cell.
  assign beat_valid = out_valid && head_valid;
  assign beat_last = cell_skip ? (head_cells_left == FrameCellBits'(1))
      : ((head_beats_total - head_beats_sent) == BeatCountBits'(1));
  assign beat_cell_end = beat_last || cell_skip || (beat_idx == BeatIdxBits'(BeatsPerCell - 1));
  assign beat_step = cell_skip ? BeatCountBits'(BeatsPerCell - int'(beat_idx)) : BeatCountBits'(1);
  assign beat_fire = beat_valid && beat_ready;
  assign cell_sent = beat_fire && beat_cell_end;
  assign retire = drop || (beat_fire && beat_last);

  always_comb begin
    beat           = '0;
    beat.data      = out_cell.data[beat_idx*DataBits+:DataBits];
    beat.last      = beat_last;
    beat.cell_end  = beat_cell_end;
    beat.cell_addr = out_cell.addr;
    for (int unsigned byte_idx = 0; byte_idx < KeepBits; byte_idx++) begin
      beat.keep[byte_idx] = !beat_last || (head_len[BeatShift-1:0] == '0) ||
                            (BeatShift'(byte_idx) < head_len[BeatShift-1:0]);
    end
  end

  // Track the ring and the head frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_idx        <= '0;
      tail_idx        <= '0;
      ring_count      <= '0;
      head_cells_sent <= '0;
      head_beats_sent <= '0;
      beat_idx        <= '0;
      unsent_pos      <= '0;
    end else begin
      if (accept) begin
        tail_idx <= tail_idx + 1'b1;
      end
      if (retire) begin
        head_idx <= head_idx + 1'b1;
      end
      ring_count <= ring_count + FrameCountBits'(accept) - FrameCountBits'(retire);

      if (retire) begin
        head_cells_sent <= '0;
        head_beats_sent <= '0;
        beat_idx        <= '0;
      end else if (beat_fire) begin
        head_beats_sent <= head_beats_sent + beat_step;
        head_cells_sent <= head_cells_sent + FrameCellBits'(beat_cell_end);
        beat_idx        <= beat_cell_end ? '0 : beat_idx + 1'b1;
      end

      if (drop) begin
        unsent_pos <= drop_pos;
      end else if (cell_sent) begin
        unsent_pos <= unsent_pos + 1'b1;
      end
    end
  end

  // Pick the next frame to fetch
  assign load_idx   = head_idx + fetch_offset[FrameIdxBits-1:0];
  assign load_len   = ring_len[load_idx];
  assign load_cells = cells_of(load_len);
  assign can_load   = (fetch_offset < ring_count);

  // Finish a frame in the cycle its last cells are granted, so short frames leave no bubble
  always_comb begin
    for (int unsigned chain = 0; chain < 2; chain++) begin
      chain_done[chain] = (!chain_have[chain] && !chain_wait[chain]) ||
                          (req_grant[chain] && chain_left[chain] == FrameCellBits'(1));
    end
  end

  assign finish = fetch_active && (chain_done == 2'b11);
  assign load   = (!fetch_active || finish) && can_load && !drop;

  // Request a returned link in the cycle it arrives. This path runs from the bank RAM output
  // through the arbiter, and it is kept because a registered link costs a cycle on every
  // chain step, which leaves two chains too close to the 0.61 cells per cycle of a long frame.
  always_comb begin
    for (int unsigned chain = 0; chain < 2; chain++) begin
      pos_t ahead;
      ahead = chain_pos[chain] - unsent_pos;
      link_now[chain] = ret_live[chain] && ret_tag[chain].link_needed && chain_wait[chain];
      req_valid[chain] = fetch_active && (chain_have[chain] || link_now[chain]) &&
                         (ahead < PosBits'(Slots));
      req_addr[chain] = link_now[chain] ? rsp[chain].link : chain_addr[chain];
    end
  end

  // Step the chains
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_active <= 1'b0;
      fetch_offset <= '0;
      next_base    <= '0;
      chain_have   <= '0;
      chain_wait   <= '0;
      for (int unsigned chain = 0; chain < 2; chain++) begin
        chain_addr[chain] <= '0;
        chain_pos[chain]  <= '0;
        chain_left[chain] <= '0;
      end
    end else begin
      for (int unsigned chain = 0; chain < 2; chain++) begin
        if (req_grant[chain]) begin
          chain_have[chain] <= 1'b0;
          chain_wait[chain] <= (chain_left[chain] != FrameCellBits'(1));
          chain_pos[chain]  <= chain_pos[chain] + PosBits'(2);
          chain_left[chain] <= chain_left[chain] - 1'b1;
        end
        if (link_now[chain] && !req_grant[chain]) begin
          chain_have[chain] <= 1'b1;
          chain_wait[chain] <= 1'b0;
          chain_addr[chain] <= rsp[chain].link;
        end
      end

      if (load) begin
        fetch_active  <= 1'b1;
        next_base     <= next_base + PosBits'(load_cells);
        chain_have    <= {load_cells != FrameCellBits'(1), 1'b1};
        chain_wait    <= '0;
        chain_addr[0] <= ring_cell0[load_idx];
        chain_addr[1] <= ring_cell1[load_idx];
        chain_pos[0]  <= next_base;
        chain_pos[1]  <= next_base + 1'b1;
        chain_left[0] <= (load_cells + 1'b1) >> 1;
        chain_left[1] <= load_cells >> 1;
      end else if (finish) begin
        fetch_active <= 1'b0;
      end

      // Move past a dropped head, and stop its fetch if it is still running
      if (drop) begin
        if (fetch_offset == '0) begin
          next_base <= drop_pos;
        end else if (fetch_offset == FrameCountBits'(1) && fetch_active) begin
          fetch_active <= 1'b0;
        end
      end

      fetch_offset <= fetch_offset + FrameCountBits'(load) -
                      FrameCountBits'(retire && fetch_offset != '0);
    end
  end

  // Carry each read's tag through the bank latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < Latency; stage++) begin
        tag_pipe_valid[stage] <= '0;
        tag_pipe[0][stage]    <= '0;
        tag_pipe[1][stage]    <= '0;
      end
    end else begin
      tag_pipe_valid[0] <= req_grant;
      for (int unsigned chain = 0; chain < 2; chain++) begin
        tag_pipe[chain][0] <= '{
            pos: chain_pos[chain],
            addr: req_addr[chain],
            link_needed: (chain_left[chain] != FrameCellBits'(1))
        };
        for (int unsigned stage = 1; stage < Latency; stage++) begin
          tag_pipe[chain][stage] <= tag_pipe[chain][stage-1];
        end
      end
      for (int unsigned stage = 1; stage < Latency; stage++) begin
        tag_pipe_valid[stage] <= tag_pipe_valid[stage-1];
      end
    end
  end

  // Keep returns that still have a slot. Reads of a dropped frame fall behind unsent_pos.
  always_comb begin
    for (int unsigned chain = 0; chain < 2; chain++) begin
      pos_t ahead;
      ret_tag[chain]  = tag_pipe[chain][Latency-1];
      ahead           = ret_tag[chain].pos - unsent_pos;
      ret_live[chain] = rsp_valid[chain] && (ahead < PosBits'(Slots));
    end
  end

  // Route returns to the even and odd slot RAMs. Returns of one cycle were granted in one cycle
  // to the two chains of one frame, so their slots differ in parity and each RAM takes one write.
  always_comb begin
    ram_wr_en   = '0;
    ram_wr_addr = '{default: '0};
    ram_wr_data = '{default: '0};
    slot_set    = '0;
    for (int unsigned chain = 0; chain < 2; chain++) begin
      logic [SlotBits-1:0] slot;
      slot = ret_tag[chain].pos[SlotBits-1:0];
      if (ret_live[chain]) begin
        ram_wr_en[slot[0]]   = 1'b1;
        ram_wr_addr[slot[0]] = slot[SlotBits-1:1];
        ram_wr_data[slot[0]] = '{data: rsp[chain].data, addr: ret_tag[chain].addr};
        slot_set[slot]       = 1'b1;
      end
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_ram
    krn_ram_1r1w #(
        .Depth(Slots / 2),
        .Width($bits(slot_t))
    ) u_ram (
        .clk    (clk),
        .wr_en  (ram_wr_en[half]),
        .wr_addr(ram_wr_addr[half]),
        .wr_data(ram_wr_data[half]),
        .rd_en  (rd_go && (rd_ptr[0] == 1'(half))),
        .rd_addr(rd_ptr[SlotBits-1:1]),
        .rd_data(ram_rd_data[half])
    );
  end

  // Free the slot of a sent cell, and every slot of a dropped head
  always_comb begin
    slot_clear  = '0;
    slot_offset = '{default: '0};
    if (cell_sent) begin
      slot_clear[unsent_pos[SlotBits-1:0]] = 1'b1;
    end
    if (drop) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        slot_offset[slot] = SlotBits'(slot) - unsent_pos[SlotBits-1:0];
        if (FrameCellBits'(slot_offset[slot]) < head_cells_total ||
            head_cells_total >= FrameCellBits'(Slots)) begin
          slot_clear[slot] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else begin
      slot_valid <= (slot_valid | slot_set) & ~slot_clear;
    end
  end

  // Read buffered cells in order into the output queue
  assign rd_go = !drop && slot_valid[rd_ptr[SlotBits-1:0]] &&
                 ((out_count + OutCountBits'(rd_busy)) < OutCountBits'(OutDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr    <= '0;
      rd_busy   <= 1'b0;
      rd_parity <= 1'b0;
    end else begin
      // Rewind past a dropped head. Cells of the next frame keep their slots until sent, so
      // any of them already in the output queue are simply read again.
      if (drop) begin
        rd_ptr <= drop_pos;
      end else if (rd_go) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      rd_busy   <= rd_go;
      rd_parity <= rd_ptr[0];
    end
  end

  krn_fifo #(
      .data_t(slot_t),
      .Depth (OutDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (drop),
      .in_valid (rd_busy),
      .in_ready (out_space),
      .in_data  (ram_rd_data[rd_parity]),
      .out_valid(out_valid),
      .out_ready(cell_sent),
      .out_data (out_cell),
      .count    (out_count)
  );

  // Measure the run of filled slots from the first unsent cell
  always_comb begin
    slot_vec_t rotated;
    slot_vec_t holes;
    slot_vec_t first_hole;
    rotated    = slot_vec_t'({slot_valid, slot_valid} >> unsent_pos[SlotBits-1:0]);
    holes      = ~rotated;
    first_hole = holes & (~holes + slot_vec_t'(1));
    run_length = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (first_hole[slot]) begin
        run_length |= SlotCountBits'(slot);
      end
    end
    if (holes == '0) begin
      run_length = SlotCountBits'(Slots);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frontier <= '0;
    end else begin
      frontier <= unsent_pos + PosBits'(run_length);
    end
  end

  // Report the head frame. The frontier lags a cycle, so head_cells can only under-count.
  assign avail_raw = frontier - unsent_pos;
  assign avail     = (avail_raw <= PosBits'(Slots)) ? SlotCountBits'(avail_raw) : '0;

  always_comb begin
    stat            = '0;
    stat.head_valid = head_valid;
    if (head_valid) begin
      stat.head_all   = (FrameCellBits'(avail) >= head_cells_left);
      stat.head_cells = stat.head_all ? head_cells_left : FrameCellBits'(avail);
    end
  end

`ifndef SYNTHESIS
  // Checks
  property p_drop_before_start;
    @(posedge clk) disable iff (!rst_n) head_drop |-> head_valid && (head_beats_sent == '0) && !beat_fire;
  endproperty
  property p_returns_split;
    @(posedge clk) disable iff (!rst_n)
      (ret_live == 2'b11) |-> (ret_tag[0].pos[0] != ret_tag[1].pos[0]);
  endproperty
  property p_link_awaited_0;
    @(posedge clk) disable iff (!rst_n)
      ret_live[0] && ret_tag[0].link_needed |-> chain_wait[0] || drop;
  endproperty
  property p_link_awaited_1;
    @(posedge clk) disable iff (!rst_n)
      ret_live[1] && ret_tag[1].link_needed |-> chain_wait[1] || drop;
  endproperty
  property p_grant_requested;
    @(posedge clk) disable iff (!rst_n) (req_grant & ~req_valid) == '0;
  endproperty
  property p_read_near_head;
    @(posedge clk) disable iff (!rst_n) PosBits'(rd_ptr - unsent_pos) <= PosBits'(OutDepth + 1);
  endproperty
  property p_out_room;
    @(posedge clk) disable iff (!rst_n) rd_busy |-> out_space;
  endproperty
  property p_offset_bounded;
    @(posedge clk) disable iff (!rst_n) fetch_offset <= ring_count;
  endproperty
  property p_beat_held;
    @(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready && !head_drop |=> beat_valid && (!$stable(
        cell_skip
    ) || $stable(
        beat
    ));
  endproperty
  a_drop_before_start :
  assert property (p_drop_before_start);
  a_returns_split :
  assert property (p_returns_split);
  a_link_awaited_0 :
  assert property (p_link_awaited_0);
  a_link_awaited_1 :
  assert property (p_link_awaited_1);
  a_grant_requested :
  assert property (p_grant_requested);
  a_read_near_head :
  assert property (p_read_near_head);
  a_out_room :
  assert property (p_out_room);
  a_offset_bounded :
  assert property (p_offset_bounded);
  a_beat_held :
  assert property (p_beat_held);
`endif

endmodule
