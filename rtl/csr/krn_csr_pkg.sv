// Counter slots of the CSR block

package krn_csr_pkg;
  import krn_pkg::*;

  // The functions here return only at their end. Verilator adds to the coverage count of a
  // branch after the last statement of the branch, so a branch that returns is never counted.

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

  function automatic int unsigned queue_slot(input int unsigned kind,
                                             input int unsigned queue_index);
    return QueueSlotBase + QueueSlotStride * kind + queue_index;
  endfunction

  // Bits of one cycle's increment of a slot, zero for an unused slot
  function automatic int unsigned slot_inc_bits(input int unsigned slot,
                                                input int unsigned num_ports);
    int unsigned bits;
    int unsigned kind;
    int unsigned queue_index;
    bits = 0;
    if (slot < SlotRxBytes || (slot >= SlotPfcTx && slot < PortSlots)) begin
      bits = 1;
    end else if (slot == SlotRxBytes) begin
      bits = ByteIncBits;
    end else if (slot >= QueueSlotBase && slot < NumCountSlots) begin
      kind        = (slot - QueueSlotBase) / QueueSlotStride;
      queue_index = (slot - QueueSlotBase) % QueueSlotStride;
      if (queue_index < krn_pkg::NumQueues) begin
        if (kind == KindEcnMark || kind == KindWredDrop || kind == KindPfcDrop) begin
          bits = $clog2(num_ports + 1);
        end else begin
          bits = (kind == KindTxBytes) ? ByteIncBits : 1;
        end
      end
    end
    return bits;
  endfunction

  // words of one port's settings RAM (offset[9:2])
  localparam int unsigned SettingWords = 256;
  localparam int unsigned SettingBits = 8;

  typedef logic [SettingBits-1:0] setting_word_t;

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

  // single registers read by name
  localparam setting_word_t WordClass = 8'h00;
  localparam setting_word_t WordPcpMap = 8'h01;
  localparam setting_word_t WordTcMcq = 8'h02;
  localparam setting_word_t WordPrioGroup = 8'h03;
  localparam setting_word_t WordLossless = 8'h04;
  localparam setting_word_t WordDescReserve = 8'h05;
  localparam setting_word_t WordLfsrSeed = 8'h6C;
  localparam setting_word_t WordWredEn = 8'h70;
  localparam setting_word_t WordReplXoff = 8'hE8;
  localparam setting_word_t WordReplFull = 8'hE9;

  // commit steps: the curves of every queue, the other shadowed words, then the seed
  localparam int unsigned CurveSteps = 3 * NumQueues;
  localparam int unsigned StagedSteps = 42;
  localparam int unsigned CommitSteps = CurveSteps + StagedSteps + 1;

  // Whether a word of the port settings holds a register
  function automatic logic setting_mapped(input logic [9:0] word);
    logic       mapped;
    logic [3:0] entry;
    entry = word[3:0];
    unique case (word[9:4])
      BlockHead: mapped = (entry <= 4'd5) || (entry >= 4'd8);
      BlockReserve: mapped = (entry[2:0] < 3'(NumGroups));
      BlockGroup: mapped = entry[3] ? 1'b1 : (entry[2:0] < 3'(NumGroups));
      BlockQueueLimit, BlockQuantum, BlockQueuePrios, BlockWredMin, BlockWredMax, BlockWredSlope,
      BlockShaperRate, BlockShaperBurst:
      mapped = (entry < 4'(NumQueues));
      BlockPfc: mapped = (entry == 4'd0) || (entry >= 4'd4 && entry <= 4'd9) || (entry == 4'd12);
      BlockWredEn: mapped = (entry == 4'd0);
      BlockTail: mapped = (entry <= 4'd1) || (entry >= 4'd4 && entry <= 4'd9);
      default: mapped = 1'b0;
    endcase
    return mapped;
  endfunction

  // Whether a mapped word is shadowed and goes through the staging register at a commit
  function automatic logic staged_word(input setting_word_t word);
    return (word == WordPrioGroup) || (word == WordLossless) || (word == WordDescReserve)
        || (word[7:4] == 4'(BlockReserve)) || (word[7:4] == 4'(BlockGroup))
        || (word[7:4] == 4'(BlockQueueLimit)) || (word == WordWredEn)
        || (word == WordReplXoff) || (word == WordReplFull);
  endfunction

  // Register bits of a word, zero for an unmapped word
  function automatic logic [31:0] setting_mask(input setting_word_t word);
    logic [31:0] mask;
    logic [ 3:0] entry;
    entry = word[3:0];
    unique case (word[7:4])
      4'h0: begin
        unique case (entry)
          4'd0:    mask = 32'h0000_0071;
          4'd2:    mask = 32'h3333_3333;
          4'd4:    mask = 32'h0000_000F;
          4'd5:    mask = 32'h000F_FFFF;
          default: mask = 32'h7777_7777;
        endcase
      end
      4'h2:    mask = entry[3] ? 32'h000F_FFFF : 32'h0000_00F1;
      4'h4:    mask = 32'h0000_FFFF;
      4'h5:    mask = 32'h0000_00FF;
      4'h6: begin
        unique case (entry)
          4'd0:    mask = 32'h0000_1FFF;
          4'd4:    mask = 32'h0000_0007;
          4'd5:    mask = 32'h000F_FFFF;
          4'd8:    mask = 32'hFFFF_FFFF;
          4'd12:   mask = 32'hFFFF_FFFF;
          default: mask = 32'h0000_FFFF;
        endcase
      end
      4'h7:    mask = 32'h0000_1FFF;
      4'hA:    mask = 32'h001F_FFFF;
      4'hC:    mask = 32'h8000_FFFF;
      4'hE: begin
        unique case (entry)
          4'd0:    mask = 32'h8000_FFFF;
          4'd1:    mask = 32'h000F_FFFF;
          4'd4:    mask = 32'h0000_0001;
          4'd5:    mask = 32'h00FF_FFFF;
          4'd6:    mask = 32'h00FF_FFFF;
          4'd7:    mask = 32'hFFFF_FFFF;
          default: mask = 32'h0000_FFFF;
        endcase
      end
      default: mask = 32'h000F_FFFF;
    endcase
    if (!setting_mapped(10'(word))) begin
      mask = '0;
    end
    return mask;
  endfunction

  // Clamp the group and alpha codes of a merged word and cut it to its register bits
  // The clamps come before the mask, because the mask drops bit 3 of each PRIO_GROUP nibble.
  function automatic logic [31:0] setting_fix(input setting_word_t word, input logic [31:0] value);
    logic [31:0] fixed;
    fixed = value;
    if (word == WordPrioGroup) begin
      for (int unsigned prio = 0; prio < NumPrios; prio++) begin
        if (fixed[4*prio+:4] > 4'(LossyGroup)) begin
          fixed[4*prio+:4] = 4'(LossyGroup);
        end
      end
    end
    if (word[7:4] == 4'(BlockGroup) && !word[3] && fixed[7:4] > 4'd9) begin
      fixed[7:4] = 4'd9;
    end
    return fixed & setting_mask(word);
  endfunction

  // Reset value of a word
  function automatic logic [31:0] setting_reset(input setting_word_t word, input int unsigned port,
                                                input int unsigned num_ports);
    logic [31:0] value;
    logic [ 3:0] entry;
    entry = word[3:0];
    value = '0;
    unique case (word[7:4])
      4'h0: begin
        unique case (entry)
          4'd1:    value = 32'h7654_3210;
          4'd2:    value = 32'h3322_1100;
          4'd3:    value = 32'h4444_4444;
          4'd0, 4'd4, 4'd5, 4'd6, 4'd7: value = '0;
          default: value = 32'h1111_1111 * 32'(entry[2:0]);
        endcase
      end
      4'h1:    value = entry[3] ? 32'h000F_FFFF : '0;
      4'h2:    value = entry[3] ? '0 : 32'h0000_0060;
      4'h3:    value = 32'h000F_FFFF;
      4'h4:    value = 32'd2048;
      4'h5: begin
        if (entry < 4'(McQueueBase)) begin
          value = 32'h1 << entry;
        end else if (entry < 4'(CnpQueue)) begin
          value = 32'h3 << (2 * (entry - 4'(McQueueBase)));
        end
      end
      4'h6: begin
        unique case (entry)
          4'd4:    value = 32'h3;
          4'd5:    value = 32'd40000;
          4'd6:    value = 32'h0000_FFFF;
          4'd7:    value = 32'h0000_7FFF;
          4'd8:    value = 32'(port);
          4'd9:    value = 32'h0000_0200;
          4'd12:   value = krn_lfsr_reset_seed(port);
          default: value = '0;
        endcase
      end
      4'h9:    value = 32'h000F_FFFF;
      4'hE: begin
        if (entry == 4'd8) begin
          value = 32'(num_ports);
        end else if (entry == 4'd9) begin
          value = 32'(2 * num_ports);
        end
      end
      default: value = '0;
    endcase
    return value & setting_mask(word);
  endfunction

  // Shadowed fields of one port, as staged at a commit
  typedef struct packed {
    logic [NumPrios-1:0][2:0]               prio_group;
    logic [NumLossless-1:0]                 lossless;
    logic [ThreshBits-1:0]                  desc_reserve;
    logic [NumGroups-1:0][ThreshBits-1:0]   min_reserve;
    logic [NumGroups-1:0][ThreshBits-1:0]   shared_limit;
    logic [NumGroups-1:0]                   dynamic;
    logic [NumGroups-1:0][3:0]              alpha_code;
    logic [NumLossless-1:0][ThreshBits-1:0] headroom;
    logic [NumLossless-1:0][ThreshBits-1:0] hysteresis;
    logic [NumQueues-1:0][ThreshBits-1:0]   queue_limit;
    logic [NumQueues-1:0]                   wred_en;
    logic [15:0]                            repl_xoff;
    logic [15:0]                            repl_full;
  } staged_t;

  // merge written bytes into a register value
  function automatic logic [31:0] blend(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // map registers of eight fields, one in the low bits of each nibble
  localparam int unsigned MapFields = 8;
  localparam int unsigned MapStride = 4;
  localparam int unsigned McqBits = 2;
  localparam int unsigned PrioMapBits = MapFields * GroupBits;
  localparam int unsigned McqMapBits = MapFields * McqBits;

  // Gather the fields of the given width from the nibbles of a map register
  function automatic logic [31:0] map_fields(input logic [31:0] word, input int unsigned width);
    logic [31:0] fields;
    logic [ 3:0] keep;
    keep   = 4'((32'd1 << width) - 32'd1);
    fields = '0;
    for (int unsigned index = 0; index < MapFields; index++) begin
      fields |= 32'(word[MapStride*index+:MapStride] & keep) << (width * index);
    end
    return fields;
  endfunction

  // Take one fixed word of a register that is not shadowed into a set in force
  function automatic krn_port_cfg_t load_live(input krn_port_cfg_t cfg, input setting_word_t word,
                                              input logic [31:0] value);
    krn_port_cfg_t next;
    logic [3:0]    entry;
    next  = cfg;
    entry = word[3:0];
    unique case (word[7:4])
      4'h0: begin
        if (word == WordClass) begin
          next.trust_dscp   = value[0];
          next.default_prio = value[6:4];
        end else if (word == WordPcpMap) begin
          next.pcp_prio = PrioMapBits'(map_fields(value, GroupBits));
        end else if (word == WordTcMcq) begin
          next.tc_mc_queue = McqMapBits'(map_fields(value, McqBits));
        end else if (entry[3]) begin
          next.dscp_prio[{entry[2:0], 3'd0}+:MapFields] =
              PrioMapBits'(map_fields(value, GroupBits));
        end
      end
      4'h4: begin
        if (entry < 4'(NumQueues)) begin
          next.quantum[entry] = value[15:0];
        end
      end
      4'h5: begin
        if (entry < 4'(NumQueues)) begin
          next.queue_prios[entry] = value[NumPrios-1:0];
        end
      end
      4'h6: begin
        unique case (entry)
          4'd0: next.strict = value[NumQueues-1:0];
          4'd4: begin
            next.pfc_rx_en  = value[0];
            next.pfc_tx_en  = value[1];
            next.link_pause = value[2];
          end
          4'd5: next.quanta_inc = value[19:0];
          4'd6: next.pause_time = value[15:0];
          4'd7: next.refresh = value[15:0];
          4'd8: next.station[31:0] = value;
          4'd9: next.station[47:32] = value[15:0];
          default: begin
          end
        endcase
      end
      4'hC: begin
        if (entry < 4'(NumQueues)) begin
          next.shaper_rate[entry] = value[15:0];
          next.shaper_en[entry]   = value[31];
        end
      end
      4'hD: begin
        if (entry < 4'(NumQueues)) begin
          next.shaper_burst[entry] = value[19:0];
        end
      end
      4'hE: begin
        unique case (entry)
          4'd0: begin
            next.port_shaper_rate = value[15:0];
            next.port_shaper_en   = value[31];
          end
          4'd1: next.port_shaper_burst = value[19:0];
          4'd4: next.wd_en = value[0];
          4'd5: next.wd_detect = value[23:0];
          4'd6: next.wd_restore = value[23:0];
          4'd7: begin
            next.wd_storm_window = value[23:0];
            next.wd_storm_share  = value[31:24];
          end
          default: begin
          end
        endcase
      end
      default: begin
      end
    endcase
    return next;
  endfunction

  // Take one fixed word of a shadowed register into the staging register
  function automatic staged_t load_staged(input staged_t staged, input setting_word_t word,
                                          input logic [31:0] value);
    staged_t    next;
    logic [3:0] entry;
    next  = staged;
    entry = word[3:0];
    if (word == WordPrioGroup) begin
      next.prio_group = PrioMapBits'(map_fields(value, GroupBits));
    end else if (word == WordLossless) begin
      next.lossless = value[NumLossless-1:0];
    end else if (word == WordDescReserve) begin
      next.desc_reserve = value[ThreshBits-1:0];
    end else if (word[7:4] == 4'(BlockReserve) && entry[2:0] < 3'(NumGroups)) begin
      if (entry[3]) begin
        next.shared_limit[entry[2:0]] = value[ThreshBits-1:0];
      end else begin
        next.min_reserve[entry[2:0]] = value[ThreshBits-1:0];
      end
    end else if (word[7:4] == 4'(BlockGroup)) begin
      if (!entry[3] && entry[2:0] < 3'(NumGroups)) begin
        next.dynamic[entry[2:0]]    = value[0];
        next.alpha_code[entry[2:0]] = value[7:4];
      end else if (entry[3] && !entry[2]) begin
        next.headroom[entry[1:0]] = value[ThreshBits-1:0];
      end else if (entry[3]) begin
        next.hysteresis[entry[1:0]] = value[ThreshBits-1:0];
      end
    end else if (word[7:4] == 4'(BlockQueueLimit) && entry < 4'(NumQueues)) begin
      next.queue_limit[entry] = value[ThreshBits-1:0];
    end else if (word == WordWredEn) begin
      next.wred_en = value[NumQueues-1:0];
    end else if (word == WordReplXoff) begin
      next.repl_xoff = value[15:0];
    end else if (word == WordReplFull) begin
      next.repl_full = value[15:0];
    end
    return next;
  endfunction

  // Put a staged set into force
  function automatic krn_port_cfg_t with_staged(input krn_port_cfg_t cfg, input staged_t staged);
    krn_port_cfg_t next;
    next              = cfg;
    next.prio_group   = staged.prio_group;
    next.lossless     = staged.lossless;
    next.desc_reserve = staged.desc_reserve;
    next.min_reserve  = staged.min_reserve;
    next.shared_limit = staged.shared_limit;
    next.dynamic      = staged.dynamic;
    next.alpha_code   = staged.alpha_code;
    next.headroom     = staged.headroom;
    next.hysteresis   = staged.hysteresis;
    next.queue_limit  = staged.queue_limit;
    next.wred_en      = staged.wred_en;
    next.repl_xoff    = staged.repl_xoff;
    next.repl_full    = staged.repl_full;
    return next;
  endfunction

  // Settings in force after reset, from the reset words
  function automatic krn_port_cfg_t live_reset(input int unsigned port,
                                               input int unsigned num_ports);
    krn_port_cfg_t        cfg;
    staged_t              staged;
    logic          [31:0] value;
    cfg    = '0;
    staged = '0;
    for (int unsigned word = 0; word < SettingWords; word++) begin
      value  = setting_reset(setting_word_t'(word), port, num_ports);
      cfg    = load_live(cfg, setting_word_t'(word), value);
      staged = load_staged(staged, setting_word_t'(word), value);
    end
    return with_staged(cfg, staged);
  endfunction

  // Words read by a commit, in order
  function automatic logic [CommitSteps-1:0][SettingBits-1:0] commit_words();
    logic        [CommitSteps-1:0][SettingBits-1:0] words;
    int unsigned                                    step;
    words = '0;
    step  = 0;
    for (int unsigned queue_index = 0; queue_index < NumQueues; queue_index++) begin
      for (int unsigned kind = 0; kind < 3; kind++) begin
        words[step] = {4'(BlockWredMin + 6'(kind)), 4'(queue_index)};
        step++;
      end
    end
    for (int unsigned word = 0; word < SettingWords; word++) begin
      if (setting_mapped(
              10'(word)
          ) && staged_word(
              setting_word_t'(word)
          ) && step < CommitSteps) begin
        words[step] = setting_word_t'(word);
        step++;
      end
    end
    words[CommitSteps-1] = WordLfsrSeed;
    return words;
  endfunction

  // Number of staged words, checked against StagedSteps
  function automatic int unsigned staged_count();
    int unsigned count;
    count = 0;
    for (int unsigned word = 0; word < SettingWords; word++) begin
      if (setting_mapped(10'(word)) && staged_word(setting_word_t'(word))) begin
        count++;
      end
    end
    return count;
  endfunction

endpackage
