// Counter slots of the CSR block

package krn_csr_pkg;

  // slots of one port's counter RAM
  localparam int unsigned NumCountSlots = 160;
  localparam int unsigned PortSlots = 64;
  localparam int unsigned QueueSlotBase = 64;
  localparam int unsigned QueueSlotStride = 16;
  localparam int unsigned NumQueueKinds = 6;
  localparam int unsigned ByteIncBits = 14;
  // A bank visits its 160 slots in turn, and a register read takes one extra visit at most every
  // 6 cycles, so every slot is flushed within 192 cycles.
  localparam int unsigned FlushPeriod = 192;

  // per-port slots
  localparam int unsigned SlotRxBytes = 21;
  localparam int unsigned SlotPfcTx = 32;
  localparam int unsigned SlotPfcRx = 40;
  localparam int unsigned SlotWdFire = 48;
  localparam int unsigned SlotWdStorm = 56;

  // per-queue kinds
  localparam int unsigned KindEcnMark = 0;
  localparam int unsigned KindWredDrop = 1;
  localparam int unsigned KindPfcDrop = 2;
  localparam int unsigned KindTxFrames = 3;
  localparam int unsigned KindTxBytes = 4;
  localparam int unsigned KindWdDrop = 5;

  function automatic int unsigned queue_slot(input int unsigned kind, input int unsigned queue_index);
    return QueueSlotBase + QueueSlotStride * kind + queue_index;
  endfunction

  // Bits of one cycle's increment of a slot, zero for an unused slot
  function automatic int unsigned slot_inc_bits(input int unsigned slot,
                                                input int unsigned num_ports);
    int unsigned kind;
    int unsigned queue_index;
    if (slot < SlotRxBytes || (slot >= SlotPfcTx && slot < PortSlots)) begin
      return 1;
    end
    if (slot == SlotRxBytes) begin
      return ByteIncBits;
    end
    if (slot < QueueSlotBase || slot >= NumCountSlots) begin
      return 0;
    end
    kind        = (slot - QueueSlotBase) / QueueSlotStride;
    queue_index = (slot - QueueSlotBase) % QueueSlotStride;
    if (queue_index >= krn_pkg::NumQueues) begin
      return 0;
    end
    if (kind == KindEcnMark || kind == KindWredDrop || kind == KindPfcDrop) begin
      return $clog2(num_ports + 1);
    end
    return (kind == KindTxBytes) ? ByteIncBits : 1;
  endfunction

  // port setting registers, by word address
  localparam int unsigned WordBits = 10;

  // tables of 16 words, entry in the low four bits
  localparam logic [5:0] BlockHead = 6'd0;
  localparam logic [5:0] BlockReserve = 6'd1;
  localparam logic [5:0] BlockGroup = 6'd2;
  localparam logic [5:0] BlockQueueLimit = 6'd3;
  localparam logic [5:0] BlockQuantum = 6'd4;
  localparam logic [5:0] BlockQueuePrios = 6'd5;
  localparam logic [5:0] BlockPfc = 6'd6;
  localparam logic [5:0] BlockWredEn = 6'd7;
  localparam logic [5:0] BlockWredMin = 6'd8;
  localparam logic [5:0] BlockWredMax = 6'd9;
  localparam logic [5:0] BlockWredSlope = 6'd10;
  localparam logic [5:0] BlockShaperRate = 6'd12;
  localparam logic [5:0] BlockShaperBurst = 6'd13;
  localparam logic [5:0] BlockTail = 6'd14;

  // Whether a word of the port settings holds a register
  function automatic logic setting_mapped(input logic [9:0] word);
    logic [3:0] entry;
    entry = word[3:0];
    unique case (word[9:4])
      BlockHead:        return (entry <= 4'd5) || (entry >= 4'd8);
      BlockReserve:     return (entry[2:0] < 3'(krn_pkg::NumGroups));
      BlockGroup:       return entry[3] ? 1'b1 : (entry[2:0] < 3'(krn_pkg::NumGroups));
      BlockQueueLimit, BlockQuantum, BlockQueuePrios, BlockWredMin, BlockWredMax, BlockWredSlope,
      BlockShaperRate, BlockShaperBurst:
                        return (entry < 4'(krn_pkg::NumQueues));
      BlockPfc:         return (entry == 4'd0) || (entry >= 4'd4 && entry <= 4'd9)
                            || (entry == 4'd12);
      BlockWredEn:      return (entry == 4'd0);
      BlockTail:        return (entry <= 4'd1) || (entry >= 4'd4 && entry <= 4'd9);
      default:          return 1'b0;
    endcase
  endfunction

endpackage
