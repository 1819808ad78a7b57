// Ingress cell writer and discard release

module krn_ingress_writer
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter int unsigned Port = 0,
    parameter type cell_addr_t = logic,
    parameter type alloc_req_t = logic,
    parameter type alloc_rsp_t = logic,
    parameter type cell_wr_t = logic,
    parameter type rel_t = logic,
    parameter type frame_t = logic,
    parameter type cell_entry_t = logic,
    parameter type start_rec_t = logic,
    parameter type verdict_t = logic,
    parameter type end_rec_t = logic
) (
    input  logic              clk,
    input  logic              rst_n,
    // queued cells
    input  logic              cell_valid,
    input  cell_entry_t       cell_head,
    output logic              cell_pop,
    // frame records
    input  logic              start_valid,
    input  start_rec_t        start_head,
    output logic              start_pop,
    input  logic              verdict_valid,
    input  verdict_t          verdict_head,
    output logic              verdict_pop,
    input  logic              end_valid,
    input  end_rec_t          end_head,
    output logic              end_pop,
    // allocation and cell writes
    output alloc_req_t        alloc_req,
    input  alloc_rsp_t        alloc_rsp,
    output logic              cell_wr_valid,
    output cell_wr_t          cell_wr,
    output logic              charge_valid,
    output logic        [2:0] charge_group,
    output logic        [Cfg.num_ports-1:0] charge_dest,
    output logic        [QueueBits-1:0] charge_queue,
    // discard releases
    output logic              rel_urgent,
    output logic        [1:0] rel_valid,
    output rel_t        [1:0] rel,
    input  logic              rel_ready,
    // frame ends
    output logic              frame_valid,
    output frame_t            frame,
    input  logic              frame_ready,
    // discards
    output logic              disc_bad,
    output logic              disc_oversize,
    output logic              disc_runt,
    output logic              disc_empty,
    output logic              disc_alloc,
    // admitted frames discarded at their end
    output logic              cancel_valid,
    output logic        [$clog2(Cfg.num_ports+1)-1:0] cancel_copies,
    output logic        [krn_frame_cell_bits(Cfg)-1:0] cancel_cells
);

  `include "krn_params.svh"

  localparam int unsigned RecDepth = 256;
  localparam int unsigned RecBits = $clog2(RecDepth);
  localparam int unsigned UrgentLevel = 160;
  localparam int unsigned RangeDepth = 4;
  localparam int unsigned AddrBits = $bits(cell_addr_t);

  typedef logic [RecBits:0] rec_ptr_t;

  typedef struct packed {
    rec_ptr_t   start;
    rec_ptr_t   stop;
    logic [2:0] group;
  } range_t;

  // Current frame
  logic                           open;
  logic                           cur_write;
  start_rec_t                     cur;
  verdict_t                       cur_verdict;
  logic       [FrameCellBits-1:0] taken;
  logic       [FrameCellBits-1:0] written;
  cell_addr_t                     cell0_addr;
  cell_addr_t                     cell1_addr;
  cell_addr_t                     prev_addr;
  cell_addr_t                     prev2_addr;
  rec_ptr_t                       frame_start;
  rec_ptr_t                       rec_tail;

  // This cycle
  logic                           can_start;
  logic                           active;
  start_rec_t                     info;
  verdict_t                       verdict;
  logic                           admitted;
  logic       [FrameCellBits-1:0] base_taken;
  logic       [FrameCellBits-1:0] base_written;
  logic       [FrameCellBits-1:0] taken_next;
  logic       [FrameCellBits-1:0] written_next;
  rec_ptr_t                       base_start;
  rec_ptr_t                       rec_tail_next;
  rec_ptr_t                       rec_oldest;
  logic                           rec_room;
  logic                           end_fault;
  logic                           more;
  logic                           take;
  logic                           want;
  logic                           granted;
  logic                           drop_cell;
  logic                           consume;
  logic                           close_due;
  logic                           good;
  logic                           out_free;
  logic                           close;
  logic                           done;
  logic                           counted;
  cell_addr_t                     cell0_next;
  cell_addr_t                     cell1_next;

  // Release ranges
  logic                           range_push;
  range_t                         range_in;
  logic                           range_room;
  logic                           range_valid;
  range_t                         range_head;
  logic                           range_pop;
  logic                           rel_active;
  rec_ptr_t                       rel_ptr;
  rec_ptr_t                       rel_stop;
  logic       [              2:0] rel_group;
  rec_ptr_t                       rel_left;
  logic       [      RecBits-1:1] even_row;
  logic                           rel_two;
  logic                           rel_issue;
  logic                           rd_even;
  logic                           rd_odd;
  logic       [     AddrBits-1:0] even_data;
  logic       [     AddrBits-1:0] odd_data;
  logic       [              1:0] out_valid;
  logic                           out_odd;
  logic       [              2:0] out_group;

  // Pick the frame the head cell belongs to
  assign can_start = !open && cell_valid && cell_head.first && start_valid &&
      (!start_head.requested || verdict_valid);
  assign active = open || can_start;
  assign info = open ? cur : start_head;
  assign verdict = open ? cur_verdict : verdict_head;
  assign admitted = start_head.requested && verdict_head.admit;
  assign base_taken = open ? taken : '0;
  assign base_written = open ? written : '0;
  assign base_start = open ? frame_start : rec_tail;

  // Write, drop or hold the head cell
  assign end_fault = end_valid &&
      (end_head.bad || end_head.oversize || end_head.runt || end_head.overflow);
  assign more = !end_valid || (base_taken < end_head.cells);
  assign take = active && cell_valid && (cell_head.first == (base_taken == '0)) && more;
  assign want = take && (open ? cur_write : admitted) && !end_fault && rec_room;
  assign granted = want && alloc_rsp.grant;
  assign drop_cell = take && (!(open ? cur_write : admitted) || end_fault);
  assign consume = granted || drop_cell;
  assign taken_next = base_taken + FrameCellBits'(consume);
  assign written_next = base_written + FrameCellBits'(granted);
  assign rec_tail_next = rec_tail + rec_ptr_t'(granted);

  // Close the frame once its last cell is handled
  assign close_due = active && end_valid && (taken_next == end_head.cells);
  assign good = (open ? cur_write : admitted) && !end_fault;
  assign out_free = !frame_valid || frame_ready;
  assign close = close_due && (good ? out_free : ((written_next == '0) || range_room));

  assign cell_pop = consume;
  assign start_pop = can_start;
  assign verdict_pop = can_start && start_head.requested;
  assign end_pop = close;

  assign cell0_next = (granted && (base_written == '0)) ? alloc_rsp.addr : cell0_addr;
  assign cell1_next = (granted && (base_written == FrameCellBits'(1))) ? alloc_rsp.addr :
      cell1_addr;

  // Drive the allocator and the buffer
  always_comb begin
    alloc_req.want     = want;
    alloc_req.done     = done;
    cell_wr_valid      = granted;
    cell_wr.addr       = alloc_rsp.addr;
    cell_wr.data       = cell_head.data;
    cell_wr.link_valid = (base_written >= FrameCellBits'(2));
    cell_wr.link_addr  = prev2_addr;
    charge_valid       = granted;
    charge_group       = info.group;
    charge_dest        = verdict.dest;
    charge_queue       = info.queue_id;
  end

  // End the link-half ownership a cycle after the close. The close depends on this cycle's
  // grant, and a registered done keeps the grant out of the next request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= close && (written_next != '0);
    end
  end

  // Track the current frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open        <= 1'b0;
      cur_write   <= 1'b0;
      taken       <= '0;
      written     <= '0;
      frame_start <= '0;
      rec_tail    <= '0;
    end else begin
      if (close) begin
        open <= 1'b0;
      end else if (can_start) begin
        open        <= 1'b1;
        cur_write   <= admitted;
        frame_start <= rec_tail;
      end
      if (active) begin
        taken   <= taken_next;
        written <= written_next;
      end
      rec_tail <= rec_tail_next;
    end
  end

  always_ff @(posedge clk) begin
    if (can_start) begin
      cur         <= start_head;
      cur_verdict <= verdict_head;
    end
    if (granted) begin
      prev_addr  <= alloc_rsp.addr;
      prev2_addr <= prev_addr;
      cell0_addr <= cell0_next;
      cell1_addr <= cell1_next;
    end
  end

  // Hand good frames to the replicator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid <= 1'b0;
    end else if (close && good) begin
      frame_valid <= 1'b1;
    end else if (frame_ready) begin
      frame_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (close && good) begin
      frame.desc.cell0    <= cell0_next;
      frame.desc.cell1    <= (written_next >= FrameCellBits'(2)) ? cell1_next : '0;
      frame.desc.len      <= end_head.len;
      frame.desc.prio     <= info.prio;
      frame.desc.queue_id <= info.queue_id;
      frame.desc.group    <= info.group;
      frame.desc.mark     <= 1'b0;
      frame.desc.ect      <= info.ect;
      frame.desc.vlans    <= info.vlans;
      frame.desc.ip_ver   <= info.ip_ver;
      frame.desc.copies   <= verdict.copies;
      frame.dest          <= verdict.dest;
      frame.mark          <= verdict.mark;
      frame.cells         <= written_next;
    end
  end

  // Return the descriptors of an admitted frame that is discarded
  assign cancel_valid  = close && (open ? cur_write : admitted) && !good;
  assign cancel_copies = verdict.copies;
  assign cancel_cells  = end_head.cells;

  // Count each faulty frame once, whatever admission decided
  assign counted = close;

  always_comb begin
    disc_bad      = counted && end_head.bad;
    disc_oversize = counted && end_head.oversize;
    disc_runt     = counted && end_head.runt;
    disc_empty    = counted && info.empty && !(end_head.bad || end_head.oversize || end_head.runt);
    disc_alloc    = counted && !info.empty && end_head.overflow;
  end

  // Record the cells of open and discarded frames
  assign rec_oldest = rel_active ? rel_ptr : (range_valid ? range_head.start : base_start);
  assign rec_room   = ((rec_tail - rec_oldest) < rec_ptr_t'(RecDepth));

  // Mark the discards urgent while the record is nearly full
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_urgent <= 1'b0;
    end else begin
      rel_urgent <= ((rec_tail - rec_oldest) > rec_ptr_t'(UrgentLevel));
    end
  end

  krn_ram_1r1w #(
      .Depth(RecDepth / 2),
      .Width(AddrBits)
  ) u_rec_even (
      .clk    (clk),
      .wr_en  (granted && !rec_tail[0]),
      .wr_addr(rec_tail[RecBits-1:1]),
      .wr_data(alloc_rsp.addr),
      .rd_en  (rd_even),
      .rd_addr(even_row),
      .rd_data(even_data)
  );

  krn_ram_1r1w #(
      .Depth(RecDepth / 2),
      .Width(AddrBits)
  ) u_rec_odd (
      .clk    (clk),
      .wr_en  (granted && rec_tail[0]),
      .wr_addr(rec_tail[RecBits-1:1]),
      .wr_data(alloc_rsp.addr),
      .rd_en  (rd_odd),
      .rd_addr(rel_ptr[RecBits-1:1]),
      .rd_data(odd_data)
  );

  // Queue the record range of a discarded frame
  assign range_push     = close && !good && (written_next != '0);
  assign range_in.start = base_start;
  assign range_in.stop  = rec_tail_next;
  assign range_in.group = info.group;

  krn_fifo #(
      .data_t(range_t),
      .Depth (RangeDepth)
  ) u_ranges (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (range_push),
      .in_ready (range_room),
      .in_data  (range_in),
      .out_valid(range_valid),
      .out_ready(range_pop),
      .out_data (range_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Read two recorded cells per cycle, one from each bank
  assign range_pop = !rel_active && range_valid;
  assign rel_left  = rel_stop - rel_ptr;
  assign rel_two   = (rel_left >= rec_ptr_t'(2));
  assign even_row  = rel_ptr[RecBits-1:1] + (RecBits - 1)'(rel_ptr[0]);
  assign rel_issue = rel_active && ((out_valid == '0) || rel_ready);
  assign rd_even   = rel_issue && (!rel_ptr[0] || rel_two);
  assign rd_odd    = rel_issue && (rel_ptr[0] || rel_two);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_active <= 1'b0;
      rel_ptr    <= '0;
      rel_stop   <= '0;
      rel_group  <= '0;
      out_valid  <= '0;
      out_odd    <= 1'b0;
      out_group  <= '0;
    end else begin
      if (range_pop) begin
        rel_active <= 1'b1;
        rel_ptr    <= range_head.start;
        rel_stop   <= range_head.stop;
        rel_group  <= range_head.group;
      end else if (rel_issue) begin
        rel_ptr    <= rel_ptr + (rel_two ? rec_ptr_t'(2) : rec_ptr_t'(1));
        rel_active <= (rel_left > (rel_two ? rec_ptr_t'(2) : rec_ptr_t'(1)));
      end
      if (rel_issue) begin
        out_valid <= {rel_two, 1'b1};
        out_odd   <= rel_ptr[0];
        out_group <= rel_group;
      end else if (rel_ready) begin
        out_valid <= '0;
      end
    end
  end

  // Release as discards
  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      rel[lane].iport    = PortBits'(Port);
      rel[lane].group    = out_group;
      rel[lane].copies   = CopyBits'(1);
      rel[lane].discard  = 1'b1;
      rel[lane].queue_id = '0;
    end
    rel[0].addr = cell_addr_t'(out_odd ? odd_data : even_data);
    rel[1].addr = cell_addr_t'(out_odd ? even_data : odd_data);
    rel_valid   = out_valid;
  end

`ifndef SYNTHESIS
  // checks
  property p_head_in_order;
    @(posedge clk) disable iff (!rst_n)
      (open && (taken != '0) && cell_valid && cell_head.first && end_valid) |->
          (taken == end_head.cells);
  endproperty
  property p_frame_held;
    @(posedge clk) disable iff (!rst_n) frame_valid && !frame_ready |=> frame_valid && $stable(
        frame
    );
  endproperty
  property p_rel_held;
    @(posedge clk) disable iff (!rst_n) (rel_valid != '0) && !rel_ready |=> (rel_valid == $past(
        rel_valid
    )) && $stable(
        rel
    );
  endproperty
  property p_grant_only_wanted;
    @(posedge clk) disable iff (!rst_n) alloc_rsp.grant |-> alloc_req.want;
  endproperty
  property p_no_empty_record;
    @(posedge clk) disable iff (!rst_n) end_valid |-> (end_head.cells != '0);
  endproperty
  property p_frame_fits_record;
    @(posedge clk) disable iff (!rst_n) 32'(written) <= MaxFrameCells;
  endproperty
  property p_write_admitted;
    @(posedge clk) disable iff (!rst_n) granted |-> (info.requested && verdict.admit);
  endproperty
  a_write_admitted :
  assert property (p_write_admitted);
  a_head_in_order :
  assert property (p_head_in_order);
  a_frame_held :
  assert property (p_frame_held);
  a_rel_held :
  assert property (p_rel_held);
  a_grant_only_wanted :
  assert property (p_grant_only_wanted);
  a_no_empty_record :
  assert property (p_no_empty_record);
  a_frame_fits_record :
  assert property (p_frame_fits_record);
`endif

endmodule
