// Configuration and status registers

module krn_csr
  import krn_pkg::*;
#(
  parameter krn_cfg_t Cfg = KrnCfgLarge,
  parameter type adm_qevt_t = logic
) (
  input  logic                                                       clk,
  input  logic                                                       rst_n,
  // AXI4-Lite slave
  input  logic [CsrAddrBits-1:0]                                     s_axil_awaddr,
  input  logic [2:0]                                                 s_axil_awprot,
  input  logic                                                       s_axil_awvalid,
  output logic                                                       s_axil_awready,
  input  logic [31:0]                                                s_axil_wdata,
  input  logic [3:0]                                                 s_axil_wstrb,
  input  logic                                                       s_axil_wvalid,
  output logic                                                       s_axil_wready,
  output logic [1:0]                                                 s_axil_bresp,
  output logic                                                       s_axil_bvalid,
  input  logic                                                       s_axil_bready,
  input  logic [CsrAddrBits-1:0]                                     s_axil_araddr,
  input  logic [2:0]                                                 s_axil_arprot,
  input  logic                                                       s_axil_arvalid,
  output logic                                                       s_axil_arready,
  output logic [31:0]                                                s_axil_rdata,
  output logic [1:0]                                                 s_axil_rresp,
  output logic                                                       s_axil_rvalid,
  input  logic                                                       s_axil_rready,
  // settings
  output krn_port_cfg_t [Cfg.num_ports-1:0]                          port_cfg,
  output krn_glb_cfg_t                                               glb_cfg,
  // status
  input  logic                                                       init_done,
  input  logic [Cfg.num_ports-1:0][NumPrios-1:0]                     paused,
  input  logic [Cfg.num_ports-1:0][NumLossless-1:0]                  xoff,
  input  logic [krn_cell_count_bits(Cfg)-1:0]                        free_cells,
  // counter events
  input  krn_ingress_evt_t [Cfg.num_ports-1:0]                       ingress_evt,
  input  krn_adm_evt_t [Cfg.num_ports-1:0]                           adm_evt,
  input  krn_pfc_evt_t [Cfg.num_ports-1:0]                           pfc_evt,
  input  krn_egress_evt_t [Cfg.num_ports-1:0]                        egress_evt,
  /* verilator lint_off UNUSEDSIGNAL */
  input  adm_qevt_t [Cfg.num_ports-1:0]                              adm_qevt,
  input  krn_wd_evt_t [Cfg.num_ports-1:0]                            wd_evt,
  input  krn_wd_state_t [Cfg.num_ports-1:0]                          wd_state,
  /* verilator lint_on UNUSEDSIGNAL */
  // telemetry
  input  logic [Cfg.num_ports-1:0][NumQueues-1:0][ThreshBits-1:0]   queue_depth,
  input  logic [Cfg.num_ports-1:0][NumGroups-1:0][ThreshBits-1:0]   shared_use,
  input  logic [Cfg.num_ports-1:0][NumLossless-1:0][ThreshBits-1:0] headroom_use,
  // interrupt
  output logic                                                       irq
);

  `include "krn_params.svh"

  // register map
  localparam logic [31:0] IdValue = 32'h4B52_4E01;
  localparam logic [CsrAddrBits-1:0] AddrId = 'h00000;
  localparam logic [CsrAddrBits-1:0] AddrBuild = 'h00004;
  localparam logic [CsrAddrBits-1:0] AddrStatus = 'h00008;
  localparam logic [CsrAddrBits-1:0] AddrCommit = 'h0000C;
  localparam logic [CsrAddrBits-1:0] AddrGlobalReserve = 'h00010;
  localparam logic [CsrAddrBits-1:0] AddrIrqStatus = 'h00014;
  localparam logic [CsrAddrBits-1:0] AddrIrqEnable = 'h00018;
  localparam logic [CsrAddrBits-1:0] AddrFreeCells = 'h0001C;
  localparam logic [CsrAddrBits-1:0] AddrSnapshot = 'h00020;
  localparam logic [1:0] RegionGlobal = 2'd0;
  localparam logic [1:0] RegionPortCfg = 2'd1;
  localparam logic [1:0] RegionPortStat = 2'd2;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam int unsigned NumIrq = 2;
  localparam logic [ThreshBits-1:0] GlobalReserveReset =
      ThreshBits'(Cfg.num_ports * MaxFrameCells + 5 * 2 * Cfg.num_banks);

  // decoded access
  typedef struct packed {
    logic                hit;
    logic [31:0]         value;
  } reg_read_t;

  krn_port_cfg_t [NumPorts-1:0] live;
  krn_port_cfg_t [NumPorts-1:0] shadow;
  logic [ThreshBits-1:0]        reserve_live;
  logic [ThreshBits-1:0]        reserve_shadow;
  logic                         commit_pulse;
  logic [NumIrq-1:0]            irq_status;
  logic [NumIrq-1:0]            irq_enable;
  logic [7:0]                   snapshot;

  // counter block read
  logic [PortBits-1:0]          count_port;
  logic [5:0]                   count_slot;
  logic [CounterBits-1:0]       count_value;
  logic                         clear_valid;
  logic [PortBits-1:0]          clear_port;
  logic [1:0]                   clear_kind;
  logic [QueueBits-1:0]         clear_index;
  logic [NumPorts-1:0][NumQueues-1:0][ThreshBits-1:0]   queue_peak;
  logic [NumPorts-1:0][NumGroups-1:0][ThreshBits-1:0]   shared_peak;
  logic [NumPorts-1:0][NumLossless-1:0][ThreshBits-1:0] headroom_peak;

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
    value.repl_xoff  = 16'd16;
    value.repl_full  = 16'd32;
    return value;
  endfunction

  // merge written bytes
  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] value;
    for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
      value[8*byte_index+:8] = strobe[byte_index] ? data[8*byte_index+:8] : old_value[8*byte_index+:8];
    end
    return value;
  endfunction

  // read one port setting register
  function automatic reg_read_t cfg_read(input krn_port_cfg_t live_cfg,
                                         input krn_port_cfg_t shadow_cfg,
                                         input int unsigned offset);
    reg_read_t result;
    int unsigned index;
    result = '{hit: 1'b1, value: 32'h0};
    index  = 0;
    if (offset == 32'h000) begin
      result.value = {25'h0, live_cfg.default_prio, 3'h0, live_cfg.trust_dscp};
    end else if (offset == 32'h004) begin
      for (int unsigned prio = 0; prio < NumPrios; prio++) begin
        result.value[4*prio+:4] = {1'b0, live_cfg.pcp_prio[prio]};
      end
    end else if (offset == 32'h008) begin
      for (int unsigned prio = 0; prio < NumPrios; prio++) begin
        result.value[4*prio+:4] = {2'b0, live_cfg.tc_mc_queue[prio]};
      end
    end else if (offset == 32'h00C) begin
      for (int unsigned prio = 0; prio < NumPrios; prio++) begin
        result.value[4*prio+:4] = {1'b0, shadow_cfg.prio_group[prio]};
      end
    end else if (offset == 32'h010) begin
      result.value    = {28'h0, shadow_cfg.lossless};
    end else if (offset == 32'h014) begin
      result.value    = 32'(shadow_cfg.desc_reserve);
    end else if (offset >= 32'h020 && offset < 32'h040) begin
      index = 8 * ((offset - 32'h020) >> 2);
      for (int unsigned entry = 0; entry < 8; entry++) begin
        result.value[4*entry+:4] = {1'b0, live_cfg.dscp_prio[index+entry]};
      end
    end else if (offset >= 32'h040 && offset < 32'h040 + 4 * NumGroups) begin
      result.value    = 32'(shadow_cfg.min_reserve[(offset-32'h040)>>2]);
    end else if (offset >= 32'h060 && offset < 32'h060 + 4 * NumGroups) begin
      result.value    = 32'(shadow_cfg.shared_limit[(offset-32'h060)>>2]);
    end else if (offset >= 32'h080 && offset < 32'h080 + 4 * NumGroups) begin
      index           = ((offset - 32'h080) >> 2);
      result.value    = {24'h0, shadow_cfg.alpha_code[index], 3'h0, shadow_cfg.dynamic[index]};
    end else if (offset >= 32'h0A0 && offset < 32'h0A0 + 4 * NumLossless) begin
      result.value    = 32'(shadow_cfg.headroom[(offset-32'h0A0)>>2]);
    end else if (offset >= 32'h0B0 && offset < 32'h0B0 + 4 * NumLossless) begin
      result.value    = 32'(shadow_cfg.hysteresis[(offset-32'h0B0)>>2]);
    end else if (offset >= 32'h0C0 && offset < 32'h0C0 + 4 * NumQueues) begin
      result.value    = 32'(shadow_cfg.queue_limit[(offset-32'h0C0)>>2]);
    end else if (offset >= 32'h100 && offset < 32'h100 + 4 * NumQueues) begin
      result.value = 32'(live_cfg.quantum[(offset-32'h100)>>2]);
    end else if (offset >= 32'h140 && offset < 32'h140 + 4 * NumQueues) begin
      result.value = 32'(live_cfg.queue_prios[(offset-32'h140)>>2]);
    end else if (offset == 32'h180) begin
      result.value = 32'(live_cfg.strict);
    end else if (offset == 32'h190) begin
      result.value = {29'h0, live_cfg.link_pause, live_cfg.pfc_tx_en, live_cfg.pfc_rx_en};
    end else if (offset == 32'h194) begin
      result.value = 32'(live_cfg.quanta_inc);
    end else if (offset == 32'h198) begin
      result.value = 32'(live_cfg.pause_time);
    end else if (offset == 32'h19C) begin
      result.value = 32'(live_cfg.refresh);
    end else if (offset == 32'h1A0) begin
      result.value = live_cfg.station[31:0];
    end else if (offset == 32'h1A4) begin
      result.value = 32'(live_cfg.station[47:32]);
    end else if (offset == 32'h1B0) begin
      result.value = live_cfg.lfsr_seed;
    end else if (offset == 32'h1C0) begin
      result.value    = 32'(shadow_cfg.wred_en);
    end else if (offset >= 32'h200 && offset < 32'h200 + 4 * NumQueues) begin
      result.value    = 32'(shadow_cfg.wred_min[(offset-32'h200)>>2]);
    end else if (offset >= 32'h240 && offset < 32'h240 + 4 * NumQueues) begin
      result.value    = 32'(shadow_cfg.wred_max[(offset-32'h240)>>2]);
    end else if (offset >= 32'h280 && offset < 32'h280 + 4 * NumQueues) begin
      index           = ((offset - 32'h280) >> 2);
      result.value    = {11'h0, shadow_cfg.wred_shift[index], shadow_cfg.wred_mantissa[index]};
    end else if (offset >= 32'h300 && offset < 32'h300 + 4 * NumQueues) begin
      index        = ((offset - 32'h300) >> 2);
      result.value = {live_cfg.shaper_en[index], 15'h0, live_cfg.shaper_rate[index]};
    end else if (offset >= 32'h340 && offset < 32'h340 + 4 * NumQueues) begin
      result.value = 32'(live_cfg.shaper_burst[(offset-32'h340)>>2]);
    end else if (offset == 32'h380) begin
      result.value = {live_cfg.port_shaper_en, 15'h0, live_cfg.port_shaper_rate};
    end else if (offset == 32'h384) begin
      result.value = 32'(live_cfg.port_shaper_burst);
    end else if (offset == 32'h390) begin
      result.value = 32'(live_cfg.wd_en);
    end else if (offset == 32'h394) begin
      result.value = 32'(live_cfg.wd_detect);
    end else if (offset == 32'h398) begin
      result.value = 32'(live_cfg.wd_restore);
    end else begin
      result.hit = 1'b0;
    end
    return result;
  endfunction

  // write one port setting register into the live or the shadow copy
  function automatic krn_port_cfg_t cfg_write(input krn_port_cfg_t cfg_in, input bit to_shadow,
                                              input int unsigned offset, input logic [31:0] value);
    krn_port_cfg_t live_cfg;
    krn_port_cfg_t shadow_cfg;
    int unsigned   index;
    live_cfg   = cfg_in;
    shadow_cfg = cfg_in;
    index      = 0;
    if (offset == 32'h000) begin
      live_cfg.trust_dscp   = value[0];
      live_cfg.default_prio = value[6:4];
    end else if (offset == 32'h004) begin
      for (int unsigned prio = 0; prio < NumPrios; prio++) begin
        live_cfg.pcp_prio[prio] = value[4*prio+:3];
      end
    end else if (offset == 32'h008) begin
      for (int unsigned prio = 0; prio < NumPrios; prio++) begin
        live_cfg.tc_mc_queue[prio] = value[4*prio+:2];
      end
    end else if (offset == 32'h00C) begin
      for (int unsigned prio = 0; prio < NumPrios; prio++) begin
        shadow_cfg.prio_group[prio] = (value[4*prio+:3] > 3'(LossyGroup)) ?
            3'(LossyGroup) : value[4*prio+:3];
      end
    end else if (offset == 32'h010) begin
      shadow_cfg.lossless = value[NumLossless-1:0];
    end else if (offset == 32'h014) begin
      shadow_cfg.desc_reserve = value[ThreshBits-1:0];
    end else if (offset >= 32'h020 && offset < 32'h040) begin
      index = 8 * ((offset - 32'h020) >> 2);
      for (int unsigned entry = 0; entry < 8; entry++) begin
        live_cfg.dscp_prio[index+entry] = value[4*entry+:3];
      end
    end else if (offset >= 32'h040 && offset < 32'h040 + 4 * NumGroups) begin
      shadow_cfg.min_reserve[(offset-32'h040)>>2] = value[ThreshBits-1:0];
    end else if (offset >= 32'h060 && offset < 32'h060 + 4 * NumGroups) begin
      shadow_cfg.shared_limit[(offset-32'h060)>>2] = value[ThreshBits-1:0];
    end else if (offset >= 32'h080 && offset < 32'h080 + 4 * NumGroups) begin
      index = ((offset - 32'h080) >> 2);
      shadow_cfg.dynamic[index]    = value[0];
      shadow_cfg.alpha_code[index] = (value[7:4] > 4'd9) ? 4'd9 : value[7:4];
    end else if (offset >= 32'h0A0 && offset < 32'h0A0 + 4 * NumLossless) begin
      shadow_cfg.headroom[(offset-32'h0A0)>>2] = value[ThreshBits-1:0];
    end else if (offset >= 32'h0B0 && offset < 32'h0B0 + 4 * NumLossless) begin
      shadow_cfg.hysteresis[(offset-32'h0B0)>>2] = value[ThreshBits-1:0];
    end else if (offset >= 32'h0C0 && offset < 32'h0C0 + 4 * NumQueues) begin
      shadow_cfg.queue_limit[(offset-32'h0C0)>>2] = value[ThreshBits-1:0];
    end else if (offset >= 32'h100 && offset < 32'h100 + 4 * NumQueues) begin
      live_cfg.quantum[(offset-32'h100)>>2] = value[15:0];
    end else if (offset >= 32'h140 && offset < 32'h140 + 4 * NumQueues) begin
      live_cfg.queue_prios[(offset-32'h140)>>2] = value[NumPrios-1:0];
    end else if (offset == 32'h180) begin
      live_cfg.strict = value[NumQueues-1:0];
    end else if (offset == 32'h190) begin
      live_cfg.pfc_rx_en  = value[0];
      live_cfg.pfc_tx_en  = value[1];
      live_cfg.link_pause = value[2];
    end else if (offset == 32'h194) begin
      live_cfg.quanta_inc = value[19:0];
    end else if (offset == 32'h198) begin
      live_cfg.pause_time = value[15:0];
    end else if (offset == 32'h19C) begin
      live_cfg.refresh = value[15:0];
    end else if (offset == 32'h1A0) begin
      live_cfg.station[31:0] = value;
    end else if (offset == 32'h1A4) begin
      live_cfg.station[47:32] = value[15:0];
    end else if (offset == 32'h1B0) begin
      live_cfg.lfsr_seed = value;
    end else if (offset == 32'h1C0) begin
      shadow_cfg.wred_en = value[NumQueues-1:0];
    end else if (offset >= 32'h200 && offset < 32'h200 + 4 * NumQueues) begin
      shadow_cfg.wred_min[(offset-32'h200)>>2] = value[ThreshBits-1:0];
    end else if (offset >= 32'h240 && offset < 32'h240 + 4 * NumQueues) begin
      shadow_cfg.wred_max[(offset-32'h240)>>2] = value[ThreshBits-1:0];
    end else if (offset >= 32'h280 && offset < 32'h280 + 4 * NumQueues) begin
      index = ((offset - 32'h280) >> 2);
      shadow_cfg.wred_mantissa[index] = value[15:0];
      shadow_cfg.wred_shift[index]    = value[20:16];
    end else if (offset >= 32'h300 && offset < 32'h300 + 4 * NumQueues) begin
      index = ((offset - 32'h300) >> 2);
      live_cfg.shaper_rate[index] = value[15:0];
      live_cfg.shaper_en[index]   = value[31];
    end else if (offset >= 32'h340 && offset < 32'h340 + 4 * NumQueues) begin
      live_cfg.shaper_burst[(offset-32'h340)>>2] = value[19:0];
    end else if (offset == 32'h380) begin
      live_cfg.port_shaper_rate = value[15:0];
      live_cfg.port_shaper_en   = value[31];
    end else if (offset == 32'h384) begin
      live_cfg.port_shaper_burst = value[19:0];
    end else if (offset == 32'h390) begin
      live_cfg.wd_en = value[0];
    end else if (offset == 32'h394) begin
      live_cfg.wd_detect = value[23:0];
    end else if (offset == 32'h398) begin
      live_cfg.wd_restore = value[23:0];
    end
    return to_shadow ? shadow_cfg : live_cfg;
  endfunction

  // copy the shadowed fields into force
  function automatic krn_port_cfg_t commit_fields(input krn_port_cfg_t live_cfg,
                                                  input krn_port_cfg_t shadow_cfg);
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
    return value;
  endfunction

  // write channel capture
  logic                   aw_held;
  logic [CsrAddrBits-1:0] aw_addr;
  logic                   w_held;
  logic [31:0]            w_data;
  logic [3:0]             w_strb;
  logic                   write_fire;

  assign s_axil_awready = rst_n && !aw_held;
  assign s_axil_wready  = rst_n && !w_held;
  assign write_fire     = aw_held && w_held && !s_axil_bvalid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      aw_addr <= '0;
      w_held  <= 1'b0;
      w_data  <= '0;
      w_strb  <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
        aw_addr <= s_axil_awaddr;
      end else if (write_fire) begin
        aw_held <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
        w_data <= s_axil_wdata;
        w_strb <= s_axil_wstrb;
      end else if (write_fire) begin
        w_held <= 1'b0;
      end
    end
  end

  // decode a write
  logic [1:0]          write_region;
  logic [PortBits-1:0] write_port;
  logic                write_port_ok;
  int unsigned         write_offset;
  reg_read_t           write_old;
  logic                write_hit;
  logic [31:0]         write_value;

  assign write_region  = aw_addr[17:16];
  assign write_port    = PortBits'(aw_addr[15:12]);
  assign write_port_ok = (int'(aw_addr[15:12]) < NumPorts);
  assign write_offset  = {20'h0, aw_addr[11:2], 2'b00};
  assign write_old     = cfg_read(live[write_port], shadow[write_port], write_offset);

  always_comb begin
    write_hit = 1'b0;
    if (write_region == RegionGlobal) begin
      write_hit = (aw_addr[15:0] == AddrCommit[15:0]) || (aw_addr[15:0] == AddrGlobalReserve[15:0])
          || (aw_addr[15:0] == AddrIrqStatus[15:0]) || (aw_addr[15:0] == AddrIrqEnable[15:0]);
    end else if (write_region == RegionPortCfg) begin
      write_hit = write_port_ok && write_old.hit;
    end else if (write_region == RegionPortStat) begin
      write_hit = write_port_ok && (
          (write_offset >= 32'h480 && write_offset < 32'h480 + 4 * NumQueues)
          || (write_offset >= 32'h4E0 && write_offset < 32'h4E0 + 4 * NumGroups)
          || (write_offset >= 32'h520 && write_offset < 32'h520 + 4 * NumLossless));
    end
    write_value = merge(write_old.value, w_data, w_strb);
  end

  // watermark clears
  always_comb begin
    clear_valid = 1'b0;
    clear_port  = write_port;
    clear_kind  = 2'd0;
    clear_index = '0;
    if (write_fire && write_hit && write_region == RegionPortStat) begin
      clear_valid = 1'b1;
      if (write_offset >= 32'h520) begin
        clear_kind  = 2'd2;
        clear_index = QueueBits'((write_offset - 32'h520) >> 2);
      end else if (write_offset >= 32'h4E0) begin
        clear_kind  = 2'd1;
        clear_index = QueueBits'((write_offset - 32'h4E0) >> 2);
      end else begin
        clear_kind  = 2'd0;
        clear_index = QueueBits'((write_offset - 32'h480) >> 2);
      end
    end
  end

  // new settings of the written port
  krn_port_cfg_t write_live;
  krn_port_cfg_t write_shadow;

  assign write_live   = cfg_write(live[write_port], 1'b0, write_offset, write_value);
  assign write_shadow = cfg_write(shadow[write_port], 1'b1, write_offset, write_value);

  // settings registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        live[port]   <= port_reset(port);
        shadow[port] <= port_reset(port);
      end
      reserve_live   <= GlobalReserveReset;
      reserve_shadow <= GlobalReserveReset;
      commit_pulse   <= 1'b0;
      irq_enable     <= '0;
    end else begin
      commit_pulse <= 1'b0;
      if (write_fire && write_hit && write_region == RegionPortCfg) begin
        live[write_port]   <= write_live;
        shadow[write_port] <= write_shadow;
      end
      if (write_fire && write_hit && write_region == RegionGlobal) begin
        if (aw_addr[15:0] == AddrGlobalReserve[15:0]) begin
          reserve_shadow <= merge(32'(reserve_shadow), w_data, w_strb)[ThreshBits-1:0];
        end
        if (aw_addr[15:0] == AddrIrqEnable[15:0]) begin
          irq_enable <= merge(32'(irq_enable), w_data, w_strb)[NumIrq-1:0];
        end
        if (aw_addr[15:0] == AddrCommit[15:0] && w_strb[0] && w_data[0]) begin
          commit_pulse <= 1'b1;
          reserve_live <= reserve_shadow;
          for (int unsigned port = 0; port < NumPorts; port++) begin
            live[port] <= commit_fields(live[port], shadow[port]);
          end
        end
      end
    end
  end

  assign port_cfg = live;
  assign glb_cfg  = '{global_reserve: reserve_live, commit: commit_pulse};

  // interrupt causes
  logic [NumIrq-1:0] irq_set;
  logic [NumIrq-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      irq_set[0] = irq_set[0] | adm_evt[port].drop_pfc;
      irq_set[1] = irq_set[1] | egress_evt[port].underrun;
    end
    irq_clear = '0;
    if (write_fire && write_region == RegionGlobal && aw_addr[15:0] == AddrIrqStatus[15:0]
        && w_strb[0]) begin
      irq_clear = w_data[NumIrq-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq         <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq        <= |(irq_status & irq_enable);
    end
  end

  // write response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RespOkay;
    end else if (write_fire) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= write_hit ? RespOkay : RespSlvErr;
    end else if (s_axil_bready) begin
      s_axil_bvalid <= 1'b0;
    end
  end

  // read address stage
  logic                   ar_held;
  logic [CsrAddrBits-1:0] ar_addr;
  logic                   read_fire;

  assign s_axil_arready = rst_n && !ar_held;
  assign read_fire      = ar_held && (!s_axil_rvalid || s_axil_rready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held <= 1'b0;
      ar_addr <= '0;
    end else if (s_axil_arvalid && s_axil_arready) begin
      ar_held <= 1'b1;
      ar_addr <= s_axil_araddr;
    end else if (read_fire) begin
      ar_held <= 1'b0;
    end
  end

  // decode a read
  logic [1:0]          read_region;
  logic [PortBits-1:0] read_port;
  logic                read_port_ok;
  int unsigned         read_offset;
  reg_read_t           read_cfg;
  logic                read_hit;
  logic [31:0]         read_value;
  logic                read_latch;

  assign read_region  = ar_addr[17:16];
  assign read_port    = PortBits'(ar_addr[15:12]);
  assign read_port_ok = (int'(ar_addr[15:12]) < NumPorts);
  assign read_offset  = {20'h0, ar_addr[11:2], 2'b00};
  assign read_cfg     = cfg_read(live[read_port], shadow[read_port], read_offset);
  assign count_port   = read_port;
  assign count_slot   = 6'(read_offset >> 3);

  always_comb begin
    read_hit   = 1'b0;
    read_value = 32'h0;
    read_latch = 1'b0;
    if (read_region == RegionGlobal && ar_addr[15:6] == '0) begin
      read_hit = 1'b1;
      if (ar_addr[15:0] == AddrId[15:0]) begin
        read_value = IdValue;
      end else if (ar_addr[15:0] == AddrBuild[15:0]) begin
        read_value = {8'(Cfg.port_data_bits / 8), 8'(Cfg.num_banks), 8'(Cfg.num_ports), 8'h0};
      end else if (ar_addr[15:0] == AddrStatus[15:0]) begin
        read_value = {31'h0, init_done};
      end else if (ar_addr[15:0] == AddrCommit[15:0]) begin
        read_value = 32'h0;
      end else if (ar_addr[15:0] == AddrGlobalReserve[15:0]) begin
        read_value = 32'(reserve_shadow);
      end else if (ar_addr[15:0] == AddrIrqStatus[15:0]) begin
        read_value = 32'(irq_status);
      end else if (ar_addr[15:0] == AddrIrqEnable[15:0]) begin
        read_value = 32'(irq_enable);
      end else if (ar_addr[15:0] == AddrFreeCells[15:0]) begin
        read_value = 32'(free_cells);
      end else if (ar_addr[15:0] == AddrSnapshot[15:0]) begin
        read_value = 32'(snapshot);
      end else begin
        read_hit = 1'b0;
      end
    end else if (read_region == RegionPortCfg && read_port_ok) begin
      read_hit   = read_cfg.hit;
      read_value = read_cfg.value;
    end else if (read_region == RegionPortStat && read_port_ok) begin
      read_hit = 1'b1;
      if (read_offset < 32'h180 && (((read_offset >> 3) < 6'd21) || ((read_offset >> 3) >= 6'd32))) begin
        if (read_offset[2]) begin
          read_value = 32'(snapshot);
        end else begin
          read_value = count_value[31:0];
          read_latch = 1'b1;
        end
      end else if (read_offset == 32'h400) begin
        read_value = {20'h0, xoff[read_port], paused[read_port]};
      end else if (read_offset >= 32'h440 && read_offset < 32'h440 + 4 * NumQueues) begin
        read_value = 32'(queue_depth[read_port][(read_offset-32'h440)>>2]);
      end else if (read_offset >= 32'h480 && read_offset < 32'h480 + 4 * NumQueues) begin
        read_value = 32'(queue_peak[read_port][(read_offset-32'h480)>>2]);
      end else if (read_offset >= 32'h4C0 && read_offset < 32'h4C0 + 4 * NumGroups) begin
        read_value = 32'(shared_use[read_port][(read_offset-32'h4C0)>>2]);
      end else if (read_offset >= 32'h4E0 && read_offset < 32'h4E0 + 4 * NumGroups) begin
        read_value = 32'(shared_peak[read_port][(read_offset-32'h4E0)>>2]);
      end else if (read_offset >= 32'h500 && read_offset < 32'h500 + 4 * NumLossless) begin
        read_value = 32'(headroom_use[read_port][(read_offset-32'h500)>>2]);
      end else if (read_offset >= 32'h520 && read_offset < 32'h520 + 4 * NumLossless) begin
        read_value = 32'(headroom_peak[read_port][(read_offset-32'h520)>>2]);
      end else begin
        read_hit = 1'b0;
      end
    end
  end

  // read data and counter snapshot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= '0;
      s_axil_rresp  <= RespOkay;
      snapshot      <= '0;
    end else if (read_fire) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rdata  <= read_hit ? read_value : 32'h0;
      s_axil_rresp  <= read_hit ? RespOkay : RespSlvErr;
      if (read_hit && read_latch) begin
        snapshot <= 8'(count_value >> 32);
      end
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

  krn_csr_counters #(
    .Cfg(Cfg)
  ) u_counters (
    .clk          (clk),
    .rst_n        (rst_n),
    .ingress_evt  (ingress_evt),
    .adm_evt      (adm_evt),
    .pfc_evt      (pfc_evt),
    .egress_evt   (egress_evt),
    .queue_depth  (queue_depth),
    .shared_use   (shared_use),
    .headroom_use (headroom_use),
    .clear_valid  (clear_valid),
    .clear_port   (clear_port),
    .clear_kind   (clear_kind),
    .clear_index  (clear_index),
    .read_port    (count_port),
    .read_counter (count_slot),
    .read_count   (count_value),
    .queue_peak   (queue_peak),
    .shared_peak  (shared_peak),
    .headroom_peak(headroom_peak)
  );

`ifndef SYNTHESIS
  // checks
  property p_bvalid_held;
    @(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid
        && $stable(s_axil_bresp);
  endproperty
  property p_rvalid_held;
    @(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid
        && $stable(s_axil_rdata) && $stable(s_axil_rresp);
  endproperty
  a_bvalid_held: assert property (p_bvalid_held);
  a_rvalid_held: assert property (p_rvalid_held);
`endif

endmodule
