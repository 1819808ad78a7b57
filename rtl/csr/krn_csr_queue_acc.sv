// Egress queue sums of one port

module krn_csr_queue_acc
  import krn_pkg::*;
#(
  parameter int unsigned NumEntries = 13,
  parameter int unsigned FrameBits = 9,
  parameter int unsigned ByteBits = 22,
  parameter int unsigned DropBits = 9,
  parameter int unsigned IncBits = 14,
  localparam int unsigned IndexBits = krn_clog2(NumEntries)
) (
  input  logic                 clk,
  input  logic                 rst_n,
  // egress event of this cycle
  input  logic                 evt_frame,
  input  logic                 evt_drop,
  input  logic [IndexBits-1:0] evt_queue,
  input  logic [IncBits-1:0]   evt_bytes,
  // flush read, sums a cycle later
  input  logic                 flush_en,
  input  logic [IndexBits-1:0] flush_queue,
  output logic [FrameBits-1:0] flush_frames,
  output logic [ByteBits-1:0]  flush_bytes,
  output logic [DropBits-1:0]  flush_drops
);

  typedef struct packed {
    logic [FrameBits-1:0] frames;
    logic [ByteBits-1:0]  bytes;
    logic [DropBits-1:0]  drops;
  } sums_t;

  localparam int unsigned Width = $bits(sums_t);

  logic                  evt_ok;
  logic                  flush_ok;
  logic                  upd_valid;
  logic                  upd_known;
  logic [IndexBits-1:0]  upd_queue;
  sums_t                 upd_inc;
  sums_t                 upd_ram;
  sums_t                 upd_base;
  sums_t                 wr_sums;
  logic                  wr_ok;
  logic                  prev_valid;
  logic [IndexBits-1:0]  prev_queue;
  sums_t                 prev_sums;
  logic                  flush_known;
  logic [IndexBits-1:0]  flush_index;
  sums_t                 flush_ram;
  sums_t                 flush_sums;
  logic [NumEntries-1:0] written;

  // Keep the RAM ports off for an index outside the table. This happens only before the first
  // reset edge, when a simulation starts with random register values.
  assign evt_ok   = (evt_frame || evt_drop) && (evt_queue <= IndexBits'(NumEntries - 1));
  assign flush_ok = flush_en && (flush_queue <= IndexBits'(NumEntries - 1));
  assign wr_ok    = upd_valid && (upd_queue <= IndexBits'(NumEntries - 1));

  // Two copies take the same writes, one read for the update and one for the flush
  krn_ram_1r1w #(
    .Depth(NumEntries),
    .Width(Width)
  ) u_update_copy (
    .clk    (clk),
    .wr_en  (wr_ok),
    .wr_addr(upd_queue),
    .wr_data(wr_sums),
    .rd_en  (evt_ok),
    .rd_addr(evt_queue),
    .rd_data(upd_ram)
  );

  krn_ram_1r1w #(
    .Depth(NumEntries),
    .Width(Width)
  ) u_flush_copy (
    .clk    (clk),
    .wr_en  (wr_ok),
    .wr_addr(upd_queue),
    .wr_data(wr_sums),
    .rd_en  (flush_ok),
    .rd_addr(flush_queue),
    .rd_data(flush_ram)
  );

  // Register the event and the flush address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid   <= 1'b0;
      upd_known   <= 1'b0;
      upd_queue   <= '0;
      upd_inc     <= '0;
      flush_known <= 1'b0;
      flush_index <= '0;
    end else begin
      upd_valid   <= evt_ok;
      upd_known   <= evt_ok && written[evt_queue];
      upd_queue   <= evt_queue;
      upd_inc     <= '{
        frames: FrameBits'(evt_frame),
        bytes: evt_frame ? ByteBits'(evt_bytes) : '0,
        drops: DropBits'(evt_drop)
      };
      flush_known <= flush_ok && written[flush_queue];
      flush_index <= flush_queue;
    end
  end

  // Add the event, taking the previous write when the RAM still holds the old sums
  always_comb begin
    if (prev_valid && (prev_queue == upd_queue)) begin
      upd_base = prev_sums;
    end else if (upd_known) begin
      upd_base = upd_ram;
    end else begin
      upd_base = '0;
    end
    wr_sums.frames = upd_base.frames + upd_inc.frames;
    wr_sums.bytes  = upd_base.bytes + upd_inc.bytes;
    wr_sums.drops  = upd_base.drops + upd_inc.drops;
  end

  // Mark written entries, since the RAMs hold no reset value
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
      prev_queue <= '0;
      prev_sums  <= '0;
      written    <= '0;
    end else begin
      prev_valid <= wr_ok;
      prev_queue <= upd_queue;
      prev_sums  <= wr_sums;
      if (wr_ok) begin
        written[upd_queue] <= 1'b1;
      end
    end
  end

  // Return the sums up to the event before the flush cycle
  always_comb begin
    if (prev_valid && (prev_queue == flush_index)) begin
      flush_sums = prev_sums;
    end else if (flush_known) begin
      flush_sums = flush_ram;
    end else begin
      flush_sums = '0;
    end
  end

  assign flush_frames = flush_sums.frames;
  assign flush_bytes  = flush_sums.bytes;
  assign flush_drops  = flush_sums.drops;

`ifndef SYNTHESIS
  // checks
  a_one_event: assert property (@(posedge clk) disable iff (!rst_n) !(evt_frame && evt_drop));
  a_event_queue: assert property (@(posedge clk) disable iff (!rst_n)
    (evt_frame || evt_drop) |-> (int'(evt_queue) < NumEntries));
`endif

endmodule
