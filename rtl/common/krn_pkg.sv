// Karnal-TM shared definitions

package krn_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned num_ports;
    int unsigned port_data_bits;
    int unsigned cell_bytes;
    int unsigned num_cells;
    int unsigned num_banks;
    int unsigned bank_rows;
    int unsigned descs_per_port;
    int unsigned uc_queues;
    int unsigned mc_queues;
    int unsigned cnp_queues;
    int unsigned num_prios;
    int unsigned lossless_groups;
    int unsigned max_frame_bytes;
    int unsigned stamp_bits;
    int unsigned window_frames;
    int unsigned prefetch_cells;
    int unsigned gate_cells;
    int unsigned counter_bits;
    int unsigned bank_read_latency;
  } krn_cfg_t;

  localparam krn_cfg_t KrnCfgLarge = '{
    num_ports:         16,
    port_data_bits:    512,
    cell_bytes:        64,
    num_cells:         131072,
    num_banks:         32,
    bank_rows:         4096,
    descs_per_port:    8192,
    uc_queues:         8,
    mc_queues:         4,
    cnp_queues:        1,
    num_prios:         8,
    lossless_groups:   4,
    max_frame_bytes:   9216,
    stamp_bits:        24,
    window_frames:     16,
    prefetch_cells:    32,
    gate_cells:        12,
    counter_bits:      40,
    bank_read_latency: 2
  };

  localparam krn_cfg_t KrnCfgSmall = '{
    num_ports:         4,
    port_data_bits:    128,
    cell_bytes:        64,
    num_cells:         16384,
    num_banks:         8,
    bank_rows:         2048,
    descs_per_port:    4096,
    uc_queues:         8,
    mc_queues:         4,
    cnp_queues:        1,
    num_prios:         8,
    lossless_groups:   4,
    max_frame_bytes:   9216,
    stamp_bits:        24,
    window_frames:     16,
    prefetch_cells:    32,
    gate_cells:        12,
    counter_bits:      40,
    bank_read_latency: 2
  };

  localparam krn_cfg_t KrnCfgReduced = '{
    num_ports:         2,
    port_data_bits:    128,
    cell_bytes:        64,
    num_cells:         1024,
    num_banks:         4,
    bank_rows:         256,
    descs_per_port:    256,
    uc_queues:         8,
    mc_queues:         4,
    cnp_queues:        1,
    num_prios:         8,
    lossless_groups:   4,
    max_frame_bytes:   9216,
    stamp_bits:        24,
    window_frames:     8,
    prefetch_cells:    16,
    gate_cells:        12,
    counter_bits:      40,
    bank_read_latency: 2
  };

  // Layout sizes of the cell buffer, queue manager and CSR block
  // The cell buffer keeps the fewest rows whose data RAMs are still register files. Sixteen rows
  // of 512 bits are 8,192 bits, twice the largest flop array.
  function automatic krn_cfg_t layout_cell_buffer_cfg();
    krn_cfg_t cfg;
    cfg           = KrnCfgReduced;
    cfg.bank_rows = 16;
    cfg.num_cells = cfg.num_banks * cfg.bank_rows;
    return cfg;
  endfunction

  // The queue manager keeps 128 descriptors and 12-bit stamps, the fewest that leave the link RAM
  // of each pool over 4,096 bits (128 words of 33 bits) and so in register files.
  function automatic krn_cfg_t layout_qm_cfg();
    krn_cfg_t cfg;
    cfg                = KrnCfgReduced;
    cfg.descs_per_port = 128;
    cfg.stamp_bits     = 12;
    cfg.window_frames  = 2;
    return cfg;
  endfunction

  // The CSR block takes one port, because the settings, counters and watermarks of each port
  // have sizes fixed in the packages.
  function automatic krn_cfg_t layout_csr_cfg();
    krn_cfg_t cfg;
    cfg           = KrnCfgReduced;
    cfg.num_ports = 1;
    cfg.num_banks = 2 * cfg.num_ports;
    cfg.num_cells = cfg.num_banks * cfg.bank_rows;
    return cfg;
  endfunction

  localparam krn_cfg_t KrnCfgLayoutCellBuffer = layout_cell_buffer_cfg();
  localparam krn_cfg_t KrnCfgLayoutQm = layout_qm_cfg();
  localparam krn_cfg_t KrnCfgLayoutCsr = layout_csr_cfg();

  // Build selected by the file list
`ifdef KRN_BUILD_SMALL
  localparam krn_cfg_t KrnCfgBuild = KrnCfgSmall;
`elsif KRN_BUILD_REDUCED
  localparam krn_cfg_t KrnCfgBuild = KrnCfgReduced;
`else
  localparam krn_cfg_t KrnCfgBuild = KrnCfgLarge;
`endif

  // Fixed sizes of the run-time settings
  localparam int unsigned NumPrios = 8;
  localparam int unsigned NumQueues = 13;
  localparam int unsigned NumGroups = 5;
  localparam int unsigned NumLossless = 4;
  localparam int unsigned LossyGroup = 4;
  localparam int unsigned CnpQueue = 12;
  localparam int unsigned McQueueBase = 8;
  localparam int unsigned ThreshBits = 20;
  localparam int unsigned MaxCopies = 16;
  localparam int unsigned QueueBits = 4;
  localparam int unsigned GroupBits = 3;
  localparam int unsigned CsrAddrBits = 18;

  // Drop and discard reasons
  typedef enum logic [2:0] {
    DropNone   = 3'd0,
    DropShared = 3'd1,
    DropQueue  = 3'd2,
    DropDesc   = 3'd3,
    DropWred   = 3'd4,
    DropRepl   = 3'd5,
    DropPfc    = 3'd6
  } krn_drop_e;

  // Run-time settings of one port, as driven by the CSR block
  typedef struct packed {
    // classification
    logic                                 trust_dscp;
    logic [2:0]                           default_prio;
    logic [NumPrios-1:0][2:0]             pcp_prio;
    logic [63:0][2:0]                     dscp_prio;
    logic [NumPrios-1:0][1:0]             tc_mc_queue;
    // groups (shadowed)
    logic [NumPrios-1:0][2:0]             prio_group;
    logic [NumLossless-1:0]               lossless;
    // admission (shadowed)
    logic [NumGroups-1:0][ThreshBits-1:0] min_reserve;
    logic [NumGroups-1:0]                 dynamic;
    logic [NumGroups-1:0][3:0]            alpha_code;
    logic [NumGroups-1:0][ThreshBits-1:0] shared_limit;
    logic [NumLossless-1:0][ThreshBits-1:0] headroom;
    logic [NumLossless-1:0][ThreshBits-1:0] hysteresis;
    logic [NumQueues-1:0][ThreshBits-1:0] queue_limit;
    logic [ThreshBits-1:0]                desc_reserve;
    // WRED and ECN (shadowed)
    logic [NumQueues-1:0]                 wred_en;
    // scheduler
    logic [NumQueues-1:0]                 strict;
    logic [NumQueues-1:0][15:0]           quantum;
    logic [NumQueues-1:0][NumPrios-1:0]   queue_prios;
    // shapers
    logic [NumQueues-1:0]                 shaper_en;
    logic [NumQueues-1:0][15:0]           shaper_rate;
    logic [NumQueues-1:0][19:0]           shaper_burst;
    logic                                 port_shaper_en;
    logic [15:0]                          port_shaper_rate;
    logic [19:0]                          port_shaper_burst;
    // PFC
    logic                                 pfc_rx_en;
    logic                                 pfc_tx_en;
    logic                                 link_pause;
    logic [19:0]                          quanta_inc;
    logic [15:0]                          pause_time;
    logic [15:0]                          refresh;
    logic [47:0]                          station;
    // watchdog
    logic                                 wd_en;
    logic [23:0]                          wd_detect;
    logic [23:0]                          wd_restore;
    logic [7:0]                           wd_storm_share;
    logic [23:0]                          wd_storm_window;
    // multicast replication backlog, in copies
    logic [15:0]                          repl_xoff;
    logic [15:0]                          repl_full;
  } krn_port_cfg_t;

  // Block-wide settings
  typedef struct packed {
    logic [ThreshBits-1:0] global_reserve;
  } krn_glb_cfg_t;

  // WRED curve of one queue, read by admission one queue per cycle
  typedef struct packed {
    logic [ThreshBits-1:0] min;
    logic [ThreshBits-1:0] max;
    logic [15:0]           mantissa;
    logic [4:0]            shift;
  } krn_wred_curve_t;

  // Counter events, one bit per count per cycle
  typedef struct packed {
    logic rx_frame;
    logic disc_bad;
    logic disc_oversize;
    logic disc_runt;
    logic disc_empty;
    logic disc_alloc;
    logic ctrl_frame;
    logic        rx_end;
    logic [13:0] rx_bytes;
  } krn_ingress_evt_t;

  typedef struct packed {
    logic               admit;
    logic               drop_shared;
    logic               drop_queue;
    logic               drop_desc;
    logic               drop_wred;
    logic               drop_repl;
    logic               drop_pfc;
    logic               ecn_mark;
  } krn_adm_evt_t;

  typedef struct packed {
    logic [NumPrios-1:0] pfc_tx;
    logic [NumPrios-1:0] pfc_rx;
    logic                pause_rx;
    logic                ctrl_drop;
  } krn_pfc_evt_t;

  typedef struct packed {
    logic tx_frame;
    logic underrun;
    logic returned;
    logic wd_drop;
    logic [QueueBits-1:0] queue_id;
    logic [13:0]          len;
  } krn_egress_evt_t;

  // PFC watchdog events and state of one port, one bit per priority
  typedef struct packed {
    logic [NumPrios-1:0] fire;
    logic [NumPrios-1:0] restore;
    logic [NumPrios-1:0] storm;
  } krn_wd_evt_t;

  typedef struct packed {
    logic [NumPrios-1:0] draining;
    logic [NumPrios-1:0] storm;
  } krn_wd_state_t;

  // Alpha code 0..9 stands for 2^(code-6), from 1/64 to 8
  localparam logic [3:0] AlphaCodeOne = 4'd6;

  // LFSR_SEED of a port after reset
  function automatic logic [31:0] krn_lfsr_reset_seed(input int unsigned port);
    return 32'h1D87_2B41 ^ 32'(port);
  endfunction

  function automatic int unsigned krn_clog2(input int unsigned value);
    return (value <= 1) ? 1 : $clog2(value);
  endfunction

  // Widths used in unit ports
  function automatic int unsigned krn_port_bits(input krn_cfg_t cfg);
    return krn_clog2(cfg.num_ports);
  endfunction

  function automatic int unsigned krn_row_bits(input krn_cfg_t cfg);
    return krn_clog2(cfg.bank_rows);
  endfunction

  function automatic int unsigned krn_cell_count_bits(input krn_cfg_t cfg);
    return $clog2(cfg.num_cells + 1);
  endfunction

  function automatic int unsigned krn_desc_count_bits(input krn_cfg_t cfg);
    return $clog2(cfg.descs_per_port + 1);
  endfunction

  // Frames that can wait for replication on one ingress port. The replicator falls behind
  // only when the copies of a 64 B frame outnumber its beats, and only then is a RAM queue built.
  function automatic int unsigned krn_repl_frames(input krn_cfg_t cfg);
    int unsigned min_beats;
    min_beats = (64 * 8 + cfg.port_data_bits - 1) / cfg.port_data_bits;
    return (cfg.num_ports - 1 > min_beats) ? 1024 : 16;
  endfunction

  // Count of admitted copies not yet enqueued, with room for a full replication queue and the
  // frames ahead of it
  function automatic int unsigned krn_held_count_bits(input krn_cfg_t cfg);
    int unsigned most;
    most = 2 * krn_repl_frames(cfg) * cfg.num_ports;
    return $clog2(((most > cfg.descs_per_port) ? most : cfg.descs_per_port) + 1);
  endfunction

  function automatic int unsigned krn_len_bits(input krn_cfg_t cfg);
    return $clog2(cfg.max_frame_bytes + 1);
  endfunction

  function automatic int unsigned krn_window_count_bits(input krn_cfg_t cfg);
    return $clog2(cfg.window_frames + 1);
  endfunction

  function automatic int unsigned krn_frame_cell_bits(input krn_cfg_t cfg);
    return $clog2((cfg.max_frame_bytes - 4 + cfg.cell_bytes - 1) / cfg.cell_bytes + 2);
  endfunction

endpackage
