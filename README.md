# Karnal-TM

Karnal-TM is a shared-buffer traffic manager for RoCEv2 fabrics, written in
SystemVerilog. The large build serves 16 ports of 100GbE on 512-bit AXI4-Stream
from an 8 MiB cell buffer in 32 banks. The small build serves 4 ports of 25GbE
on 128-bit streams from 1 MiB in 8 banks. Each port has eight priorities, up to
four lossless groups under PFC with headroom, 8 unicast, 4 multicast and one
CNP queue. Configuration and counters are on AXI4-Lite. The design targets one
320 MHz clock on ASAP7, and its `ID` register reads 0x4B524E10.

```
            rx AXI4-Stream (per port)                      tx AXI4-Stream (per port)
                  |                                                 ^
                  v                                                 |
  +--------------------------+    MAC control    +----------------------------------+
  | krn_ingress              |------------------>| krn_pfc_ctrl   pause timers,     |
  | parse, classify, cells   |                   |                PFC generation    |
  +--------------------------+                   +----------------------------------+
     |        |         |                              ^  paused        | PFC frames
     | adm    | alloc   | cell writes                  | xoff           v
     v        v         v                              |        +-------------------+
  +-------------+  +----------------+  +-----------------+      | krn_egress        |
  |krn_admission|  | krn_cell_alloc |  | krn_cell_buffer |<-----| window, return    |
  | accounting, |  | bank offer,    |<-| 32 banks, links,| rel  | store, start gate,|
  | XOFF/XON    |  | free lists     |  | release units   |      | tx, releases      |
  +-------------+  +----------------+  +-----------------+      +-------------------+
     ^                                   ^      | bank reads          ^ beats   ^ pops
     | enqueue       +------------+      |      v                     |         |
     +---------------| krn_mc_repl|  +-----------------+   frames +---------+  +-----------+
                     +------------+  | krn_read_engine |<---------| window  |  | krn_sched |
                           |         | arbitration,    |          +---------+  | CNP, SP,  |
                           v         | prefetch        |                       | DWRR      |
                     +------------------------+        +-----------------+     +-----------+
                     | krn_qm  descriptor     |<------------------------------------ pop
                     | pools, crossing blocks |------------------------------------> desc
                     +------------------------+
                                krn_csr: AXI4-Lite registers, counters, watermarks, interrupt
```

## Features

- Ingress parsing of up to two VLAN tags, IPv4 and IPv6 with PCP or DSCP
  trust, ECT and CNP detection, cell assembly, and discards of bad, runt,
  oversize and empty-bitmap frames
- Write-anywhere cell buffer with a rotating two-bank offer, next-but-one
  links and a release path with multicast count RAMs
- Admission with minimum reserves, static and dynamic shared limits,
  headroom, queue and descriptor limits, XOFF/XON with hysteresis and drops
  counted by reason
- WRED and ECN marking per queue, with one LFSR per ingress port (CNPs are
  never marked)
- Queue manager with per-ingress descriptor pools and crossing blocks in
  arrival order, and multicast replication
- Strict-priority and DWRR scheduling with the CNP queue first, and
  token-bucket shapers per queue and per port
- PFC reception with exact pause times, PFC generation with refresh, and a
  PFC watchdog with drain, restore and storm detection
- CSR block with shadowed settings that every port takes in the same cycle of
  a commit, 40-bit counters with snapshot reads, watermarks and an interrupt,
  and the C register header `sw/krn_regs.h` generated from the interface
  specification

The interface specification, unit boundaries, protocol models, test plan,
timing and design review are in `doc/`. Every failing test, missed target,
weakness and verification gap is listed in `doc/known_issues.rst`.

## Running

The test command is:

```
make ci
```

It runs `make lint` (Verilator -Wall and slang on both builds) and then `make
elab` (Yosys, failing on a latch, a combinational loop or an undriven or
multiply driven net) followed by `make mutants`, with `make formal` and `make
test` beside them, and ends with `make coverage`. Tests and misses listed in
`doc/known_issues.rst` are expected and do not fail the run. `.ci/run`
installs tshark and scapy and then runs the test command.

| Make target | What it runs |
|---|---|
| `make test` | Every unit and top-level testbench on a fixed seed, ending with a line `N passed, N failed` |
| `make unit-NAME`, `make top-NAME` | One unit or top-level test (`SEED=n` picks the seed, `large_` names run the large build) |
| `make top-large_mesh-full`, `make top-large_mesh69-full` | The full windows of the two large full-mesh tests, which `make test` runs shorter |
| `make model` | The Murphi models with rumur |
| `make synth` | Synthesis and slow-corner timing of every unit and the assembled top, outside CI |
| `make pnr` | Layout of every unit of `syn/pnr_units.txt`, each in its listed build, failing if any layout fails its check, outside CI |
| `make pnr UNIT=<wrapper>` | Layout of one unit, outside CI |
| `make gate-synth`, `make gate` | The netlist of `krn_tm` in the reduced build, run from X and under traffic, outside CI |

`make pnr` lays out the small build unit by unit. The larger units are laid
out at the reduced sizes of `KrnCfgReduced`, and `krn_cell_buffer`, `krn_qm`
and `krn_csr` in parts, with the logic of their own top modules in a layout of
the whole unit at a smaller size. The twenty layouts run one after another
and the largest so far needed 21.8 GB. `doc/timing.rst` describes the
synthesis, layout and gate-level flows, their options, and the sizes and
wrappers of the layouts.

## Measured results

Simulation figures are from seed 1. A figure taken before a later change of
its unit says so, and `doc/timing.rst` names the change. The layout figures
are those of `doc/timing.rst` (Finished layouts), where every check of a
layout is listed.

| Result | Figure | Make target |
|---|---|---|
| Whole CI run on a clean clone, 8 cores and 24 GB | 61.0 minutes with no layout beside it, over the aim of 60 (large top-level build 22.3 minutes, mutants 46.0, tests 52.9), 120 tests passed and `top-large_uniform` failed as listed, lines 98.1% and branches 98.8% | `make ci` through `.ci/run` |
| 16 ports at 100GbE, uniform unicast to random destinations, lossless on dynamic limits, 64 to 9,216 B including 69 B, 100,000 cycles after warm-up with a PFC round | worst port 96.94% (goal 99%, failing and listed), mean 99.81% of line rate, no loss (ideal output-queued switch on the same frames 96.90% and 99.81%) | `make top-large_uniform` |
| 16 ports at 100GbE, each port to the next, same frames | worst port 99.97% of line rate, no loss | `make top-large_throughput` |
| 4 ports at 25GbE, each port to the next, same frames | worst port 99.85% of line rate, no loss | `make top-throughput` |
| 4 ports at 25GbE, uniform to random destinations, lossless on dynamic limits, 100,000 cycles after warm-up with the PFC round | worst port 99.99%, mean 100.00%, no loss (ideal switch 100.00%), every port sent XOFF and XON in the round | `make top-uniform` |
| 16 ports at 100GbE, full mesh (each frame to the port its ingress has sent the fewest bytes), 64 to 9,216 B including 69 B, lossless on dynamic limits, 100,000 cycles after warm-up, taken before the PFC round was added | worst port 99.89%, mean 99.98% of line rate, no loss (ideal switch 99.90% and 99.98%, goal 99% on every port) | `make top-large_mesh-full` |
| Same, 30,000-cycle window with the PFC round | worst port 99.71%, mean 99.97% (ideal switch 99.67% and 99.96%) | `make top-large_mesh` |
| 16 ports at 100GbE, full mesh of 69 B frames, 100,000 cycles, taken before the PFC round was added | every port at 100.00% of the rate of 69 B frames, 7.0224 frames per cycle taken in and sent, no loss, no underrun (goal 99%) | `make top-large_mesh69-full` |
| Same, 20,000-cycle window with the PFC round | worst port 99.95% of line rate and 99.93% of the 69 B frame rate | `make top-large_mesh69` |
| 4 ports at 25GbE, full mesh, 64 to 9,216 B including 69 B, lossless on dynamic limits, 100,000 cycles after warm-up with the PFC round | worst port 99.67%, mean 99.92%, no loss (ideal switch without the round 99.60% and 99.90%) | `make top-mesh` |
| 4 ports at 25GbE, full mesh of 69 B frames, with the PFC round | worst port 99.96% of the rate of 69 B frames, 0.4388 frames per cycle sent in total, no loss | `make top-mesh69` |
| 15-to-1 incast on two lossless groups, 4 µs link model | 0 drops, peak headroom 798 of 1,486 cells | `make top-large_incast` |
| 69 B frames on 16 ports at 100GbE, releases into the banks | 0 underruns over 11,565 frames | `make top-large_underrun` |
| 3-to-1 incast, small build | 0 drops, peak headroom 295 of 636 cells | `make top-incast` |
| XOFF decision to PFC frame request, checked in every top-level test | worst 0 cycles after admission's XOFF state changes, 102 changes in `top-large_incast` (goal 8) | `make test` |
| Received PFC to the last frame start of its priority | worst 5 cycles (goal 12) | `make top-pfc_latency` |
| Received pause of T quanta to the first start of the priority after the pause | 17 cycles after ceil(T x 65,536 / `QUANTA_INC`) at 10G and 100G, never early | `make top-pfc_pause_exact` |
| Shaper rate after the burst, 0.1 Gb/s (1% of 10G) to 100 Gb/s, 60 to 1,514 B, a port shaper over two queues | within 0.03% of the setting | `make unit-sched` |
| Queue and port shapers with 60 B frames at 30, 35, 40, 50 and 100 Gb/s, bursts of 9,236 and 30,000 B | within 0.02% of the setting | `make unit-sched_short` |
| Queue shapers at 0.25, 4 and 10 Gb/s, 1,000 frames each after the burst | within 0.015% of the setting | `make top-shaper_rates` |
| Shaped queue at 5 Gb/s beside an unshaped DWRR queue at 25G | 5.001 and 20.008 Gb/s | `make top-shaper_dwrr` |
| Marked fraction at held depths, 20,000 frames per point, curves of 20% and 1% | within 0.6 points of the curve at six depths | `make unit-admission` |
| Marked fraction at held depths at the top level, 20,000 frames per point | 10 of 10 points within 1 point of the curve, every per-frame mark against the model (324 of 200,941 decisions inside the depth band) | `make top-wred_curve` |
| Line share of a backlogged priority while another priority of its port drains | 99.91% (99.96% alone, goal 99% of that) | `make top-wd_storm` |
| CNPs leaving a port whose data priorities are all paused | 90 CNPs, worst 28 cycles from last beat in to first beat out | `make top-cnp_paused` |
| DCQCN closed loop, 8 senders into one 100G port, large build | 0 drops, sender means 8.82 to 15.00 Gb/s (fair share 12.50), port 97.9 Gb/s, depth between the thresholds in 92.7% of samples and above them in none | `make top-large_dcqcn` |
| DCQCN closed loop, 3 senders into one 25G port, small build | 0 drops, sender means 4.65 to 12.39 Gb/s (fair share 8.33), 24.9 Gb/s carried, depth between the thresholds in 93.1% of samples | `make top-dcqcn` |
| Admissions of 4 ports competing at the global reserve | within 0.039 of an equal share | `make top-pool_rotation` |
| Read engine at 64, 69 and 9,216 B, 16 ports | 99.96% of line rate or better, no underrun | `make unit-read` |
| One sub-list, frames per cycle | 0.504 (0.465 needed) | `make unit-qm` |
| Four sub-lists of one queue, every ingress port of the small build, frames per cycle | 0.514 (0.465 needed) | `make unit-qm` |
| Cell writes per cycle with every port writing | 16 (large), 4 (small) | `make unit-alloc` |
| Releases per source into random banks | 0.880 sustained | `make unit-alloc` |
| Writes at 100GbE with free cells in 1, 2 or 4 of 16 bank pairs and as many ports writing 69 B frames | 0.878 cells per cycle per port, no cell lost at the 32-cell receive FIFO (two ports sharing one pair 0.500 each) | `make unit-alloc` |
| Initialization after reset | 4,096 cycles (large), 2,048 (small) | `make unit-alloc` |
| PFC message model | no error, 1,051,536 states | `make model` |
| Crossing-block model with pauses, the return store, the pop hold and the stamp order across ingress ports, and its settle check | no error, 540,247 states | `make model` |
| Allocator, release and release-progress proofs | pass, bounded at depths 20, 13 and 20 | `make formal` |
| Crossing-block order proof (2 queues, 4 descriptors) | pass, k-induction | `make formal` |
| Slow-corner timing before placement, small build | every unit and the assembled top meet 3.125 ns, worst +1,109.4 ps (assembled top, `krn_qm` to `krn_sched`), 1,173,204 cells and 155,626.1 um2 apart from RAM macros, `krn_csr` at 112,967 cells (aim half of 169,464, missed), taken before the urgent discards, the lent bank pairs, `SHARED_FREE`, the pop hold, the group clamp of `PRIO_GROUP` and the control-frame keep check | `make synth KRN_BUILD=small STREAMS=4 JOBS=2` |
| Slow-corner timing before placement, large build | every unit, part and path between units meets 3.125 ns, assembled top 8,963,852 cells and 1,145,465.0 um2 apart from RAM macros, worst +168.0 ps inside `krn_qm`, shaper charge into the registered length +819.8 ps, `krn_csr` at 496,052 cells (aim half of 740,126, missed), 58 minutes, largest process 5.74 GB, taken before the urgent discards, the lent bank pairs, `SHARED_FREE`, the pop hold, the group clamp of `PRIO_GROUP` and the control-frame keep check | `make synth STREAMS=4 JOBS=2 SYNTH_MEMORY_GB=18` |
| Layout of `krn_qm_pick` and `krn_qm_rd_arb` | 210 cells, 206 routed nets, 0 DRC, setup +2,273.5 ps WC and +2,397.3 ps BC, hold +47.2 ps WC and +31.0 ps BC, every current check passed | `make pnr UNIT=krn_pnr_qm_pick` |
| Layout of `krn_rel_unit` | 3,102 cells, 3,078 routed nets, 0 DRC, setup +2,132.2 ps WC and +2,371.0 ps BC, hold +66.9 ps WC and +33.7 ps BC, every current check passed | `make pnr UNIT=krn_pnr_rel_unit` |
| Layout of `krn_pfc_watchdog` | 6,818 cells, 6,651 routed nets, 0 DRC, setup +1,860.8 ps WC and +2,368.2 ps BC, hold +56.2 ps WC and +24.2 ps BC, earlier checks | `make pnr UNIT=krn_pnr_pfc_watchdog` |
| Layout of `krn_mc_repl` | 6,340 cells, 6,278 routed nets, 0 DRC, setup +2,075.2 ps WC and +2,324.0 ps BC, hold +61.8 ps WC and +30.9 ps BC, earlier checks | `make pnr UNIT=krn_pnr_mc_repl PNR_CORES=3` |
| Layout of `krn_pfc_ctrl` | 7,455 cells, 7,165 routed nets, 0 DRC, setup +1,987.2 ps WC and +2,307.3 ps BC, hold +57.1 ps WC and +27.2 ps BC, earlier checks | `make pnr UNIT=krn_pnr_pfc_ctrl` |
| Layout of `krn_rel_xbar` | 8,763 cells, 8,649 routed nets, 0 DRC, setup +1,607.2 ps WC and +2,267.4 ps BC, hold +71.6 ps WC and +33.1 ps BC, earlier checks | `make pnr UNIT=krn_pnr_rel_xbar` |
| Layout of `krn_qm_xblock` | 10,837 cells, 10,591 routed nets, 0 DRC, setup +1,730.0 ps WC and +2,150.0 ps BC, hold +74.3 ps WC and +37.3 ps BC, earlier checks | `make pnr UNIT=krn_pnr_qm_xblock` |
| Layout of `krn_qm_pool` | 12,358 cells, 12,303 routed nets, 0 DRC, setup +1,908.3 ps WC and +2,225.2 ps BC, hold +65.2 ps WC and +7.7 ps BC, earlier checks | `make pnr UNIT=krn_pnr_qm_pool` |
| Layout of `krn_csr_peaks` | 15,284 cells, 14,985 routed nets, 0 DRC, setup +1,740.4 ps WC and +2,173.4 ps BC, hold +64.8 ps WC and +29.3 ps BC, earlier checks | `make pnr UNIT=krn_pnr_csr_peaks` |
| Layout of `krn_cell_alloc` | 20,799 cells, 21,821 routed nets, 0 DRC, setup +1,177.3 ps WC and +2,225.7 ps BC, hold +59.9 ps WC and +23.4 ps BC, earlier checks | `make pnr UNIT=krn_pnr_cell_alloc` |
| Layout of `krn_sched` | small build not run, reduced build 20,881 cells, 20,523 routed nets, 0 DRC, setup +1,124.8 ps WC and +2,218.0 ps BC, hold +55.2 ps WC and +21.9 ps BC, earlier checks | `make pnr UNIT=krn_pnr_sched PNR_BUILD=reduced` |
| Layout of `krn_cell_buffer` at its smaller size | 25,371 cells, 27,145 routed nets, 0 DRC, setup +1,333.3 ps WC and +1,972.3 ps BC, hold +60.6 ps WC and +26.4 ps BC, every current check passed | `make pnr UNIT=krn_pnr_cell_buffer_min` |
| Layout of `krn_csr_counters` | 27,207 cells, 27,215 routed nets, 0 DRC, setup +1,682.5 ps WC and +2,291.6 ps BC, hold +57.5 ps WC and +25.2 ps BC, earlier checks | `make pnr UNIT=krn_pnr_csr_counters` |
| Layout of `krn_qm` at its smaller size | 43,569 cells, 42,917 routed nets, 0 DRC, setup +1,066.2 ps WC and +2,134.0 ps BC, hold +65.9 ps WC and +30.1 ps BC, earlier checks | `make pnr UNIT=krn_pnr_qm_min` |
| Layout of `krn_egress` | 43,505 cells, 42,810 routed nets, 0 DRC, setup +897.3 ps WC and +2,062.3 ps BC, hold +57.4 ps WC and +26.2 ps BC, earlier checks | `make pnr UNIT=krn_pnr_egress PNR_CORES=6` |
| Layout of `krn_ingress` | 46,101 cells, 46,047 routed nets, 0 DRC, setup +1,554.3 ps WC and +2,064.3 ps BC, hold +53.6 ps WC and +4.3 ps BC, every current check passed | `make pnr UNIT=krn_pnr_ingress` |
| Layout of `krn_admission` | 53,477 cells, 53,014 routed nets, 0 DRC, setup +1,345.6 ps WC and +2,102.5 ps BC, hold +53.0 ps WC and +21.1 ps BC, every current check passed | `make pnr UNIT=krn_pnr_admission` |
| Layout of `krn_csr` at its smaller size | 49,086 cells, 48,862 routed nets, 0 DRC, setup +1,288.4 ps WC and +1,973.0 ps BC, hold +60.8 ps WC and +25.9 ps BC, every current check passed | `make pnr UNIT=krn_pnr_csr_min` |
| Layout of `krn_read_engine` | 59,583 cells, 61,241 routed nets, 0 DRC, setup +1,339.6 ps WC and +2,095.5 ps BC, hold +49.2 ps WC and +19.7 ps BC, every current check passed | `make pnr UNIT=krn_pnr_read_engine` |
| Layout of `krn_csr_settings` | Not run | `make pnr UNIT=krn_pnr_csr_settings` |
| Netlist of `krn_tm`, reduced build, taken before the last changes of five units, the pop hold, the group clamp and the control-frame keep check, and the current `ID` value | 627,404 cells, every control output known after reset from X in Icarus and `ID` read back, `cases` on seed 1 passes in Verilator (18 frames matched, 0 pcap problems) | `make gate-synth SYNTH_HIERARCHICAL=1`, `make gate` |
| Deliberate one-line faults | 42 rows, 5 proved equivalent, 2 waived and the other 35 killed by their tests | `make mutants` |
