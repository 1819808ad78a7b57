// Configuration and status registers

module krn_csr
  import krn_pkg::*;
  import krn_csr_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type adm_qevt_t = logic
) (
    input logic clk,
    input logic rst_n,
    // AXI4-Lite slave
    input logic [CsrAddrBits-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [CsrAddrBits-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    // settings
    output krn_port_cfg_t [Cfg.num_ports-1:0] port_cfg,
    output krn_glb_cfg_t glb_cfg,
    output logic [QueueBits-1:0] wred_queue,
    output krn_wred_curve_t [Cfg.num_ports-1:0] wred_curve,
    output logic seed_load,
    output logic [Cfg.num_ports-1:0][31:0] seed,
    // status
    input logic init_done,
    input logic [Cfg.num_ports-1:0][NumPrios-1:0] paused,
    input logic [Cfg.num_ports-1:0][NumLossless-1:0] xoff,
    input logic [krn_cell_count_bits(Cfg)-1:0] free_cells,
    // counter events
    input krn_ingress_evt_t [Cfg.num_ports-1:0] ingress_evt,
    input krn_adm_evt_t [Cfg.num_ports-1:0] adm_evt,
    input krn_pfc_evt_t [Cfg.num_ports-1:0] pfc_evt,
    input krn_egress_evt_t [Cfg.num_ports-1:0] egress_evt,
    input adm_qevt_t [Cfg.num_ports-1:0] adm_qevt,
    input krn_wd_evt_t [Cfg.num_ports-1:0] wd_evt,
    input krn_wd_state_t [Cfg.num_ports-1:0] wd_state,
    // telemetry
    input logic [Cfg.num_ports-1:0][NumQueues-1:0][ThreshBits-1:0] queue_depth,
    input logic [Cfg.num_ports-1:0][NumGroups-1:0][ThreshBits-1:0] shared_use,
    input logic [Cfg.num_ports-1:0][NumLossless-1:0][ThreshBits-1:0] headroom_use,
    input logic [ThreshBits-1:0] shared_free,
    // interrupt
    output logic irq
);

  `include "krn_params.svh"

  // register map
  localparam logic [31:0] IdValue = 32'h4B52_4E10;
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrBuild = 16'h0004;
  localparam logic [15:0] AddrStatus = 16'h0008;
  localparam logic [15:0] AddrCommit = 16'h000C;
  localparam logic [15:0] AddrGlobalReserve = 16'h0010;
  localparam logic [15:0] AddrIrqStatus = 16'h0014;
  localparam logic [15:0] AddrIrqEnable = 16'h0018;
  localparam logic [15:0] AddrFreeCells = 16'h001C;
  localparam logic [15:0] AddrSnapshot = 16'h0020;
  localparam logic [15:0] AddrSharedFree = 16'h0024;
  localparam logic [1:0] RegionGlobal = 2'd0;
  localparam logic [1:0] RegionPortCfg = 2'd1;
  localparam logic [1:0] RegionPortStat = 2'd2;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam int unsigned NumIrq = 4;
  localparam int unsigned SlotBits = $clog2(NumCountSlots);
  localparam logic [ThreshBits-1:0] GlobalReserveReset =
      ThreshBits'(Cfg.num_ports * MaxFrameCells + 5 * 2 * Cfg.num_banks);

  // port status words
  localparam logic [9:0] WordPfcState = 10'h100;
  localparam logic [9:0] WordWdEvents = 10'h102;
  localparam logic [9:0] WordQueueDepth = 10'h110;
  localparam logic [9:0] WordQueuePeak = 10'h120;
  localparam logic [9:0] WordSharedUse = 10'h130;
  localparam logic [9:0] WordSharedPeak = 10'h138;
  localparam logic [9:0] WordHeadroomUse = 10'h140;
  localparam logic [9:0] WordHeadroomPeak = 10'h148;

  typedef enum logic [2:0] {
    ReadNone,
    ReadGlobal,
    ReadSetting,
    ReadCountLow,
    ReadCountHigh,
    ReadStatus
  } read_kind_e;

  // Whether a port status word is a register other than a counter
  function automatic logic status_mapped(input logic [9:0] word);
    return (word >= WordPfcState && word <= WordWdEvents)
        || (word >= WordQueueDepth && word < WordQueueDepth + 10'(NumQueues))
        || (word >= WordQueuePeak && word < WordQueuePeak + 10'(NumQueues))
        || (word >= WordSharedUse && word < WordSharedUse + 10'(NumGroups))
        || (word >= WordSharedPeak && word < WordSharedPeak + 10'(NumGroups))
        || (word >= WordHeadroomUse && word < WordHeadroomUse + 10'(NumLossless))
        || (word >= WordHeadroomPeak && word < WordHeadroomPeak + 10'(NumLossless));
  endfunction

  // Whether a port status word is a writable watermark
  function automatic logic peak_word(input logic [9:0] word);
    return (word >= WordQueuePeak && word < WordQueuePeak + 10'(NumQueues))
        || (word >= WordSharedPeak && word < WordSharedPeak + 10'(NumGroups))
        || (word >= WordHeadroomPeak && word < WordHeadroomPeak + 10'(NumLossless));
  endfunction

  // Counter slot of a port status word, valid when mapped
  function automatic logic [SlotBits:0] counter_slot(input logic [9:0] word);
    logic [SlotBits:0] slot;
    logic [       5:0] number;
    logic [       3:0] kind;
    logic [       3:0] queue_index;
    number      = word[6:1];
    kind        = word[8:5];
    queue_index = word[4:1];
    slot        = '0;
    if (word[9:7] == 3'b000 && (number <= 6'(SlotRxBytes) || number >= 6'(SlotPfcTx))) begin
      slot = {1'b1, SlotBits'(number)};
    end else if (word[9] && kind < 4'(NumQueueKinds) && queue_index < 4'(NumQueues)) begin
      slot = {1'b1, SlotBits'(QueueSlotBase) + SlotBits'({kind, queue_index})};
    end
    return slot;
  endfunction

  // Expand byte strobes to a bit mask
  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    logic [31:0] mask;
    for (int unsigned byte_index = 0; byte_index < 4; byte_index++) begin
      mask[8*byte_index+:8] = {8{strobe[byte_index]}};
    end
    return mask;
  endfunction

  // Write channel capture
  logic                   aw_held;
  logic [CsrAddrBits-1:0] aw_addr;
  logic                   w_held;
  logic [           31:0] w_data;
  logic [            3:0] w_strb;
  logic                   write_fire;
  logic                   write_settings;
  logic                   cmd_valid;
  logic                   settings_ready;
  logic                   settings_busy;

  // A write waits for the previous response and for a running commit. A port-setting or
  // COMMIT write also waits for the settings RAMs to be initialized.
  assign s_axil_awready = rst_n && !aw_held;
  assign s_axil_wready = rst_n && !w_held;
  assign write_settings = (aw_addr[17:16] == RegionPortCfg)
      || (aw_addr[17:16] == RegionGlobal && aw_addr[15:0] == AddrCommit);
  assign write_fire     = aw_held && w_held && !cmd_valid && !s_axil_bvalid && !settings_busy
      && (settings_ready || !write_settings);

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

  // Decode a write
  logic [1:0] write_region;
  logic       write_port_ok;
  logic [9:0] write_word;
  logic       write_hit;

  assign write_region  = aw_addr[17:16];
  assign write_port_ok = (int'(aw_addr[15:12]) < NumPorts);
  assign write_word    = aw_addr[11:2];

  always_comb begin
    write_hit = 1'b0;
    if (write_region == RegionGlobal) begin
      write_hit = (aw_addr[15:0] == AddrCommit) || (aw_addr[15:0] == AddrGlobalReserve)
          || (aw_addr[15:0] == AddrIrqStatus) || (aw_addr[15:0] == AddrIrqEnable);
    end else if (write_region == RegionPortCfg) begin
      write_hit = write_port_ok && (aw_addr[1:0] == 2'b00) && setting_mapped(write_word);
    end else if (write_region == RegionPortStat) begin
      write_hit = write_port_ok && (aw_addr[1:0] == 2'b00) &&
          (peak_word(write_word) || write_word == WordWdEvents);
    end
  end

  // Register the write command
  logic                cmd_hit;
  logic [         1:0] cmd_region;
  logic [PortBits-1:0] cmd_port;
  logic [        15:0] cmd_offset;
  logic [         9:0] cmd_word;
  logic [        31:0] cmd_data;
  logic [        31:0] cmd_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid  <= 1'b0;
      cmd_hit    <= 1'b0;
      cmd_region <= '0;
      cmd_port   <= '0;
      cmd_offset <= '0;
      cmd_word   <= '0;
      cmd_data   <= '0;
      cmd_mask   <= '0;
    end else begin
      cmd_valid <= write_fire;
      if (write_fire) begin
        cmd_hit    <= write_hit;
        cmd_region <= write_region;
        cmd_port   <= PortBits'(aw_addr[15:12]);
        cmd_offset <= aw_addr[15:0];
        cmd_word   <= write_word;
        cmd_data   <= w_data;
        cmd_mask   <= strobe_mask(w_strb);
      end
    end
  end

  // Apply the write
  logic cmd_global;
  logic cmd_setting;
  logic cmd_status;
  logic commit;

  assign cmd_global  = cmd_valid && cmd_hit && (cmd_region == RegionGlobal);
  assign cmd_setting = cmd_valid && cmd_hit && (cmd_region == RegionPortCfg);
  assign cmd_status  = cmd_valid && cmd_hit && (cmd_region == RegionPortStat);
  assign commit      = cmd_global && (cmd_offset == AddrCommit) && cmd_mask[0] && cmd_data[0];

  logic [ThreshBits-1:0] reserve_live;
  logic [ThreshBits-1:0] reserve_shadow;
  logic                  settings_apply;
  logic [    NumIrq-1:0] irq_status;
  logic [    NumIrq-1:0] irq_enable;
  logic [           7:0] snapshot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_live   <= GlobalReserveReset;
      reserve_shadow <= GlobalReserveReset;
      irq_enable     <= '0;
    end else begin
      if (cmd_global && cmd_offset == AddrGlobalReserve) begin
        reserve_shadow <= ((reserve_shadow & ~cmd_mask[ThreshBits-1:0])
            | (cmd_data[ThreshBits-1:0] & cmd_mask[ThreshBits-1:0]));
      end
      if (cmd_global && cmd_offset == AddrIrqEnable) begin
        irq_enable <= (irq_enable & ~cmd_mask[NumIrq-1:0]) | (cmd_data[NumIrq-1:0]
            & cmd_mask[NumIrq-1:0]);
      end
      if (settings_apply) begin
        reserve_live <= reserve_shadow;
      end
    end
  end

  assign glb_cfg = '{global_reserve: reserve_live};

  // Write response, once the write has taken effect
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RespOkay;
    end else if ((cmd_valid && !commit) || settings_apply) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= (cmd_valid && !cmd_hit) ? RespSlvErr : RespOkay;
    end else if (s_axil_bready) begin
      s_axil_bvalid <= 1'b0;
    end
  end

  // Watermark clears
  logic                 clear_valid;
  logic [          1:0] clear_kind;
  logic [QueueBits-1:0] clear_index;

  always_comb begin
    clear_valid = cmd_status && peak_word(cmd_word);
    clear_kind  = 2'd0;
    clear_index = QueueBits'(cmd_word[3:0]);
    if (cmd_word >= WordHeadroomPeak) begin
      clear_kind  = 2'd2;
      clear_index = QueueBits'(cmd_word[1:0]);
    end else if (cmd_word >= WordSharedPeak) begin
      clear_kind  = 2'd1;
      clear_index = QueueBits'(cmd_word[2:0]);
    end
  end

  // Interrupt causes and watchdog events
  logic [  NumIrq-1:0]                 irq_set;
  logic [  NumIrq-1:0]                 irq_clear;
  logic [NumPorts-1:0][2*NumPrios-1:0] wd_seen;

  always_comb begin
    irq_set = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      irq_set[0] = irq_set[0] | adm_evt[port].drop_pfc;
      irq_set[1] = irq_set[1] | egress_evt[port].underrun;
      irq_set[2] = irq_set[2] | (|wd_evt[port].fire);
      irq_set[3] = irq_set[3] | (|wd_evt[port].storm);
    end
    irq_clear = '0;
    if (cmd_global && cmd_offset == AddrIrqStatus) begin
      irq_clear = cmd_data[NumIrq-1:0] & cmd_mask[NumIrq-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq        <= 1'b0;
      wd_seen    <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq        <= |(irq_status & irq_enable);
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (cmd_status && cmd_port == PortBits'(port) && cmd_word == WordWdEvents) begin
          wd_seen[port] <= (wd_seen[port] & ~(cmd_data[2*NumPrios-1:0]
              & cmd_mask[2*NumPrios-1:0])) | {wd_evt[port].storm, wd_evt[port].fire};
        end else begin
          wd_seen[port] <= wd_seen[port] | {wd_evt[port].storm, wd_evt[port].fire};
        end
      end
    end
  end

  // Read address capture, one read in flight
  logic                   read_busy;
  logic [CsrAddrBits-1:0] ar_addr;
  logic [            4:0] read_stage;
  logic                   count_ready;
  logic                   stage_stall;

  assign s_axil_arready = rst_n && !read_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy  <= 1'b0;
      ar_addr    <= '0;
      read_stage <= '0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        read_busy  <= 1'b1;
        ar_addr    <= s_axil_araddr;
        read_stage <= 5'b00001;
      end else if (!stage_stall) begin
        read_stage <= read_stage << 1;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        read_busy <= 1'b0;
      end
    end
  end

  // Decode a read
  logic       [       1:0] read_region;
  logic                    read_port_ok;
  logic       [       9:0] read_word_next;
  logic       [SlotBits:0] read_slot_next;
  read_kind_e              read_kind_next;

  assign read_region    = ar_addr[17:16];
  assign read_port_ok   = (int'(ar_addr[15:12]) < NumPorts);
  assign read_word_next = ar_addr[11:2];
  assign read_slot_next = counter_slot(read_word_next);

  always_comb begin
    read_kind_next = ReadNone;
    if (ar_addr[1:0] != 2'b00) begin
      read_kind_next = ReadNone;
    end else if (read_region == RegionGlobal && ar_addr[15:0] <= AddrSharedFree) begin
      read_kind_next = ReadGlobal;
    end else if (read_region == RegionPortCfg && read_port_ok && setting_mapped(
            read_word_next
        )) begin
      read_kind_next = ReadSetting;
    end else if (read_region == RegionPortStat && read_port_ok) begin
      if (read_slot_next[SlotBits]) begin
        read_kind_next = read_word_next[0] ? ReadCountHigh : ReadCountLow;
      end else if (status_mapped(read_word_next)) begin
        read_kind_next = ReadStatus;
      end
    end
  end

  read_kind_e                read_kind;
  logic       [PortBits-1:0] read_port;
  logic       [         9:0] read_word;
  logic       [        15:0] read_offset;
  logic       [SlotBits-1:0] read_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_kind   <= ReadNone;
      read_port   <= '0;
      read_word   <= '0;
      read_offset <= '0;
      read_slot   <= '0;
    end else if (read_stage[0]) begin
      read_kind   <= read_kind_next;
      read_port   <= read_port_ok ? PortBits'(ar_addr[15:12]) : '0;
      read_word   <= read_word_next;
      read_offset <= ar_addr[15:0];
      read_slot   <= read_slot_next[SlotBits-1:0];
    end
  end

  // A counter read waits for the counter RAMs to clear after reset, and a setting read for its
  // port's settings RAM.
  logic setting_grant;

  assign stage_stall = read_stage[1] && (((read_kind == ReadCountLow) && !count_ready)
      || ((read_kind == ReadSetting) && !setting_grant));

  // Global and status values
  logic [        31:0]                                  read_value;
  logic [NumPorts-1:0][  NumQueues-1:0][ThreshBits-1:0] queue_peak;
  logic [NumPorts-1:0][  NumGroups-1:0][ThreshBits-1:0] shared_peak;
  logic [NumPorts-1:0][NumLossless-1:0][ThreshBits-1:0] headroom_peak;
  logic [        31:0]                                  global_next;
  logic [        31:0]                                  status_next;
  logic [         3:0]                                  status_index;

  assign status_index = read_word[3:0];

  always_comb begin
    unique case (read_offset)
      AddrId: global_next = IdValue;
      AddrBuild:
      global_next = {8'(Cfg.port_data_bits / 8), 8'(Cfg.num_banks), 8'(Cfg.num_ports), 8'h0};
      AddrStatus: global_next = {31'h0, init_done};
      AddrGlobalReserve: global_next = 32'(reserve_shadow);
      AddrIrqStatus: global_next = 32'(irq_status);
      AddrIrqEnable: global_next = 32'(irq_enable);
      AddrFreeCells: global_next = 32'(free_cells);
      AddrSnapshot: global_next = 32'(snapshot);
      AddrSharedFree: global_next = 32'(shared_free);
      default: global_next = 32'h0;
    endcase
    unique case (read_word[9:4])
      WordPfcState[9:4]: begin
        unique case (status_index)
          4'd0:    status_next = {20'h0, xoff[read_port], paused[read_port]};
          4'd1:    status_next = {16'h0, wd_state[read_port].storm, wd_state[read_port].draining};
          4'd2:    status_next = {16'h0, wd_seen[read_port]};
          default: status_next = 32'h0;
        endcase
      end
      WordQueueDepth[9:4]: status_next = 32'(queue_depth[read_port][status_index]);
      WordQueuePeak[9:4]: status_next = 32'(queue_peak[read_port][status_index]);
      WordSharedUse[9:4]: begin
        status_next = status_index[3] ? 32'(shared_peak[read_port][status_index[2:0]]) :
            32'(shared_use[read_port][status_index[2:0]]);
      end
      WordHeadroomUse[9:4]: begin
        status_next = status_index[3] ? 32'(headroom_peak[read_port][status_index[1:0]]) :
            32'(headroom_use[read_port][status_index[1:0]]);
      end
      default: status_next = 32'h0;
    endcase
  end

  // Take a global or status value, or a setting from the port's RAM a cycle after the grant
  logic [31:0] setting_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_value <= '0;
    end else if (read_stage[1]) begin
      read_value <= (read_kind == ReadStatus) ? status_next : global_next;
    end else if (read_stage[2] && read_kind == ReadSetting) begin
      read_value <= setting_data;
    end
  end

  krn_csr_settings #(
      .Cfg(Cfg)
  ) u_settings (
      .clk        (clk),
      .rst_n      (rst_n),
      .merge_valid(write_fire && write_hit && (write_region == RegionPortCfg)),
      .merge_port (PortBits'(aw_addr[15:12])),
      .merge_word (write_word[SettingBits-1:0]),
      .write_valid(cmd_setting),
      .write_port (cmd_port),
      .write_word (cmd_word[SettingBits-1:0]),
      .write_data (cmd_data),
      .write_mask (cmd_mask),
      .commit     (commit),
      .ready      (settings_ready),
      .busy       (settings_busy),
      .apply      (settings_apply),
      .read_valid (read_stage[1] && (read_kind == ReadSetting)),
      .read_port  (read_port),
      .read_word  (read_word[SettingBits-1:0]),
      .read_grant (setting_grant),
      .read_data  (setting_data),
      .port_cfg   (port_cfg),
      .wred_queue (wred_queue),
      .wred_curve (wred_curve),
      .seed_load  (seed_load),
      .seed       (seed)
  );

  // Counter read
  logic                   count_valid;
  logic [CounterBits-1:0] count_value;

  krn_csr_counters #(
      .Cfg       (Cfg),
      .adm_qevt_t(adm_qevt_t)
  ) u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .ingress_evt(ingress_evt),
      .adm_evt    (adm_evt),
      .pfc_evt    (pfc_evt),
      .egress_evt (egress_evt),
      .adm_qevt   (adm_qevt),
      .wd_evt     (wd_evt),
      .ready      (count_ready),
      .read_req   (read_stage[1] && (read_kind == ReadCountLow) && count_ready),
      .read_port  (read_port),
      .read_slot  (read_slot),
      .read_valid (count_valid),
      .read_count (count_value)
  );

  krn_csr_peaks #(
      .Cfg(Cfg)
  ) u_peaks (
      .clk          (clk),
      .rst_n        (rst_n),
      .queue_depth  (queue_depth),
      .shared_use   (shared_use),
      .headroom_use (headroom_use),
      .clear_valid  (clear_valid),
      .clear_port   (cmd_port),
      .clear_kind   (clear_kind),
      .clear_index  (clear_index),
      .queue_peak   (queue_peak),
      .shared_peak  (shared_peak),
      .headroom_peak(headroom_peak)
  );

  // Read data and counter snapshot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= '0;
      s_axil_rresp  <= RespOkay;
      snapshot      <= '0;
    end else if (read_stage[4]) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rresp  <= (read_kind == ReadNone) ? RespSlvErr : RespOkay;
      unique case (read_kind)
        ReadGlobal, ReadSetting, ReadStatus: s_axil_rdata <= read_value;
        ReadCountLow:                        s_axil_rdata <= count_value[31:0];
        ReadCountHigh:                       s_axil_rdata <= 32'(snapshot);
        default:                             s_axil_rdata <= 32'h0;
      endcase
      if (read_kind == ReadCountLow) begin
        snapshot <= 8'(count_value >> 32);
      end
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_bvalid_held;
    @(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid
        && $stable(
        s_axil_bresp
    );
  endproperty
  property p_rvalid_held;
    @(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid
        && $stable(
        s_axil_rdata
    ) && $stable(
        s_axil_rresp
    );
  endproperty
  property p_count_in_time;
    @(posedge clk) disable iff (!rst_n) read_stage[4] && (read_kind == ReadCountLow) |->
        count_valid;
  endproperty
  property p_no_write_in_commit;
    @(posedge clk) disable iff (!rst_n) settings_busy |-> !cmd_valid;
  endproperty
  a_bvalid_held :
  assert property (p_bvalid_held);
  a_no_write_in_commit :
  assert property (p_no_write_in_commit);
  a_rvalid_held :
  assert property (p_rvalid_held);
  a_count_in_time :
  assert property (p_count_in_time);
`endif

endmodule
