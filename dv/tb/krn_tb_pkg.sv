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

  // record stores of the ingress writers and release units of the banks, written by
  // krn_tb_record_probe
  typedef struct {
    int     peak;
    longint full_cycles;
  } krn_record_probe_t;

  typedef struct {
    longint writes;
    longint discards;
    longint releases;
    longint held;
    int     most_waiting;
  } krn_bank_probe_t;

  krn_record_probe_t record_probe[krn_pkg::MaxCopies];
  krn_bank_probe_t   bank_probe[2 * krn_pkg::MaxCopies];
  bit                probe_clear = 0;

  // settings in force of each port, and the XOFF changes of every group, written by tb_top
  krn_port_cfg_t cfg_in_force[krn_pkg::MaxCopies];
  int unsigned   xoff_changes = 0;

  // Every register of one port, as the model keeps them: the settings that the units read in
  // parallel, and the WRED curves and LFSR seed that the CSR block keeps in RAMs
  typedef struct packed {
    krn_port_cfg_t                        live;
    logic [NumQueues-1:0][ThreshBits-1:0] wred_min;
    logic [NumQueues-1:0][ThreshBits-1:0] wred_max;
    logic [NumQueues-1:0][15:0]           wred_mantissa;
    logic [NumQueues-1:0][4:0]            wred_shift;
    logic [31:0]                          lfsr_seed;
  } krn_port_regs_t;

  `include "krn_frame.svh"
  `include "krn_wred_model.svh"
  `include "krn_model.svh"
  `include "krn_limit_band.svh"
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
