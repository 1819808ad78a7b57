// Port setting registers

module krn_csr_settings
  import krn_pkg::*;
  import krn_csr_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgLarge
) (
  input  logic                                 clk,
  input  logic                                 rst_n,
  // register write
  input  logic                                 write_valid,
  input  logic [krn_port_bits(Cfg)-1:0]        write_port,
  input  logic [WordBits-1:0]                  write_word,
  input  logic [31:0]                          write_data,
  input  logic [31:0]                          write_mask,
  input  logic                                 commit,
  // register read, one word of every port a cycle later
  input  logic [WordBits-1:0]                  read_word,
  output logic [Cfg.num_ports-1:0][31:0]       read_value,
  // settings in force
  output krn_port_cfg_t [Cfg.num_ports-1:0]    port_cfg
);

  `include "krn_params.svh"

  // shadowed fields of one port
  typedef struct packed {
    logic [NumPrios-1:0][2:0]               prio_group;
    logic [NumLossless-1:0]                 lossless;
    logic [NumGroups-1:0][ThreshBits-1:0]   min_reserve;
    logic [NumGroups-1:0]                   dynamic;
    logic [NumGroups-1:0][3:0]              alpha_code;
    logic [NumGroups-1:0][ThreshBits-1:0]   shared_limit;
    logic [NumLossless-1:0][ThreshBits-1:0] headroom;
    logic [NumLossless-1:0][ThreshBits-1:0] hysteresis;
    logic [NumQueues-1:0][ThreshBits-1:0]   queue_limit;
    logic [ThreshBits-1:0]                  desc_reserve;
    logic [NumQueues-1:0]                   wred_en;
    logic [NumQueues-1:0][ThreshBits-1:0]   wred_min;
    logic [NumQueues-1:0][ThreshBits-1:0]   wred_max;
    logic [NumQueues-1:0][15:0]             wred_mantissa;
    logic [NumQueues-1:0][4:0]              wred_shift;
    logic [15:0]                            repl_xoff;
    logic [15:0]                            repl_full;
  } shadow_t;

  krn_port_cfg_t [NumPorts-1:0] live;
  shadow_t [NumPorts-1:0]       shadow;

  // reset values of one port
  function automatic krn_port_cfg_t port_reset(input int unsigned port);
    krn_port_cfg_t value;
    value = '0;
    value.default_prio = 3'd0;
    for (int unsigned prio = 0; prio < NumPrios; prio++) begin
      value.pcp_prio[prio]    = 3'(prio);
      value.tc_mc_queue[prio] = 2'(prio >> 1);
      value.prio_group[prio]  = 3'(LossyGroup);
    end
    for (int unsigned dscp = 0; dscp < 64; dscp++) begin
      value.dscp_prio[dscp] = 3'(dscp >> 3);
    end
    for (int unsigned group = 0; group < NumGroups; group++) begin
      value.alpha_code[group]   = AlphaCodeOne;
      value.shared_limit[group] = '1;
    end
    for (int unsigned queue_index = 0; queue_index < NumQueues; queue_index++) begin
      value.queue_limit[queue_index] = '1;
      value.quantum[queue_index]     = 16'd2048;
      value.wred_max[queue_index]    = '1;
      if (queue_index < McQueueBase) begin
        value.queue_prios[queue_index] = NumPrios'(1) << queue_index;
      end else if (queue_index < CnpQueue) begin
        value.queue_prios[queue_index] = NumPrios'(3) << (2 * (queue_index - McQueueBase));
      end else begin
        value.queue_prios[queue_index] = '0;
      end
    end
    value.lfsr_seed  = 32'h1D87_2B41 ^ 32'(port);
    value.pfc_rx_en  = 1'b1;
    value.pfc_tx_en  = 1'b1;
    value.quanta_inc = 20'd40000;
    value.pause_time = 16'hFFFF;
    value.refresh    = 16'h7FFF;
    value.station    = {40'h02_00_00_00_00, 8'(port)};
    value.repl_xoff  = 16'(NumPorts);
    value.repl_full  = 16'(2 * NumPorts);
    return value;
  endfunction

  // reset values of the shadowed fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic shadow_t shadow_reset(input int unsigned port);
    krn_port_cfg_t cfg;
    shadow_t       value;
    cfg                 = port_reset(port);
    value.prio_group    = cfg.prio_group;
    value.lossless      = cfg.lossless;
    value.min_reserve   = cfg.min_reserve;
    value.dynamic       = cfg.dynamic;
    value.alpha_code    = cfg.alpha_code;
    value.shared_limit  = cfg.shared_limit;
    value.headroom      = cfg.headroom;
    value.hysteresis    = cfg.hysteresis;
    value.queue_limit   = cfg.queue_limit;
    value.desc_reserve  = cfg.desc_reserve;
    value.wred_en       = cfg.wred_en;
    value.wred_min      = cfg.wred_min;
    value.wred_max      = cfg.wred_max;
    value.wred_mantissa = cfg.wred_mantissa;
    value.wred_shift    = cfg.wred_shift;
    value.repl_xoff     = cfg.repl_xoff;
    value.repl_full     = cfg.repl_full;
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // take the shadowed fields of one set
  function automatic krn_port_cfg_t with_shadow(input krn_port_cfg_t live_cfg,
                                                input shadow_t shadow_cfg);
    krn_port_cfg_t value;
    value               = live_cfg;
    value.prio_group    = shadow_cfg.prio_group;
    value.lossless      = shadow_cfg.lossless;
    value.min_reserve   = shadow_cfg.min_reserve;
    value.dynamic       = shadow_cfg.dynamic;
    value.alpha_code    = shadow_cfg.alpha_code;
    value.shared_limit  = shadow_cfg.shared_limit;
    value.headroom      = shadow_cfg.headroom;
    value.hysteresis    = shadow_cfg.hysteresis;
    value.queue_limit   = shadow_cfg.queue_limit;
    value.desc_reserve  = shadow_cfg.desc_reserve;
    value.wred_en       = shadow_cfg.wred_en;
    value.wred_min      = shadow_cfg.wred_min;
    value.wred_max      = shadow_cfg.wred_max;
    value.wred_mantissa = shadow_cfg.wred_mantissa;
    value.wred_shift    = shadow_cfg.wred_shift;
    value.repl_xoff     = shadow_cfg.repl_xoff;
    value.repl_full     = shadow_cfg.repl_full;
    return value;
  endfunction

  // pack one nibble per entry
  function automatic logic [31:0] nibbles(input logic [7:0][2:0] entries);
    logic [31:0] value;
    value = '0;
    for (int unsigned entry = 0; entry < 8; entry++) begin
      value[4*entry+:4] = {1'b0, entries[entry]};
    end
    return value;
  endfunction

  // register value of one word, from a set with its shadowed fields
  function automatic logic [31:0] word_value(input krn_port_cfg_t cfg, input logic [9:0] word);
    logic [31:0] value;
    logic [3:0]  entry;
    logic [7:0][2:0] dscp_entries;
    value = '0;
    entry = word[3:0];
    for (int unsigned index = 0; index < 8; index++) begin
      dscp_entries[index] = cfg.dscp_prio[{entry[2:0], 3'(index)}];
    end
    unique case (word[9:4])
      BlockHead: begin
        unique case (entry)
          4'd0:    value = {25'h0, cfg.default_prio, 3'h0, cfg.trust_dscp};
          4'd1:    value = nibbles(cfg.pcp_prio);
          4'd2: begin
            for (int unsigned prio = 0; prio < NumPrios; prio++) begin
              value[4*prio+:4] = {2'b0, cfg.tc_mc_queue[prio]};
            end
          end
          4'd3:    value = nibbles(cfg.prio_group);
          4'd4:    value = 32'(cfg.lossless);
          4'd5:    value = 32'(cfg.desc_reserve);
          default: value = entry[3] ? nibbles(dscp_entries) : '0;
        endcase
      end
      BlockReserve: begin
        value = entry[3] ? 32'(cfg.shared_limit[entry[2:0]]) : 32'(cfg.min_reserve[entry[2:0]]);
      end
      BlockGroup: begin
        if (!entry[3]) begin
          value = {24'h0, cfg.alpha_code[entry[2:0]], 3'h0, cfg.dynamic[entry[2:0]]};
        end else if (!entry[2]) begin
          value = 32'(cfg.headroom[entry[1:0]]);
        end else begin
          value = 32'(cfg.hysteresis[entry[1:0]]);
        end
      end
      BlockQueueLimit:  value = 32'(cfg.queue_limit[entry]);
      BlockQuantum:     value = 32'(cfg.quantum[entry]);
      BlockQueuePrios:  value = 32'(cfg.queue_prios[entry]);
      BlockPfc: begin
        unique case (entry)
          4'd0:    value = 32'(cfg.strict);
          4'd4:    value = {29'h0, cfg.link_pause, cfg.pfc_tx_en, cfg.pfc_rx_en};
          4'd5:    value = 32'(cfg.quanta_inc);
          4'd6:    value = 32'(cfg.pause_time);
          4'd7:    value = 32'(cfg.refresh);
          4'd8:    value = cfg.station[31:0];
          4'd9:    value = 32'(cfg.station[47:32]);
          4'd12:   value = cfg.lfsr_seed;
          default: value = '0;
        endcase
      end
      BlockWredEn:      value = 32'(cfg.wred_en);
      BlockWredMin:     value = 32'(cfg.wred_min[entry]);
      BlockWredMax:     value = 32'(cfg.wred_max[entry]);
      BlockWredSlope:   value = {11'h0, cfg.wred_shift[entry], cfg.wred_mantissa[entry]};
      BlockShaperRate:  value = {cfg.shaper_en[entry], 15'h0, cfg.shaper_rate[entry]};
      BlockShaperBurst: value = 32'(cfg.shaper_burst[entry]);
      BlockTail: begin
        unique case (entry)
          4'd0:    value = {cfg.port_shaper_en, 15'h0, cfg.port_shaper_rate};
          4'd1:    value = 32'(cfg.port_shaper_burst);
          4'd4:    value = 32'(cfg.wd_en);
          4'd5:    value = 32'(cfg.wd_detect);
          4'd6:    value = 32'(cfg.wd_restore);
          4'd7:    value = {cfg.wd_storm_share, cfg.wd_storm_window};
          4'd8:    value = 32'(cfg.repl_xoff);
          4'd9:    value = 32'(cfg.repl_full);
          default: value = '0;
        endcase
      end
      default: value = '0;
    endcase
    return value;
  endfunction

  // merge written bytes into a register value
  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // clamp a group code to the lossy group
  function automatic logic [2:0] group_code(input logic [2:0] code);
    return (code > 3'(LossyGroup)) ? 3'(LossyGroup) : code;
  endfunction

  // write decode shared by every port
  logic [3:0]  write_entry;
  logic [5:0]  write_block;

  assign write_entry = write_word[3:0];
  assign write_block = write_word[9:4];

  // registers of every port
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    logic selected;

    assign selected = write_valid && (write_port == PortBits'(port));

    always_ff @(posedge clk or negedge rst_n) begin
      logic [31:0] value;
      if (!rst_n) begin
        value = '0;
        live[port]   <= port_reset(port);
        shadow[port] <= shadow_reset(port);
      end else begin
        value = '0;
        if (selected) begin
          unique case (write_block)
            BlockHead: begin
              unique case (write_entry)
                4'd0: begin
                  value = merge({25'h0, live[port].default_prio, 3'h0, live[port].trust_dscp},
                                write_data, write_mask);
                  live[port].trust_dscp   <= value[0];
                  live[port].default_prio <= value[6:4];
                end
                4'd1: begin
                  value = merge(nibbles(live[port].pcp_prio), write_data, write_mask);
                  for (int unsigned prio = 0; prio < NumPrios; prio++) begin
                    live[port].pcp_prio[prio] <= value[4*prio+:3];
                  end
                end
                4'd2: begin
                  for (int unsigned prio = 0; prio < NumPrios; prio++) begin
                    value[4*prio+:4] = {2'b0, live[port].tc_mc_queue[prio]};
                  end
                  value = merge(value, write_data, write_mask);
                  for (int unsigned prio = 0; prio < NumPrios; prio++) begin
                    live[port].tc_mc_queue[prio] <= value[4*prio+:2];
                  end
                end
                4'd3: begin
                  value = merge(nibbles(shadow[port].prio_group), write_data, write_mask);
                  for (int unsigned prio = 0; prio < NumPrios; prio++) begin
                    shadow[port].prio_group[prio] <= group_code(value[4*prio+:3]);
                  end
                end
                4'd4: begin
                  value = merge(32'(shadow[port].lossless), write_data, write_mask);
                  shadow[port].lossless <= value[NumLossless-1:0];
                end
                4'd5: begin
                  value = merge(32'(shadow[port].desc_reserve), write_data, write_mask);
                  shadow[port].desc_reserve <= value[ThreshBits-1:0];
                end
                default: begin
                  if (write_entry[3]) begin
                    for (int unsigned index = 0; index < 8; index++) begin
                      value[4*index+:4] = {1'b0, live[port].dscp_prio[{write_entry[2:0], 3'(index)}]};
                    end
                    value = merge(value, write_data, write_mask);
                    for (int unsigned index = 0; index < 8; index++) begin
                      live[port].dscp_prio[{write_entry[2:0], 3'(index)}] <= value[4*index+:3];
                    end
                  end
                end
              endcase
            end
            BlockReserve: begin
              if (write_entry[3]) begin
                value = merge(32'(shadow[port].shared_limit[write_entry[2:0]]), write_data,
                              write_mask);
                shadow[port].shared_limit[write_entry[2:0]] <= value[ThreshBits-1:0];
              end else begin
                value = merge(32'(shadow[port].min_reserve[write_entry[2:0]]), write_data,
                              write_mask);
                shadow[port].min_reserve[write_entry[2:0]] <= value[ThreshBits-1:0];
              end
            end
            BlockGroup: begin
              if (!write_entry[3]) begin
                value = merge({24'h0, shadow[port].alpha_code[write_entry[2:0]], 3'h0,
                               shadow[port].dynamic[write_entry[2:0]]}, write_data, write_mask);
                shadow[port].dynamic[write_entry[2:0]]    <= value[0];
                shadow[port].alpha_code[write_entry[2:0]] <= (value[7:4] > 4'd9) ? 4'd9 :
                    value[7:4];
              end else if (!write_entry[2]) begin
                value = merge(32'(shadow[port].headroom[write_entry[1:0]]), write_data,
                              write_mask);
                shadow[port].headroom[write_entry[1:0]] <= value[ThreshBits-1:0];
              end else begin
                value = merge(32'(shadow[port].hysteresis[write_entry[1:0]]), write_data,
                              write_mask);
                shadow[port].hysteresis[write_entry[1:0]] <= value[ThreshBits-1:0];
              end
            end
            BlockQueueLimit: begin
              value = merge(32'(shadow[port].queue_limit[write_entry]), write_data, write_mask);
              shadow[port].queue_limit[write_entry] <= value[ThreshBits-1:0];
            end
            BlockQuantum: begin
              value = merge(32'(live[port].quantum[write_entry]), write_data, write_mask);
              live[port].quantum[write_entry] <= value[15:0];
            end
            BlockQueuePrios: begin
              value = merge(32'(live[port].queue_prios[write_entry]), write_data, write_mask);
              live[port].queue_prios[write_entry] <= value[NumPrios-1:0];
            end
            BlockPfc: begin
              unique case (write_entry)
                4'd0: begin
                  value = merge(32'(live[port].strict), write_data, write_mask);
                  live[port].strict <= value[NumQueues-1:0];
                end
                4'd4: begin
                  value = merge({29'h0, live[port].link_pause, live[port].pfc_tx_en,
                                 live[port].pfc_rx_en}, write_data, write_mask);
                  live[port].pfc_rx_en  <= value[0];
                  live[port].pfc_tx_en  <= value[1];
                  live[port].link_pause <= value[2];
                end
                4'd5: begin
                  value = merge(32'(live[port].quanta_inc), write_data, write_mask);
                  live[port].quanta_inc <= value[19:0];
                end
                4'd6: begin
                  value = merge(32'(live[port].pause_time), write_data, write_mask);
                  live[port].pause_time <= value[15:0];
                end
                4'd7: begin
                  value = merge(32'(live[port].refresh), write_data, write_mask);
                  live[port].refresh <= value[15:0];
                end
                4'd8: begin
                  live[port].station[31:0] <= merge(live[port].station[31:0], write_data,
                                                    write_mask);
                end
                4'd9: begin
                  value = merge(32'(live[port].station[47:32]), write_data, write_mask);
                  live[port].station[47:32] <= value[15:0];
                end
                4'd12: begin
                  live[port].lfsr_seed <= merge(live[port].lfsr_seed, write_data, write_mask);
                end
                default: begin
                end
              endcase
            end
            BlockWredEn: begin
              value = merge(32'(shadow[port].wred_en), write_data, write_mask);
              shadow[port].wred_en <= value[NumQueues-1:0];
            end
            BlockWredMin: begin
              value = merge(32'(shadow[port].wred_min[write_entry]), write_data, write_mask);
              shadow[port].wred_min[write_entry] <= value[ThreshBits-1:0];
            end
            BlockWredMax: begin
              value = merge(32'(shadow[port].wred_max[write_entry]), write_data, write_mask);
              shadow[port].wred_max[write_entry] <= value[ThreshBits-1:0];
            end
            BlockWredSlope: begin
              value = merge({11'h0, shadow[port].wred_shift[write_entry],
                             shadow[port].wred_mantissa[write_entry]}, write_data, write_mask);
              shadow[port].wred_mantissa[write_entry] <= value[15:0];
              shadow[port].wred_shift[write_entry]    <= value[20:16];
            end
            BlockShaperRate: begin
              value = merge({live[port].shaper_en[write_entry], 15'h0,
                             live[port].shaper_rate[write_entry]}, write_data, write_mask);
              live[port].shaper_rate[write_entry] <= value[15:0];
              live[port].shaper_en[write_entry]   <= value[31];
            end
            BlockShaperBurst: begin
              value = merge(32'(live[port].shaper_burst[write_entry]), write_data, write_mask);
              live[port].shaper_burst[write_entry] <= value[19:0];
            end
            BlockTail: begin
              unique case (write_entry)
                4'd0: begin
                  value = merge({live[port].port_shaper_en, 15'h0, live[port].port_shaper_rate},
                                write_data, write_mask);
                  live[port].port_shaper_rate <= value[15:0];
                  live[port].port_shaper_en   <= value[31];
                end
                4'd1: begin
                  value = merge(32'(live[port].port_shaper_burst), write_data, write_mask);
                  live[port].port_shaper_burst <= value[19:0];
                end
                4'd4: begin
                  value = merge(32'(live[port].wd_en), write_data, write_mask);
                  live[port].wd_en <= value[0];
                end
                4'd5: begin
                  value = merge(32'(live[port].wd_detect), write_data, write_mask);
                  live[port].wd_detect <= value[23:0];
                end
                4'd6: begin
                  value = merge(32'(live[port].wd_restore), write_data, write_mask);
                  live[port].wd_restore <= value[23:0];
                end
                4'd7: begin
                  value = merge({live[port].wd_storm_share, live[port].wd_storm_window},
                                write_data, write_mask);
                  live[port].wd_storm_window <= value[23:0];
                  live[port].wd_storm_share  <= value[31:24];
                end
                4'd8: begin
                  value = merge(32'(shadow[port].repl_xoff), write_data, write_mask);
                  shadow[port].repl_xoff <= value[15:0];
                end
                4'd9: begin
                  value = merge(32'(shadow[port].repl_full), write_data, write_mask);
                  shadow[port].repl_full <= value[15:0];
                end
                default: begin
                end
              endcase
            end
            default: begin
            end
          endcase
        end
        if (commit) begin
          live[port] <= with_shadow(live[port], shadow[port]);
        end
      end
    end

    // read one word
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_value[port] <= '0;
      end else begin
        read_value[port] <= word_value(with_shadow(live[port], shadow[port]), read_word);
      end
    end
  end

  assign port_cfg = live;

`ifndef SYNTHESIS
  // checks
  a_write_port_range: assert property (@(posedge clk) disable iff (!rst_n)
    write_valid |-> (int'(write_port) < NumPorts));
  a_no_write_at_commit: assert property (@(posedge clk) disable iff (!rst_n)
    !(write_valid && commit));
`endif

endmodule
