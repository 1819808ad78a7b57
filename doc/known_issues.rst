Known issues
============

Each line names a missing feature, a missed target, a failing test or a known
weakness, with its reason. A test named under Failing tests is still run by
``make test``. It is expected to fail until the issue is fixed, and a listed
test that passes fails the run so that the list stays current.

Features not built yet
----------------------

- ``krn_pfc_ctrl``, ``krn_pfc_watchdog``, ``krn_mc_repl`` and
  ``krn_cell_alloc`` (with 32 register-file macros) of the small build, and
  the parts ``krn_qm_pick`` with ``krn_qm_rd_arb``, ``krn_qm_xblock``,
  ``krn_qm_pool`` (with 4 register-file macros), ``krn_rel_unit`` and
  ``krn_rel_xbar`` and ``krn_csr_peaks`` of the reduced build, have a
  finished layout (``make pnr``, see the README and the Layout section of the
  timing document). The layouts of ``krn_sched``, of ``krn_ingress``,
  ``krn_egress``, ``krn_admission`` and ``krn_read_engine`` at the reduced
  sizes, and of the parts ``krn_csr_counters`` and ``krn_csr_settings``
  have their wrappers and synthesized cell counts and have not been run.
  Layouts run one at a time, and those below 13,000 cells took 2 to 13
  minutes each and ``krn_csr_peaks`` (15,284 cells) 27 minutes, so the
  remaining ones (17,000 to 61,000 cells) need several hours of machine
  time. The layouts of ``krn_rel_xbar`` and ``krn_pfc_ctrl`` predate the
  ingress share of the release units and the delayed PFC map, and
  ``krn_admission`` and ``krn_sched`` changed after their wrappers were
  synthesized.
  ``krn_tm`` is not laid out.
- ``krn_cell_buffer``, ``krn_qm`` and ``krn_csr`` are over 60,000 cells at
  the reduced sizes (97,240, 67,349 and 97,163 with their wrappers,
  ``make pnr-synth``) and are laid out in parts at these sizes. The logic of
  their own top modules (the write steering, read registers, data RAMs and
  link halves of the cell buffer, the egress pop pipeline of the queue
  manager, and the AXI4-Lite channels, global settings, interrupt and read
  path of the CSR block) is in the wrappers ``krn_pnr_cell_buffer_min``
  (16 rows per bank), ``krn_pnr_qm_min`` (128 descriptors per port, 12-bit
  stamps, a window of 2 frames) and ``krn_pnr_csr_min`` (one port). These
  synthesize to 20,156, 43,823 and 45,809 cells (``make pnr-synth``), and
  their layouts have not been run. The queue manager cannot be made smaller
  through the configuration, because its queue count is fixed in
  ``krn_pkg`` and fewer descriptors or stamp bits put the link RAM of each
  pool in flops, which takes more cells. The CSR block cannot either, because
  the settings, counter slots and watermarks of its port have sizes fixed in
  the packages. These three configurations are not builds of the block.
  Their sizes are ``KrnCfgLayoutCellBuffer``, ``KrnCfgLayoutQm`` and
  ``KrnCfgLayoutCsr`` in ``krn_pkg``, which the wrappers and the unit tests
  at these sizes share. ``make unit-alloc_min`` and ``make unit-qm_min`` run
  the unit benches of ``krn_cell_alloc`` with ``krn_cell_buffer`` and of
  ``krn_qm`` at the first two, on the register-file models, and ``make
  unit-csr_min`` runs the unit testbench of ``krn_csr`` at the third. All
  three pass on seeds 1, 2 and 3. At 64 cells the allocator bench does not
  measure the sustained release rate, because frames being written or read
  hold most of the cells and the release sources run dry (in 1,689 to 1,954
  of 4,000 cycles). Its full-rate check of the offers counts only the 22 to
  33 of 2,000 cycles in which every link half holds free rows. The failed
  checks of an earlier run of the CSR testbench at one port (65 on seed 1,
  among them counter slots 13, 49, 52 and 57 of port 0 and ``FREE_CELLS``)
  all came from the testbench, which drove and read ports 1 to 3 and drove a
  free-cell count wider than the input. None was a fault of the block. At
  one port the testbench leaves out the two cases that need a second port.

Failing tests
-------------

No test is listed as failing.

Missed targets
--------------

- The large build misses 320 MHz on one path after two attempts. ``make
  synth STREAMS=4 SYNTH_MEMORY_GB=18`` assembled the large top (8,888,692
  cells) with every unit and part meeting the clock alone, and the shaper
  charge from the stamp pick of ``krn_qm`` through ``pick_len`` into the
  bucket levels of ``krn_sched`` failed by 80.1 ps on 16 ports (its best
  figure). Two restructures that change no cycle (the wire overhead taken off
  the bucket level before the length arrives, and the length of each head
  chosen by the queue while the pick runs) left it at -90.5 ps in the second
  run (``make synth UNITS="krn_qm krn_admission krn_sched krn_pfc_ctrl"
  STREAMS=4``, 8,928,814 cells), because each unit is mapped alone and maps
  its side of the path for area. Registering the length and charging the
  bucket a cycle later would meet the clock, but it holds a shaper shut for
  two cycles after a pop, so a port with its shaper on could pop only every
  third cycle. The small build meets the clock on this path (+822.2 ps).
  ``krn_cell_buffer`` and ``krn_rel_xbar`` were timed before the ingress
  share of the release units.
- The area aim of ``krn_csr`` (at most half of its earlier cells) is missed
  after two attempts: 113,325 cells in the small build, 67% of 169,464
  (``make synth KRN_BUILD=small UNITS=krn_csr ASSEMBLE=0``), after the port
  settings moved into RAMs (120,427) and then the single merge of a
  port-setting write in the settings block. In the large build it maps to
  494,249 cells (``make synth``, 47.5 minutes, +1,759.2 ps alone), 67% of
  the 740,126 before the settings RAMs.

Weaknesses found by the unit tests and by reading
-------------------------------------------------

- ``top-large_uniform`` passes on seed 1 (worst port 99.99%, mean 100.00%
  of line rate over 100,000 cycles after 41,738 cycles of warm-up, ``make
  top-large_uniform``), and the ideal output-queued switch on the same frames
  reaches 100.00% on every port. Before the PFC round was added to the
  window, the same seed offered port 11 only 94.36% of its line rate in the
  window (the ideal switch's figure), and the block reached 94.25% there.
  Whether random destinations offer every port its line rate over a window
  depends on the draws, so the test can fail on another seed without a fault
  in the block. The ideal switch's figure is printed beside the block's for
  that reason, and the full mesh (``large_mesh``, ``large_mesh69``) offers
  every port its line rate by construction.
- The RAM wrapper under ``KRN_RAM_MACROS`` relies on two behaviours of the
  register files that their Liberty models do not state: old data when a word
  is read and written on the same edge, and read data held while the read
  enable is low. The simulation models in ``dv/macros`` assume both, so the
  mapped build of ``make unit-common`` cannot find a macro that differs.
  The settings and curve RAMs of ``krn_csr`` rely on neither: no read meets a
  write of its word, and every read is used in the cycle after it.
- A trial layout of one mapped RAM alone (``krn_ram_1r1w`` with Depth 2048
  and Width 11 as the top, ``VERILOG_TOP_PARAMS="Depth 2048 Width 11"``, four
  ``fakeregfile_128x64`` with four lanes) stopped in clock-tree synthesis with
  RSZ-0060 (maximum buffer count) after 215 hold buffers, with the worst hold
  slack at -34.5 ps on a macro ``wen_in``. The register files need 50 ps of
  hold on every input, and the ports of this trial arrive 20 ps after the
  clock. Inside a unit the inputs come from flops through the wrapper's
  decode, and the buffer limit grows with the unit. The layout of the
  ``krn_qm_pool`` part, whose descriptor and link RAMs are four register
  files fed from the wrapper's flops, first ended at -9.2 ps of hold at BC on
  a write data pin, although the hold repair after global routing had
  reached +0.017 ps. With a hold margin of 20 ps in the repair
  (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``) it ended at +7.7 ps.
- The register files' Liberty models give typical figures (218 ps clock to
  read data, 50 ps setup and hold) for every corner, so the WC and BC slack of
  a layout is not a corner figure at the macro pins.
- The layout of ``krn_cell_alloc`` was made while the reset was a false path
  in layout, so its recovery and removal are not timed. ``krn_pfc_watchdog``
  and ``krn_mc_repl`` have been laid out again with the reset timed.
- The reset input of a laid-out unit is timed against the port budget
  (20% of the period, at least 20 ps), not against the synchronizer flop of
  ``krn_tm`` and the wire from it, which only the stamp pick part of
  ``krn_qm`` lays out.
- A unit laid out through a ``syn/blocks/krn_pnr_*`` wrapper has its ports
  behind the wrapper's shift and capture flops, so its port paths are timed
  only to and from these flops, and the flops add to its cell count.
- The layouts of ``krn_pfc_ctrl``, ``krn_pfc_watchdog``, ``krn_mc_repl`` and
  ``krn_cell_alloc`` were made through wrappers that folded the captured
  outputs into one XOR, which cancels two outputs that are the same signal.
  Synthesis kept 32 of the 48 capture flops of ``krn_pfc_watchdog``
  (``drain`` and ``state.draining`` are one signal) and 72 of the 76 of
  ``krn_cell_alloc`` (the low bank bit of the address offered to each of the
  four ports), so these layouts do not time the paths into the others. This
  was found by counting the capture flops that ``make pnr-synth`` keeps. The
  wrappers now shift every captured bit out through ``krn_pnr_frame``.
  ``krn_pfc_watchdog`` and ``krn_mc_repl`` have been laid out again through
  it, and ``krn_pfc_ctrl`` and ``krn_cell_alloc`` have not.
- ``krn_csr_settings``, a part of ``krn_csr`` with no smaller part of its
  own, has 60,818 synthesized cells at the reduced sizes (``make pnr-synth
  UNIT=krn_pnr_csr_settings PNR_BUILD=reduced``), measured before the single
  merge of a port-setting write and not measured since, as were the 97,163
  cells of ``krn_pnr_csr``. A layout of
  60,000 cells takes 18 GB on this machine, so its layout may not fit beside
  other jobs.

- Of the large build, ``krn_qm``, ``krn_read_engine`` and ``krn_admission``
  are timed through their parts, and one model stands for every instance of a
  part. The nets between parts are timed before placement without buffers,
  so a net that one gate drives into many part pins shows as a slow stage,
  not as what the layout will reach. The parts of ``krn_read_engine`` and
  ``krn_admission`` are timed with the buffer-tree model of the RAM black
  boxes. The timing of the assembled read engine needs 5.47 GB, because the
  model of ``krn_read_xbar`` alone is 690 MB.
  Only port 0 of each per-port unit is timed, and its model stands for every
  port.
- ``make synth`` times a RAM black box with the load of one buffer and the
  delay of a buffer tree of fan-out four (63 ps a level) added to its setup
  time, in place of the summed pins of its tiles. The tree is an estimate
  from the BUFx4 figures of the slow corner with no wire, not a built tree.
- A commit stages the shadowed settings of every port in flops (738 bits per
  port), so that every port and the shared pool switch in one cycle. One
  staging register for all ports, with the ports switched one after another,
  would save about 2,200 flops in the small build and 11,000 in the large
  build, but the shared pool and the WRED enables would then be computed from
  mixed sets for up to 1,300 cycles (design review CS-10 to CS-12).
- A write of a port setting or of ``COMMIT``, and a read of a port setting,
  waits for the 256-cycle initialization of the settings RAMs after reset. A
  read of a port setting also waits while a commit reads the RAMs, up to 82
  cycles.
- The DSCP map and the station address are read once per frame, not in
  parallel, but stay in flops, because a RAM of them (192 and 48 bits per
  port) would be built from flops. In the reduced build the curve RAM of
  ``krn_csr`` (32 x 122 bits) is built from flops too.
- Lossless groups committed during the initialization are in XOFF until the
  free lists are filled, because the free shared pool is empty until then
  (two XOFF changes in ``top-csr_reset``). No XOFF reaches the peer, because
  the transmit ports are held until the initialization ends and a PFC frame
  takes the XOFF state when it starts.
- ``top-commit_split_frame``, ``top-commit_split_map`` and
  ``top-commit_split_lossless`` aim frames' first beats and admission
  decisions at the two sides of a commit (design review CS-13). Between them
  they change the map, the shared limit of one group, ``LOSSLESS``, the
  headroom of one group and two minimum reserves. The model leaves the bucket
  of a cell open when its write may fall on either side of the apply cycle,
  and checks ``SHARED_USE`` and ``HEADROOM_USE`` within the open cells. It
  does not widen its decisions or its XOFF states by those cells, so the tests
  keep every count that a decision or an XOFF state depends on far from the
  reserves and limits that a commit changes. A commit that moves a minimum
  reserve or a limit next to a group's use while frames straddle it is not
  tested, and the tests run at 50G in the small build only. The model's
  earliest decision of a frame whose CNP check reads past the first cell is 7
  cycles after the beat that carries the last byte of the check, which follows
  from the decision at the second cell, not from a stated cycle.
- The model keeps a band of the split of a lossless group's cells between
  the shared pool and headroom. A cell that its port may write in the cycle
  after the group's previous cell is checked against a free shared pool that
  does not yet count that cell, so the band lets the shared use after it reach
  the limit of a pool one cell larger. ``top-headroom_limit_grows`` meets such
  a cell on seeds 2 and 3, where the block reads ``SHARED_USE[0]`` 261 and
  ``HEADROOM_USE[0]`` 40 (seed 2) and 501 and 46 (seed 3) against the model's
  own 260 and 41 and 500 and 47, inside the band. The model finds these cells
  from the write times that hold while the allocator grants the port's writes.
  Cells that the writer has held back and then writes one a cycle are not
  marked, so the band can be too narrow behind a refused write. The
  ``DROP_PFC`` decision takes the band, but on seeds 1, 2 and 3 of
  ``top-headroom_limit_grows`` no frame met the full headroom while the band
  was open (the model was certain of every frame), so no run shows a frame
  decided inside the band. The headroom drop rule with ``HEADROOM`` of 0 and a
  group held in XOFF by a port cause is not tested.
- A ``HEADROOM`` that a commit lowers below the use of a group that stays
  lossless is given back to the shared pool at once, so for as long as those
  cells are held the pool can be overcommitted into ``GLOBAL_RESERVE`` by the
  difference (design review CS-26). The cells leave first because headroom is
  freed first. The shared pool keeps ``HEADROOM`` in force for a lossless
  group because its headroom use can pass ``HEADROOM`` by frames in flight,
  and counting those cells would move the pool in normal operation. No test
  lowers ``HEADROOM`` below its use or makes a group lossy with cells in
  headroom, and the pool carve of those cases was found by reading.
- ``top-reserve_lowered`` and ``top-reserve_pool_gap`` lower a reserve only
  while nothing of the group moves. A free that falls within a few cycles of
  a commit that lowers the group's reserve can be taken from another bucket
  in the model, which takes the reserve in force at its own free, than in the
  block, and no test aims at that. The free shared pool of the block sees a
  free above a lowered reserve 2 cycles later than a free of a shared cell,
  and the model does not tell the two apart. Its decisions near the end of
  the pool rest on the slack that it gives every count after a recent free.
- In ``top-reserve_lowered`` most frames near the shared limit are uncertain
  in the model, so its band for ``SHARED_USE[1]`` with the last frames held is
  thousands of cells wide on seeds 1 to 3. The test's exact check is the
  equality of ``SHARED_USE[1]`` and ``QUEUE_DEPTH[1]`` of port 1.
- The stamp pick of the queue manager orders stamps only within half the
  stamp range. Beyond it, each set of four candidates takes the member that
  beats its other members or else its lowest valid member, the pick takes the
  set pick that beats the other set picks or else the lowest valid candidate,
  and two stamps exactly half the range apart go in the later round-robin
  order. ``make unit-qm_stamp`` checks this rule on ``krn_qm_pick`` alone with
  6-bit and 8-bit stamps and passes on seeds 1, 2 and 3. The fallback within
  a set is read from the RTL, because no document gave it. No test drives
  stamps that far apart (2^23 cycles) through ``krn_qm``.
- Only the head of each egress port's read queue asks for its pool, so a pop
  waits behind that port's earlier pops to busy pools. The latency is bounded
  by NumPorts x ``window_frames`` + 3 cycles (259 in the large build, 67 in the
  small build, asserted by ``a_pop_latency_bounded``), but when pops are
  offered faster than the pools serve them the window fills, and the mean
  reaches the window size divided by the service rate (mean 22.5, maximum 37
  cycles at 0.95 pops per port per cycle in ``make unit-qm``, small build).
- ``make unit-qm`` runs the small build only, so the 15-to-1 incast in one
  cycle is measured as 3-to-1 there. A bench instance of the large build
  generates about 150 MB of C++ for the 256 crossing blocks and did not finish
  compiling in 50 minutes, so it is not part of the unit test.
- The allocator and release-path proofs are bounded (depth 20 and 13), and the
  release-crossbar progress proof is bounded at depth 16 (``make formal``).
  The crossing-block proof is unbounded but covers two queues and four
  descriptors. The release property ``a_freed_after_last_copy`` has no
  counterpart in simulation, and the allocator's ``a_halves_exclusive`` is
  matched only in part by ``a_one_owner``. With the restructured release
  queue the release proof takes 800 s on a loaded machine, so each proof is
  allowed 900 s.
- The crossing-block model checks the queue manager without pauses in 76,168
  states. With the start gate and return store enabled it was cut to 3 and 2
  descriptors; its safety search found no error, and its liveness check did
  not finish in 420 s, so freedom from deadlock with pauses is not shown.
- A queue can pass ``QUEUE_LIMIT`` by the cells that each sending ingress
  port has admitted and not yet counted, at most C + 5 cells in the large
  build and C + 2 in the small build for frames of C cells, and the overshoot
  adds up over the sending ports. ``top-queue_limit_two_senders`` holds a
  queue of the small build at its limit with two and three senders and
  measures at most 133, 146 and 139 cells past the limit on seeds 1, 2 and 3,
  against a summed bound of 159, 159 and 151 in the same rounds. The large
  build is not measured.
- Cells of an admitted frame that is discarded later (bad flag, oversize, a
  cut) count in ``QUEUE_DEPTH`` until 6 cycles after the discarding beat, or
  8 cycles after the beat that completes the last received cell if that is
  later, so they can raise ``QUEUE_PEAK`` and P and cut copies of other frames
  at the queue limit (design review QR-2). ``top-queue_limit_discard`` drives the case in the
  small build and checks the decisions, the peak and the return of the
  cells, but not P, because WRED is off there.
- The decision, count, charge and discard times of the interface
  specification are derived from the pipeline, which has the same stages in
  both builds. They were checked with a temporary probe on a copy of the tree
  in ``commit_split_frame`` (50G), ``queue_limit_two_senders`` and
  ``queue_limit_discard`` (25G) of the small build on seed 1. The large build
  was not probed, and its bounds that depend on one cell a cycle (the queue
  limit excess and the discard of a long frame) are derived only. In
  ``commit_split_frame`` 4 of 6,392 writes of admitted cells came one cycle
  after the derived cycle, which the charge times allow only while the
  allocator grants every write, and the probe did not show why.
- The XOFF latency tests (``pfc_latency`` and the XOFF-on-a-free-port check of
  ``incast_reverse_jumbo``) take the specification's 8 cycles from the
  decision to the PFC frame as ending at its first beat on ``tx_tdata``. The
  unit boundaries document and the 8-cycle check inside ``krn_tm`` end them at
  the frame's request, and the specification gives no time from the request to
  the first beat. If the request is meant, these bounds are tighter than the
  specification by that time. In ``pfc_latency`` on seeds 1, 2 and 3 every
  XOFF reached ``tx_tdata`` 5 cycles inside its bound. An XOFF raised by the
  first cell of a frame that waits for its second cell and is cut before it
  gets no bound, and neither test cuts frames.
- When a data frame holds a PFC frame back, the XOFF-on-a-free-port check
  counts the bound of the XOFF from the end of that data frame. The
  specification gives no time from the end of a data frame to the PFC frame
  that follows it, so this part of the check is the testbench's own allowance.
- The queue depth no longer depends on the allocator, but a discarded frame is
  still taken off at its close in the writer, which follows the buffer writes.
  With writes refused, the cells of a bad frame stay in the depth longer than
  8 cycles after its last beat. No test has 16 ports writing with refusals
  while a queue sits at its limit.
- Frames whose fault shows after their first cell (bad flag, oversize, a cut
  by a new start of frame) were already admitted and are counted in ``ADMIT``
  as well as in their discard counter.
- IPv6 extension headers are not parsed, so a CNP behind one is not detected.
- Between a frame's admission and its first charged cell, a port's next frames
  do not see it against their group's limits, so a group can pass its limit by
  a few short frames.
- The pool order of admission rotates by one port every cycle whether or not
  that port asks, so with three of four ports competing the port after the
  idle one is first half of the time (``top-pool_rotation`` measures shares
  within 0.039 of equal with all four ports competing).
- A shaper with a burst smaller than one frame loses tokens in the cycles its
  queue waits, so its rate falls (0.19% below the setting at 10G with 1,000 B
  frames and no burst, ``make unit-sched`` by hand). Clearing ``PFC_CTRL``
  bit 1 lets an XOFF frame that is already requested go out before the XON
  frame.
- The shaper charge runs in one cycle from the stamp pick of ``krn_qm``
  through the chosen head's length into the bucket levels of ``krn_sched``.
  It is the worst path of the assembled small top (+822.2 ps) and has not
  been timed at full size, where the pick chooses among 16 ports.
- When the release path is congested, a port waits between frames until its
  release queue has room for the next frame, which costs throughput. Each
  such wait is counted in ``UNDERRUN`` together with the gaps inside frames,
  so the counter does not tell the two apart. ``top-release_congest`` aims
  the held and the discarded cells of two ingress ports at each of two bank
  pairs and counts 16 or 17 waits on seeds 1, 2 and 3 in a phase that sends
  no frame. It requires only one wait per pair, far below the 16 that even
  sharing gives, because the specification does not say how the release
  units share their cycles or how fast a drain reads, and it gives no bound
  on the wait itself. The test checks where the cells go from the receive
  beats only. A drain that waits for release room can also end later than the
  latest end that the specification gives for a drain, which leaves such
  waits out.
- An ingress port keeps the address of every cell it has written, 256 at
  most, until its frame closes or, for a discarded frame, until the cell's
  discard release is issued. While this record is full the port writes no
  cell, and once its receive FIFO is full a frame is discarded and counted in
  ``DISC_ALLOC`` however many cells are free, lossless or not. A frame cut
  this way never reaches its bad last beat, so it is not counted in
  ``DISC_BAD``. The interface specification bounds this under Discards for a
  full record: no frame is lost while the discarded frames of at most three
  small-build ports, or of one large-build port at three beats in four cycles
  or fewer, are active at once. Outside the bound a loss needs the oldest
  discard of a port to be taken less often than the port writes, which takes
  the discards of all four small-build ports waiting at one bank beside
  egress releases (one turn in 5 cycles against a write every 4), or in the
  large build those of two ports at one bank (3 turns in 8 cycles) against a
  port that writes more than 3 cells in 8 cycles, or one port at one beat a
  cycle. The discards of all ports together cannot fall behind for long,
  because a bank takes at most two discarded writes in three cycles, so the
  allocator has no need to steer writes away from a bank with waiting
  discards. The loss is a burst after long discarded frames close together.
  No test reaches it. ``top-release_record_lossless`` (three ports, the
  bound) and ``top-release_record_lossless_all`` (four ports) pass on seed 1
  with every record at most 143 cells, at most 2 and 3 ports' discards
  waiting at one bank, no ``DISC_ALLOC`` and every good lossless frame sent,
  so the first does not reach the internal worst case of its bound. The large
  build is not tested here, because its top-level tests are not run for this
  item. Before discards were given three of every four cycles of a bank,
  ``top-release_congest_one_pair`` (seed 1) filled the records of ports 1 and
  2 and lost the fifth bad frame of each to ``DISC_ALLOC``, after the writer
  had waited 69 and 63 cycles for room.
- A port can also lose a frame to ``DISC_ALLOC`` while cells are free
  because it is offered only one bank pair per cycle. If the free rows lie in
  few pairs, a port waits for their turns, one in every ``NumPorts`` cycles
  per pair. In the large build, with free rows left in one pair only, a port
  writes one cell in 16 cycles and its receive FIFO of 32 cells overflows at
  line rate. Filling the other 15 pairs needs cells held in phase with one
  pair per port, which no test builds. This was found by reading the
  allocator.
- The timing and layout figures of ``krn_rel_xbar`` and ``krn_cell_buffer``
  (``make synth``, ``make pnr UNIT=krn_pnr_rel_xbar PNR_BUILD=reduced``) were
  taken before ingress discards were given three of every four cycles of a
  bank. Each bank arbiter now picks an ingress and an egress winner side by
  side and selects one of them, and neither run has been repeated since.
- A priority is stuck for the watchdog only while a frame waits in its queue
  or return store, not while one waits in the in-flight window.
- A drained frame still passes through the port's read engine, one cell per
  cycle, and no other frame starts before its last cell has been read. A drain
  can therefore take line time when it outlasts the tail of the frame read
  before it and the cells it needs are slow to arrive. In ``top-wd_storm`` the
  backlogged priority 0 keeps 99.91% of the line while priority 3 drains
  (99.96% alone, bound 98.96%).
- The cells of a sent frame read just before a drained frame are released up
  to 67 beats (small build) or 19 beats (large build) before they are on the
  wire. While a drained frame may wait at the port, the model takes the cells
  of the frame on the wire that lie within that reach of the wire as freed or
  not, so the group of that frame is in either XOFF state only while those
  cells reach one of its thresholds. Because the latest end of a drain grows
  with every cycle in which the port sends, a port that sends without a break
  keeps this band open for its whole busy time. The model does not know which
  sent frame precedes a drained frame, so it widens the band for every frame
  sent in that time. In ``top-wd_drain_lossless`` two lossless groups cross
  their thresholds 27 times each beside the drain, and the model accepts 0 or
  1 of these PFC transitions per group only inside a band (seeds 1, 2 and 3).
  An XON that ignores the hysteresis of 8 cells (row 40 of
  ``dv/mutants.tsv``) fails the test on seeds 1, 2 and 3, first in the 30,000
  cycles before the drain, in which priority 3 is empty and no cell counts as
  read ahead. Beside the drain alone (``+QUIET=0``, with the stop after 20
  errors lifted on the copy so that every error is counted), the same fault
  is rejected at 19 or 20 XONs per seed, but the band still accepts 10 to 15
  of its PFC transitions, most of them while cells are read ahead. An XON
  that comes early by fewer cells than are read ahead can therefore pass
  beside a drain.
- The latest end of a drain in the specification is the allowance that the
  model uses (one cycle per beat and 16 cycles per frame, plus the
  port's sending time), not a bound derived from the read engine. It is
  checked only through the XOFF states that the model leaves open until then
  in the watchdog tests, not by timing each drain.
- Allocation refusals reach 30% when about one cell per link half is free
  (large build, ``make unit-alloc``), against 0.3% at about 13.
- The counter block holds a pending count per counter in flops and folds one
  into the counter RAM each cycle, so a counter read takes 6 cycles and waits
  for the first 160 cycles after reset. Counter reads see the events up to
  the sixth cycle before ``rvalid``.
- ``krn_csr`` of the small build maps to 113,325 cells and 15,909.3 um2
  (``make synth KRN_BUILD=small UNITS=krn_csr ASSEMBLE=0 JOBS=2``), plus
  1,595.3 um2 of register files for its settings and curve RAMs, against
  169,464 cells and 22,775.0 um2 before the settings moved into RAMs. The aim
  was at most half (84,732 cells), which is missed at 67%. In the first
  attempt (120,423 cells) the pending counts,
  the counter banks, the watermarks and the status read, which this change left
  as they were, held about 64,400 cells of the earlier netlist (split by flop
  input cones), so half would have left about 20,300 cells for the settings
  kept in flops (2,001 bits per port), the staging registers and the commit
  engine. The settings part came to about 56,000 cells by difference. The
  pending counts take many events in one cycle, so they cannot move into a RAM
  without a change to the counter block.
- The path from a settings RAM's read data through the byte merge and the
  clamps of a port-setting write into the settings in force of every port is
  timed in the small build only, where it is not among the worst paths of
  ``krn_csr`` (worst +2,008.9 ps). In the large build it drives 16 ports.
- Half of the earlier ``krn_csr`` is not reachable while the settings in force
  stay in flops for the units, the commit stays a single apply cycle and the
  pending counts and watermarks stay in flops. These hold 18,192 flops in the
  small build (2,001 bits of settings in force and 738 bits of commit staging
  per port, 1,369 bits of pending counts per port and 1,760 bits of
  watermarks), each with a load or compare path of its own. The only settings
  read once per frame, the DSCP map and the station address, would form RAMs
  of at most 768 bits, which ``make synth`` builds from flops, and moving
  them would change the ingress and PFC interfaces. The single merge of a
  port-setting write in the settings block, whose word the plain settings in
  force load instead of merging the written bytes field by field in every
  port, together with one read value register instead of three, took the
  small ``krn_csr`` from 120,427 to 113,325 cells.
- ``krn_pfc_ctrl`` registers the group map and ``LOSSLESS`` for ``krn_pfc_tx``
  (28 flops per port), so that a commit reaches the PFC frames in step with
  the XOFF state. Its layout and synthesis figures in the timing document
  were made before this change, and it has not been synthesized or laid out
  since.
- ``top-lossless_toggle_free`` reads ``SHARED_USE``, ``HEADROOM_USE`` and
  ``PFC_STATE`` after the frames of each held queue have left, not after each
  frame, and it does not reach an XON that comes earlier because of the order
  of frees. ``top-lossless_toggle_xoff`` checks the read time of
  ``PFC_STATE`` (a + 2) for its XOFF bits only.

Mutants
-------

Of the 38 deliberate faults in ``dv/mutants.tsv``, rows 7, 13, 23, 28 and 33
are proved equivalent by eqy on the small build only
(``scripts/prove_mutants.sh``, run by ``make mutants``). Rows 2 and 9 left the
table because their lines are gone, rows 31 to 38 were drawn afterwards,
row 39 was written by hand for the PFC round of the line-rate tests, and row
40 was written by hand for the XON hysteresis beside a watchdog drain.
Two rows are waived. Row 30's fault only shows when the replicator holds a
frame end back while the next frame closes. With lossy frames now dropped for
descriptors, that needs lossless frames waiting for descriptors or a multicast
frame with more copies than cycles per frame, which only the large build
reaches. Row 30 was run against ``top-mc_xoff``, ``top-mc_two_prios``,
``top-mc_lossless_flood``, ``top-mc_bad_discard``, ``top-desc_drop``,
``top-desc_exhaust`` and ``top-uniform`` by hand and survived every one. Row
31 survived ``top-errors``; by reading, the wait flag that it leaves set is
read only while a decision is pending, and the next first cell sets it again,
so it is taken as equivalent, but the claim is not proved. An eqy run on the parser
(sat strategy, induction depth 5) ends with equivalence unknown in 330 s,
because a decision can stay pending for any number of cycles, which the
induction cannot bound. The other rows were killed by their
tests when last run.

Verification gaps
-----------------

- The netlist of ``krn_tm`` runs one traffic test, ``cases`` on seed 1, and
  only in the reduced build (2 ports, 4 banks), without delays. The
  Verilator run takes plain flops in place of the ASAP7 flop models, and its
  build needs 11.9 GB. It was run on the netlist that keeps the hierarchy
  (``make gate-synth SYNTH_HIERARCHICAL=1``), not on the flattened netlist of
  the default target.
- The counterexamples of both models are replayed as directed tests
  (``top-return_reserve_order``, ``top-return_stale_copy`` and
  ``top-pfc_xon_during_refresh``), with the pause timing swept over 40 runs
  each. Whether a run reached the exact state of a counterexample is seen only
  through the ``RETURNED`` counter and the time between an XON and the due
  refresh, not inside the block.
- Cover points inside generate loops (every wire length on every port, every
  queue, every group) are counted over all their instances together, so a
  length seen on one port counts for every port.
- The coverage figures are Verilator's line and branch points of the unit
  builds and the small top-level build. The large top-level build carries no
  coverage, so lines reached only by the large configuration are not measured.
- The model checks each WRED decision against the band of depths that the
  stated count times allow, with the decision anywhere from 8 cycles after the
  end of the frame's first cell to 7 cycles after the end of its second cell. It counts a release from
  4 cycles before to 5 cycles after the cell's last byte on ``tx_tdata``,
  which holds while the release path does not wait and no drained frame makes
  the read run ahead. The specification gives no bound for that wait.
- At a queue limit the model counts a copy that it leaves uncertain as
  admitted in the depth of later checks of the same queue, because a cut copy
  means the depth had already met the limit. This holds only while the depth
  cannot fall, so the model uses it only for a paused queue with no release
  or discard seen from 64 cycles before the copy's earliest decision. It
  assumes that a copy popped before the pause reaches ``tx_tdata`` within
  those 64 cycles, which the specification does not bound.
- At a queue limit the model counts every received cell of a copy that it
  left uncertain and did not charge in the upper end of the depth of later
  checks, until the copy is sent or found cut, and it finds a copy cut only
  when a later copy of the same queue starts before it. At a queue that is
  held at its limit while it sends, the doubt therefore carries from copy to
  copy. In ``top-mc_queue_limit`` the model is certain of 11 of the 150 copies
  to port 2, so the test checks the block's decisions there only loosely. The
  WRED band still takes the depth of charged copies only, so a WRED decision
  can be called certain while a copy that the model left uncertain and did
  not charge is in the block's depth. No test with WRED sets a queue limit.
- ``top-disc_alloc`` checks the accounting and the return of every cell, not
  each counter against the model, because the model cannot tell which frame
  runs out of cells. ``top-large_underrun`` cannot aim releases at colliding
  banks from the ports and relies on the rate of short frames.
- The pass bounds of ``top-dcqcn`` and ``top-large_dcqcn`` (each sender within
  50% to 150% of its fair share, the depth between the thresholds in at least
  60% of samples) come from a fluid model outside the project.
- The model names the frames that a full replication queue drops only in
  ``top-mc_repl_fill``, and there only at a ``REPL_FULL`` of 0, which an
  empty replicator meets, and above the copies that 16 waiting frames can
  hold, which no backlog meets. The model follows the times at which copies
  wait for replication only for the XOFF cause, not for this limit, and those
  times hold only while the allocator grants every write. At a ``REPL_FULL``
  of 1 the test therefore checks that each frame leaves on all its ports or
  on none and that ``DROP_REPL`` and ``ADMIT`` rise by the frames lost and
  kept, not which frames those are. The other tests run the model without
  the replication limit, so a replication drop there shows as a missing
  frame.
- In the small build the copies of a port pass ``REPL_XOFF`` only for a few
  cycles per frame, because the replication queue enqueues one copy per cycle
  and a frame takes at least 4 cycles to arrive, unless the descriptor pool
  is empty, which raises the descriptor cause as well. Within the entry times
  of the specification the model therefore never holds the replication cause
  for certain, and ``top-repl_xoff`` checks that every XOFF and XON of the
  block falls inside the model's band and that XON is sent again after each
  frame, not that a given frame raises an XOFF. A block without this cause
  fails the test only because it sends no XOFF at all.
- The latest entry of a frame into the replication queue (6 cycles after its
  last beat) is an allowance, not a figure derived from the units, which give
  no cycle counts for the receive cell FIFO, the write and the frame close.
  The earliest entry and the other times of the port-wide causes are derived
  from the stated pipeline. Because the PFC content check accepts a state
  that the model held within the last 64 cycles, it also passes a block that
  follows these times up to about 64 cycles late. No test reaches either
  cause with the allocator refusing writes or with the descriptor pool empty.
- The check that every PFC frame follows an XOFF change, a refresh or a
  commit of the model, and that every settled XOFF state is shown by the last
  PFC frame, runs in ``desc_xoff``, ``repl_xoff`` and the line-rate tests
  (``uniform``, ``mesh``, ``mesh69`` and their large versions). In the
  line-rate tests the XOFF and XON that it checks inside the measurement
  window come from the PFC round of the test plan, which commits a static
  limit of one cell and then the dynamic limit again, with one cell of group 0
  of every port held behind a paused priority. The traffic alone still sends
  no XOFF in the window, so an XOFF at a dynamic limit under line-rate traffic
  is reached only in the warm-up of ``uniform``. The round sets the XON while
  group 0 has no cell being charged or freed, because the model's band
  accepts either state while any cell of the group is charged or freed and
  not yet counted by admission, and at line rate the group of a busy sender
  is seldom free of such cells, so the model can seldom decide when an XON
  that the traffic causes is due. The checks time a PFC frame from the port with
  an allowance of 32 cycles after the state has settled, not with the 8
  cycles of the specification, which only the request check inside
  ``krn_tm`` measures. With the XOFF of ``krn_pfc_tx`` masked once a frame
  that clears every priority has followed one with XOFF (row 39 of
  ``dv/mutants.tsv``), ``top-uniform`` fails in the round on the request
  check, on the contents of the PFC frames and on the settled-state check.
  Before the round it passed with the same figures. Of the large versions,
  only ``large_uniform`` has its figures with the round. On the small build
  the round moved the worst port of ``mesh`` by -0.14 to +0.07 points against
  the ideal switch without the round (seeds 1 to 3), and the short window of
  ``large_mesh`` had its worst port at 99.46% before the round, so little
  margin is left there.
- The band of the XOFF state takes the charge times of the interface
  specification (cell k of a frame charged by the later of R + 6 and
  t + 4 + k), which hold only while the allocator grants the writes. The
  specification does not bound the buffer's release path, so the model
  allows 32 cycles from a cell's last byte on ``tx_tdata`` to its free, and
  it counts no free before that byte, which holds only at 25G and
  faster in the small build and at 50G and faster in the large build. The
  split between a group's minimum reserve and the shared pool is taken as
  exact, and no test near the end of the pool sets a minimum reserve. The
  model looks at the pending charges of the other ports once a cycle, at the
  first charge or free of the cycle, so a later change in the same cycle
  reaches them at the next one.
- The unit boundaries document still says that the queue depth is charged
  per written cell from 3 cycles after the write, while the interface
  specification charges it on the receive side.
- Near the end of the pool the band is wide. In ``top-xon_pool_edge`` on
  seeds 1, 2 and 3 the model allows a range of up to 8, 10 and 11 cells for a
  group's headroom use, while the block's headroom use is at most 2, 1 and 2
  cells from the model's. Either XOFF state is accepted for a group for as
  long as that range includes zero.
- The ideal output-queued switch of the uniform and mesh tests sends every frame of
  a port in arrival order with no scheduler, takes a PFC request with no
  latency, and applies the XON check to the use of the same cycle.
- The top-level tests run one fixed seed in CI.
