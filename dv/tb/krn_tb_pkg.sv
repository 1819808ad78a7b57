// Top-level testbench classes

package krn_tb_pkg;
  import krn_pkg::*;

  localparam krn_cfg_t Cfg = KrnCfgBuild;
  `include "krn_params.svh"
  `include "krn_types.svh"

  typedef virtual krn_tb_if #(.Cfg(Cfg)) krn_vif_t;

  // egress path levels, written by krn_tb_idle_probe
  typedef struct {
    longint pops;
    longint landed;
    bit     queued;
    bit     window_full;
    bit     read_waiting;
    bit     beat_waiting;
  } krn_idle_probe_t;

  krn_idle_probe_t idle_probe[krn_pkg::MaxCopies];

  // settings in force of each port, and the XOFF changes of every group, written by tb_top
  krn_port_cfg_t cfg_in_force[krn_pkg::MaxCopies];
  int unsigned   xoff_changes = 0;

  // Every register of one port, as the model keeps them. The unit struct krn_port_cfg_t holds
  // only the settings that the units read in parallel.
  typedef struct packed {
    logic                                 trust_dscp;
    logic [2:0]                           default_prio;
    logic [NumPrios-1:0][2:0]             pcp_prio;
    logic [63:0][2:0]                     dscp_prio;
    logic [NumPrios-1:0][1:0]             tc_mc_queue;
    logic [NumPrios-1:0][2:0]             prio_group;
    logic [NumLossless-1:0]               lossless;
    logic [NumGroups-1:0][ThreshBits-1:0] min_reserve;
    logic [NumGroups-1:0]                 dynamic;
    logic [NumGroups-1:0][3:0]            alpha_code;
    logic [NumGroups-1:0][ThreshBits-1:0] shared_limit;
    logic [NumLossless-1:0][ThreshBits-1:0] headroom;
    logic [NumLossless-1:0][ThreshBits-1:0] hysteresis;
    logic [NumQueues-1:0][ThreshBits-1:0] queue_limit;
    logic [ThreshBits-1:0]                desc_reserve;
    logic [NumQueues-1:0]                 wred_en;
    logic [NumQueues-1:0][ThreshBits-1:0] wred_min;
    logic [NumQueues-1:0][ThreshBits-1:0] wred_max;
    logic [NumQueues-1:0][15:0]           wred_mantissa;
    logic [NumQueues-1:0][4:0]            wred_shift;
    logic [31:0]                          lfsr_seed;
    logic [NumQueues-1:0]                 strict;
    logic [NumQueues-1:0][15:0]           quantum;
    logic [NumQueues-1:0][NumPrios-1:0]   queue_prios;
    logic [NumQueues-1:0]                 shaper_en;
    logic [NumQueues-1:0][15:0]           shaper_rate;
    logic [NumQueues-1:0][19:0]           shaper_burst;
    logic                                 port_shaper_en;
    logic [15:0]                          port_shaper_rate;
    logic [19:0]                          port_shaper_burst;
    logic                                 pfc_rx_en;
    logic                                 pfc_tx_en;
    logic                                 link_pause;
    logic [19:0]                          quanta_inc;
    logic [15:0]                          pause_time;
    logic [15:0]                          refresh;
    logic [47:0]                          station;
    logic                                 wd_en;
    logic [23:0]                          wd_detect;
    logic [23:0]                          wd_restore;
    logic [7:0]                           wd_storm_share;
    logic [23:0]                          wd_storm_window;
    logic [15:0]                          repl_xoff;
    logic [15:0]                          repl_full;
  } krn_port_regs_t;

  `include "krn_frame.svh"
  `include "krn_wred_model.svh"
  `include "krn_model.svh"
  `include "krn_ideal_switch.svh"
  `include "krn_counter_model.svh"
  `include "krn_shaper_model.svh"
  `include "krn_wd_model.svh"
  `include "krn_regs.svh"
  `include "krn_axil_master.svh"
  `include "krn_pcap.svh"
  `include "krn_mac_rx.svh"
  `include "krn_mac_tx.svh"
  `include "krn_scoreboard.svh"
  `include "krn_env.svh"
  `include "krn_loop_link.svh"
  `include "krn_traffic.svh"
  `include "krn_tests.svh"
endpackage
