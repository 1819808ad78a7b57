// Counter bank of one port

module krn_csr_count_bank
  import krn_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgLarge,
  parameter int unsigned NumSlots = 160,
  parameter int unsigned IncBits = 14,
  parameter int unsigned FlushPeriod = 256,
  localparam int unsigned SlotBits = $clog2(NumSlots)
) (
  input  logic                               clk,
  input  logic                               rst_n,
  // increments of this cycle, unused slots and bits are left out
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [NumSlots-1:0][IncBits-1:0]   inc,
  /* verilator lint_on UNUSEDSIGNAL */
  // counter read
  output logic                               ready,
  input  logic                               read_req,
  input  logic [SlotBits-1:0]                read_slot,
  output logic                               read_valid,
  output logic [Cfg.counter_bits-1:0]        read_count
);

  `include "krn_params.svh"

  localparam int unsigned DeltaMaxBits = $clog2(FlushPeriod * ((1 << IncBits) - 1) + 1);

  // width of the pending count of one slot
  // A pending count holds FlushPeriod cycles of its largest increment, so it never wraps
  // between two flushes.
  function automatic int unsigned delta_bits(input int unsigned slot);
    int unsigned bits;
    bits = krn_csr_pkg::slot_inc_bits(slot, NumPorts);
    return (bits == 0) ? 0 : $clog2(FlushPeriod * ((1 << bits) - 1) + 1);
  endfunction

  // flush sequence
  logic [SlotBits-1:0]     sequence_slot;
  logic                    init_pass;
  logic                    flush_read;
  logic [SlotBits-1:0]     flush_slot;
  logic [DeltaMaxBits-1:0] flush_delta;
  logic [NumSlots-1:0][DeltaMaxBits-1:0] delta_view;

  assign ready      = !init_pass;
  assign flush_read = read_req && !init_pass;
  assign flush_slot = flush_read ? read_slot : sequence_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_slot <= '0;
      init_pass     <= 1'b1;
    end else if (!flush_read) begin
      if (sequence_slot == SlotBits'(NumSlots - 1)) begin
        sequence_slot <= '0;
        init_pass     <= 1'b0;
      end else begin
        sequence_slot <= sequence_slot + 1'b1;
      end
    end
  end

  // pending counts, the flushed one restarts from this cycle's increment
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    localparam int unsigned Bits = delta_bits(slot);
    if (Bits == 0) begin : g_none
      assign delta_view[slot] = '0;
    end else begin : g_delta
      logic [Bits-1:0] delta;
      logic            flushed;

      assign flushed = (flush_slot == SlotBits'(slot));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          delta <= '0;
        end else begin
          delta <= (flushed ? '0 : delta) + Bits'(inc[slot]);
        end
      end

      assign delta_view[slot] = DeltaMaxBits'(delta);

`ifndef SYNTHESIS
      // checks
      a_no_wrap: assert property (@(posedge clk) disable iff (!rst_n)
        (flushed || ((Bits + 1)'(delta) + (Bits + 1)'(inc[slot]) < (Bits + 1)'(1 << Bits))));
`endif
    end
  end

  assign flush_delta = delta_view[flush_slot];

  // read-modify-write
  logic                    add_valid;
  logic                    add_read;
  logic                    add_init;
  logic [SlotBits-1:0]     add_slot;
  logic [DeltaMaxBits-1:0] add_delta;
  logic [CounterBits-1:0]  ram_count;
  logic [CounterBits-1:0]  base_count;
  logic [CounterBits-1:0]  sum_count;
  logic                    last_valid;
  logic                    last_read;
  logic [SlotBits-1:0]     last_slot;
  logic [CounterBits-1:0]  last_count;

  // Keep the RAM ports off while a slot register holds no slot. This happens only before the
  // first reset edge, when a simulation starts with random register values.
  logic write_slot_ok;
  logic read_slot_ok;

  assign write_slot_ok = (add_slot <= SlotBits'(NumSlots - 1));
  assign read_slot_ok  = (flush_slot <= SlotBits'(NumSlots - 1));

  krn_ram_1r1w #(
    .Depth(NumSlots),
    .Width(CounterBits)
  ) u_counts (
    .clk    (clk),
    .wr_en  (add_valid && write_slot_ok),
    .wr_addr(add_slot),
    .wr_data(sum_count),
    .rd_en  (read_slot_ok),
    .rd_addr(flush_slot),
    .rd_data(ram_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid <= 1'b0;
      add_read  <= 1'b0;
      add_init  <= 1'b0;
      add_slot  <= '0;
      add_delta <= '0;
    end else begin
      add_valid <= 1'b1;
      add_read  <= flush_read;
      add_init  <= init_pass;
      add_slot  <= flush_slot;
      add_delta <= flush_delta;
    end
  end

  // The RAM returns the old count when the previous cycle wrote the same slot, so take the
  // written count instead. The first pass after reset writes zero plus the pending count.
  always_comb begin
    if (add_init) begin
      base_count = '0;
    end else if (last_valid && (last_slot == add_slot)) begin
      base_count = last_count;
    end else begin
      base_count = ram_count;
    end
    sum_count = base_count + CounterBits'(add_delta);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_read  <= 1'b0;
      last_slot  <= '0;
      last_count <= '0;
    end else begin
      last_valid <= add_valid;
      last_read  <= add_read;
      last_slot  <= add_slot;
      last_count <= sum_count;
    end
  end

  assign read_valid = last_read;
  assign read_count = last_count;

`ifndef SYNTHESIS
  // checks
  int unsigned since_wrap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_wrap <= 0;
    end else if (!flush_read && sequence_slot == SlotBits'(NumSlots - 1)) begin
      since_wrap <= 0;
    end else begin
      since_wrap <= since_wrap + 1;
    end
  end

  a_flush_period: assert property (@(posedge clk) disable iff (!rst_n) since_wrap < FlushPeriod);
  a_read_when_ready: assert property (@(posedge clk) disable iff (!rst_n) read_req |-> ready);
  a_read_slot_range: assert property (@(posedge clk) disable iff (!rst_n)
    read_req |-> (int'(read_slot) < NumSlots));
`endif

endmodule
