Known issues
============

Each line names a missing feature, a missed target, a failing test or a known
weakness, with its reason. A test named under Failing tests is still run by
``make test``. It is expected to fail until the issue is fixed, and a listed
test that passes fails the run so that the list stays current. The figures
behind an entry are in the test plan at the test it concerns, or in the
document named beside it.

Features not built yet
----------------------

- The layouts of ``krn_sched``, ``krn_ingress``, ``krn_egress``,
  ``krn_admission``, ``krn_read_engine``, ``krn_csr_counters`` and
  ``krn_csr_settings`` at the reduced sizes have not been run, and ``krn_tm``
  is not laid out. These layouts of 17,000 to 61,000 cells run one at a time
  and need several hours of machine time (README, Place and route).
- The logic of the top modules of ``krn_cell_buffer``, ``krn_qm`` and
  ``krn_csr`` has no layout. The units are too large to lay out whole at the
  reduced sizes, and the wrappers that take this logic at smaller sizes
  (``krn_pnr_cell_buffer_min``, ``krn_pnr_qm_min``, ``krn_pnr_csr_min``) have
  not been run.
- The layout of ``krn_rel_xbar`` predates the ingress share of the release
  units, and ``krn_admission`` and ``krn_sched`` changed after their wrappers
  were synthesized, because those runs have not been repeated.
- The small-build synthesis and the layout of ``krn_pfc_ctrl`` predate the
  registers that pass the group map and ``LOSSLESS`` to ``krn_pfc_tx`` (28
  flops per port), because only the large build has been mapped since.

Failing tests
-------------

No test is listed as failing.

Missed targets
--------------

- The area aim of ``krn_csr`` (at most half of its earlier cells) is missed
  at 67% in both builds after two attempts (``make synth``, Timing, Results and
  Large build).
  The settings in force, the commit staging, the pending counts and the
  watermarks stay in flops (18,192 in the small build), because the units
  read the settings in parallel, a commit applies in one cycle and a counter
  can take many events in one cycle.

Weaknesses found by the unit tests and by reading
-------------------------------------------------

- ``top-large_uniform`` can fail on a seed whose random destinations do not
  offer every port its line rate over the window, without a fault in the
  block. The ideal switch's figure is printed beside the block's for that
  reason, and the full-mesh tests offer the line rate by construction.
- The RAM wrapper under ``KRN_RAM_MACROS`` relies on old data for a read that
  meets a write of its word and on read data held while the read enable is
  low, which the register files' Liberty models do not state (Timing, RAM
  macros). The models in ``dv/macros`` assume both, so no test can find a
  macro that differs, while the settings and curve RAMs of ``krn_csr`` rely on
  neither.
- A layout of one mapped RAM alone (2048 x 11, four ``fakeregfile_128x64``)
  stops in clock-tree synthesis at the buffer limit (RSZ-0060) after 215 hold
  buffers, with -34.5 ps of hold on a macro ``wen_in``. The register files
  need 50 ps of hold and its ports arrive 20 ps after the clock, while inside
  a unit the inputs come from flops and close with the 20 ps hold margin
  (Timing, Layout).
- The WC and BC slack of a layout is not a corner figure at the register-file
  pins, because their Liberty models give typical figures for every corner.
- The recovery and removal of ``krn_cell_alloc`` are not timed, because its
  layout was made while the reset was a false path in layout.
- The reset input of a laid-out unit is timed against the port budget, not
  against the synchronizer flop of ``krn_tm`` and the wire from it, because
  only the stamp pick part of ``krn_qm`` lays out the synchronizer.
- A unit laid out through a wrapper has its port paths timed only to and from
  the wrapper's flops, which also add to its cells (README, Place and route),
  because its ports have more bits than the die has pin sites.
- The layouts of ``krn_pfc_ctrl`` and ``krn_cell_alloc`` do not time the paths
  into outputs that are the same signal as another output (4 of 76 in
  ``krn_cell_alloc``), because their wrappers folded the outputs into one XOR
  and they have not been laid out again through ``krn_pnr_frame``.
- The synthesized cells of ``krn_pnr_csr_settings`` (60,818, ``make
  pnr-synth``) and ``krn_pnr_csr`` predate the single merge of a port-setting write, and a
  layout of 60,000 cells takes 18 GB, so it may not fit beside other jobs.
- In the large build one timing model stands for every instance of a part or
  per-port unit, and the nets between parts are timed before placement
  without buffers (Timing, Units timed through their parts). A net that one
  gate drives into many part pins therefore shows as a slow stage, not as the
  layout will have it.
- ``make synth`` times each RAM black box with an estimated buffer tree at its
  inputs (Timing, RAM macros), so the slack at the RAM pins is an estimate
  until layout.
- A commit stages the shadowed settings of every port in flops, about 2,200
  flops more in the small build and 11,000 in the large build than one staging
  register, because switching the ports one after another would mix the sets
  for up to 1,300 cycles (Design review, CS-10 to CS-12).
- Port-setting accesses and ``COMMIT`` wait for the 256-cycle initialization
  of the settings RAMs, and a port-setting read waits up to 82 cycles during a
  commit, because each port's settings are kept in one RAM (Interface
  specification, Register access).
- The DSCP map and the station address stay in flops, and so does the curve
  RAM of ``krn_csr`` in the reduced build, because RAMs of 4,096 bits or less
  are built from flops. Moving the DSCP map and the address would also change
  the ingress and PFC interfaces.
- A lossless group committed during the initialization is in XOFF until the
  free lists are filled, because the free shared pool is empty until then.
  No XOFF reaches the peer, because the transmit ports are held until the
  initialization ends.
- No test moves a minimum reserve or a limit next to a group's use while frames
  straddle the commit, because the model of the ``commit_split`` tests does
  not widen its decisions or XOFF states by the cells it leaves open. These
  tests run at 50G in the small build only.
- The model's earliest decision of a frame whose CNP check reads past the first
  cell (7 cycles after the beat that carries the last byte of the check)
  follows from the decision at the second cell, because the specification
  states no such cycle.
- The model's band for the split of a lossless group's cells between the
  shared pool and headroom does not mark cells that the writer held back and
  then writes one a cycle, so it can be too narrow behind a refused write. No
  run has decided a frame's ``DROP_PFC`` inside that band.
- The headroom drop rule with a ``HEADROOM`` of 0 and a group held in XOFF by a
  port cause is not tested.
- A ``HEADROOM`` that a commit lowers below a lossless group's use is given
  back to the shared pool at once, so the pool can be overcommitted into
  ``GLOBAL_RESERVE`` while those cells are held (Design review, CS-26), and
  frames in flight, lossless ones included, can find no cell. In
  ``top-headroom_pool_gap`` 2 or 3 lossless frames of 9,216 B are lost in
  ``DISC_ALLOC``. The interface specification bounds the case with the steps
  of Lowering a reserve at run time, which ``top-headroom_lower_steps`` follows
  without loss. The block does not hold the cells out itself, because counting
  every headroom cell above ``HEADROOM`` would also move the pool in normal
  operation, where the last frame admitted to headroom can pass it. ``top-headroom_lowered``
  checks the drops and buckets of a lowered headroom but not the pool, and a
  group made lossy with cells in headroom is not tested.
- A ``MIN_RESERVE`` or ``HEADROOM`` that a commit raises while the shared pool
  is full is backed only by the free cells, which ``GLOBAL_RESERVE`` and the
  unused reserves and headroom of other groups already claim. Until shared
  cells are freed, a group below its raised reserve, or a lossless group that
  fills its raised headroom, can take those cells, and frames in flight can then
  find none. This was found by reading and is not tested, and the
  specification gives no steps for a raise.
- The model can take a free that falls within a few cycles of a commit that
  lowers its group's reserve from another bucket than the block, and it does
  not see that the block's free shared pool takes a free above a lowered
  reserve 2 cycles later than a shared free. The tests lower a reserve only
  while nothing of the group moves, so neither case is aimed at.
- In ``top-reserve_lowered`` the model's band for ``SHARED_USE[1]`` is
  thousands of cells wide, because most frames near the shared limit are
  uncertain, so the exact check is ``SHARED_USE[1]`` against ``QUEUE_DEPTH[1]``.
- The stamp pick orders stamps only within half the stamp range (Timing,
  Results), and its fallback within a set of four is taken from the RTL,
  because no document states it. No test drives stamps 2^23 cycles apart
  through ``krn_qm``.
- A pop waits behind its port's earlier pops to busy pools, because only the
  head of each egress read queue asks for its pool (Unit boundaries). When pops
  come faster than the pools serve them, the latency reaches a mean of 22.5
  and at most 37 cycles (0.95 pops per port per cycle, ``make unit-qm``).
- ``make unit-qm`` measures the 15-to-1 incast in one cycle as 3-to-1, because
  a bench of the large build (about 150 MB of C++) did not compile within 50
  minutes.
- The allocator, release and release-progress proofs are bounded (depths 20,
  13 and 20), and the crossing-block proof covers two queues and four
  descriptors (test plan, Formal proofs). ``a_freed_after_last_copy`` has no
  counterpart in simulation, and ``a_halves_exclusive`` is matched only in part
  by ``a_one_owner``.
- Freedom from deadlock with pauses is shown only at 4 and 2 descriptors, one
  queue and two window slots, and only where every pool read is granted and
  every frame has its cells once arrivals and pauses stop, because a larger
  crossing-block model does not finish within the limit of ``make model``
  (Protocol models, Crossing-block pipeline).
- A queue can pass ``QUEUE_LIMIT`` by the cells that each sending port has
  admitted and not yet counted (Interface specification, Decision and count
  times). The overshoot is measured in the small build only.
- Cells of an admitted frame that is discarded later count in ``QUEUE_DEPTH``
  until the discard, so they can raise ``QUEUE_PEAK`` and P and cut copies of
  other frames at the queue limit (Design review, QR-2). ``top-queue_limit_discard``
  does not check P, because WRED is off there.
- The decision, count, charge and discard times of the specification were
  probed in three small-build tests only, and 4 of 6,392 writes in
  ``top-commit_split_frame`` came a cycle after the derived cycle for a reason
  the probe did not show (test plan, Commit tests). The large-build bounds
  that depend on one cell a cycle are derived only.
- ``top-pfc_latency`` and ``top-incast_reverse_jumbo`` end the specification's
  8 cycles at the PFC frame's first beat, which is stricter than the
  specification's request, because the specification gives no time from the
  request to the first beat. An XOFF raised by the first cell of a frame that
  is cut before its second cell gets no bound.
- When a data frame holds a PFC frame back, the XOFF check of
  ``top-incast_reverse_jumbo`` counts from the end of that data frame, which is
  the testbench's own allowance, because the specification gives no time for
  it.
- With writes refused, the cells of a discarded frame stay in the queue depth
  longer than 8 cycles after its last beat, because the writer takes the frame
  off at its close, which follows the buffer writes. No test has 16 ports
  writing with refusals while a queue sits at its limit.
- A frame whose fault shows after its first cell (bad flag, oversize, a cut) is
  counted in ``ADMIT`` as well as in its discard counter, because it was
  admitted at its first cell.
- A CNP behind an IPv6 extension header is not detected, because the parser
  does not follow extension headers.
- A group can pass its limit by a few short frames, because a port's next
  frames do not see a frame between its admission and its first charged cell.
- The pool order of admission advances every cycle whether or not the first
  port asks, so with three of four ports asking the port after the idle one is
  first half of the time.
- A shaper with a burst smaller than one frame loses the tokens of the cycles
  its queue waits, so its rate falls below the setting (0.19% at 10G with
  1,000 B frames and no burst, ``make unit-sched`` run by hand).
- Clearing ``PFC_CTRL`` bit 1 lets an XOFF frame that is already requested go
  out before the XON frame, because a requested frame is not withdrawn.
- ``top-port_shaper_line`` cannot show a port shaper that pops only every
  third cycle, because a 60 B frame takes 8.6 cycles at 25G. Only
  ``top-large_port_shaper_line`` at 100G can, and it runs in the large build.
- When the release path is congested, a port waits between frames, which costs
  throughput, and ``UNDERRUN`` counts these waits together with the gaps
  inside frames. A drain that waits for release room can end later than the
  latest end of a drain in the specification, which leaves such waits out.
- A frame, lossless or not, can be lost to ``DISC_ALLOC`` while cells are free
  once an ingress port's record of written cells (256) fills behind its
  discards, outside the bound of Discards for a full record in the interface
  specification (the discards of all four small-build ports at one bank, or of
  two large-build ports, close together after long frames), because each
  bank's release unit gives discards only three of every four cycles. No test
  reaches it (test plan, ``release_record_lossless``).
- A large-build port can lose a frame to ``DISC_ALLOC`` while cells are free
  when the free rows lie in one bank pair only, because a port is offered one
  pair per cycle and then writes one cell in 16 cycles, which overflows its
  receive FIFO at line rate. This was found by reading the allocator, and no
  test builds that state.
- A priority counts as stuck for the watchdog only while a frame waits in its
  queue or return store, not in the in-flight window, because the watchdog
  watches the queues and the start gate (Interface specification, PFC
  watchdog).
- A drain takes line time from the port's other priorities when it outlasts
  the tail of the frame read before it, because no other frame starts before
  the drained frame's last cell is read.
- Beside a drain the model accepts either XOFF state while cells read ahead of
  the wire (Interface specification, Streams) could reach a threshold, and a
  busy port keeps this band open. An XON that comes early by fewer cells than
  are read ahead can therefore pass ``top-wd_drain_lossless``.
- The latest end of a drain in the specification is the model's allowance,
  not a bound derived from the read engine, and it is checked only through
  the XOFF states of the watchdog tests, not by timing each drain.
- Allocation refusals reach 30% when about one cell per link half is free
  (large build, ``make unit-alloc``, against 0.3% at about 13), because each
  port is offered only two banks a cycle (Design review, DR-5).
- A counter read waits for the first 160 cycles after reset and sees events
  only up to the sixth cycle before ``rvalid``, because the pending counts are
  folded into the counter RAM one a cycle (Interface specification, Port
  status).
- The path of a port-setting write from the settings RAM through the merge
  and clamps into the settings in force of every port is timed in the small
  build only, where it is not among the worst paths, while in the large build
  it drives 16 ports.
- ``top-lossless_toggle_free`` reads the counts and ``PFC_STATE`` after each
  held queue has left, not after each frame, so it does not reach an XON that
  comes earlier because of the order of frees. ``top-lossless_toggle_xoff``
  checks the read time of ``PFC_STATE`` (a + 2) for its XOFF bits only.

Mutants
-------

Every row of ``dv/mutants.tsv`` that is not listed here was killed by its
tests when last run.

- Rows 7, 13, 23, 28 and 33 are proved equivalent by eqy on the small build
  only (``scripts/prove_mutants.sh``, run by ``make mutants``), because the
  wrappers of the proofs take the small configuration.
- Rows 2 and 9 are missing because their lines are gone. Rows 31 to 38 were
  drawn later, and rows 39 and 40 were written by hand for the PFC round of the
  line-rate tests and for the XON hysteresis beside a drain.
- Row 30 is waived, because its fault shows only when the replicator holds a
  frame end back while the next frame closes, which only the large build
  reaches. It survived ``top-mc_xoff``, ``top-mc_two_prios``,
  ``top-mc_lossless_flood``, ``top-mc_bad_discard``, ``top-desc_drop``,
  ``top-desc_exhaust`` and ``top-uniform``, run by hand.
- Row 31 is waived as equivalent by reading, because the wait flag that it
  leaves set is read only while a decision is pending and the next first cell
  sets it again. It survived ``top-errors``, and eqy on the parser ends
  undecided after 330 s, because a decision can stay pending for any number of
  cycles.

Verification gaps
-----------------

- The netlist of ``krn_tm`` runs one traffic test (``cases``, seed 1) in the
  reduced build only, without delays and with plain flops for the ASAP7 flop
  models, because the larger builds do not map or simulate whole on this
  machine (Timing, Gate-level). It was run on the netlist that keeps the
  hierarchy, not on the flattened netlist of the default target.
- Whether a replay of a model counterexample (``top-return_reserve_order``,
  ``top-return_stale_copy``, ``top-pfc_xon_during_refresh``) reached its exact
  state is seen only through ``RETURNED`` and the time from an XON to the due
  refresh, because the tests watch the ports.
- No test can fail on design review DR-15 (short lossless multicast frames
  evaluated one destination per cycle), because a 64 B frame takes 4 beats in
  the small build and no large-build test sends short lossless multicast.
- The release proof shows that no cell is freed before its last copy, not
  that every cell is freed (design review DR-12), because a bounded proof
  cannot show that something eventually happens. The drain check of
  ``unit-alloc`` stands for the second part.
- Cover points inside generate loops are counted over all their instances
  together, because ``make coverage`` folds the instances of a module, so a
  length seen on one port counts for every port.
- Lines reached only by the large configuration are not measured, because the
  large top-level build carries no coverage, to save build time.
- The WRED checks count a release from 4 cycles before to 5 cycles after the
  cell's last byte on ``tx_tdata``, which holds only while the release path
  does not wait and no drained frame makes the read run ahead, because the
  specification gives no bound for that wait.
- At a queue limit the model counts an uncertain copy as admitted in later
  checks only for a paused queue with no release or discard in the last 64
  cycles, which assumes that a copy popped before the pause reaches
  ``tx_tdata`` within 64 cycles, a time the specification does not bound.
- In ``top-mc_queue_limit`` the block's decisions at port 2 are checked only
  loosely, because at a queue held at its limit while it sends the model's
  doubt carries from copy to copy.
- A WRED decision can be called certain while a copy that the model left
  uncertain and did not charge is in the block's depth, because the WRED band
  takes the depth of charged copies only. No test with WRED sets a queue limit.
- ``top-disc_alloc`` checks the accounting and the return of every cell, not
  each counter against the model, because the model cannot tell which frame
  runs out of cells.
- ``top-large_underrun`` relies on the rate of short frames to make releases
  collide, because the ports cannot aim releases at banks.
- The pass bounds of ``top-dcqcn`` and ``top-large_dcqcn`` come from a fluid
  model run outside the project, not from a model in the tree.
- The model names the frames that a full replication queue drops only at a
  ``REPL_FULL`` of 0 in ``top-mc_repl_fill``, because it follows the
  replication waits only for the XOFF cause and only while the allocator grants
  every write. Elsewhere a replication drop shows as a missing frame.
- ``top-repl_xoff`` cannot require a given frame to raise the replication XOFF,
  because in the small build the copies pass ``REPL_XOFF`` for only a few
  cycles per frame. A block without that cause fails only because it sends no
  XOFF at all.
- The latest entry of a frame into the replication queue (6 cycles after its
  last beat) is an allowance, because the units give no cycle counts for it,
  and the PFC content check passes a block that follows the port-wide causes up
  to about 64 cycles late. No test reaches either cause with writes refused or
  the descriptor pool empty.
- Under line-rate traffic an XOFF at a dynamic limit is checked only in the
  warm-up of ``top-uniform``, because the traffic alone sends no XOFF in the
  window and the PFC round sets its XON while group 0 has no cell being
  charged or freed.
- The PFC frame checks allow 32 cycles after a state has settled, not the 8
  cycles of the specification, which only the request check inside
  ``krn_tm`` measures.
- The full-window figures of ``top-large_mesh`` and ``top-large_mesh69``
  predate the PFC round, because those runs have not been repeated.
- The XOFF band assumes that the allocator grants every write and allows the
  testbench's own 32 cycles for the release path, because the specification
  bounds neither. It counts no free before the cell's last byte, which holds
  only at 25G and faster in the small build and 50G and faster in the large
  build.
- The model takes the split between a group's minimum reserve and the shared
  pool as exact, and no test near the end of the pool sets a minimum reserve.
- The model looks at the pending charges of the other ports once a cycle, so a
  later change in the same cycle reaches them a cycle late.
- The model charges a cell at its last beat on receive and frees it at its last
  beat on transmit, while the block charges at the write and frees through the
  release path, so near a limit the checks rest on the uncertainty band.
- Near the end of the pool the model's band for a group's headroom use spans
  several cells, so ``top-xon_pool_edge`` accepts either XOFF state while the
  band includes zero.
- The ideal output-queued switch of the uniform and mesh tests sends each
  port's frames in arrival order with no scheduler, takes a PFC request with no
  latency and applies the XON check to the use of the same cycle, so it does
  not model the block's own delays.
- ``top-throughput`` and ``top-large_throughput`` offer every egress port
  exactly its line rate, because each port sends to the next one.
- ``top-large_incast`` sends no reverse jumbo traffic on the congested port
  (the full DR-7 case), which only ``top-incast_reverse_jumbo`` runs, on the
  small build.
- ``top-mc_two_prios`` sends copies to two ports only, one of them paused,
  so fan-out to more ports, lossy multicast drops and the lossless flood of
  DR-9 are left to other tests.
- Outside ``desc_xoff``, ``repl_xoff``, the line-rate tests and the tests that
  turn on the exact PFC checks of the scoreboard, a PFC frame that the model
  cannot explain is not flagged and a settled XOFF state is checked only
  through the refresh rule. The PFC frame that follows a commit of new
  lossless priorities is accepted but not predicted by the model.
- ``top-mid_commit`` moves no priority out of a lossless group while the group
  is in XOFF, so the zero-time rule for such a priority is reached only where
  ``top-lossless_toggle_xoff`` clears ``LOSSLESS`` of a group in XOFF.
- ``top-pfc_latency`` does not aim at an XOFF raised by the first cell of a
  frame that waits for its second cell, because the cell that raises XOFF
  depends on the seed.
- ``make unit-alloc_min`` does not measure the sustained release rate and
  checks the full-rate offers in few cycles, because at 64 cells frames in
  flight hold most of the cells. ``make unit-csr_min`` leaves out the two
  cases that need a second port.
- ``top-release_congest`` requires only one wait per bank pair and cannot see
  where cells are written, because the specification does not say how the
  release units share their cycles or how fast a drain reads.
- The top-level tests run one fixed seed in CI, so a fault that shows only on
  other seeds is found only by runs outside CI.
- ``top-headroom_pool_gap`` leaves every flood frame uncertain and accepts
  either XOFF state of the flooding groups once the pool is empty, because the
  model cannot tell which frames find no cell. Its exact checks are
  ``FREE_CELLS`` against the model up to the empty pool, and the lost frames of
  each port against its ``DISC_ALLOC``.
- ``top-headroom_lower_steps`` and ``top-headroom_pool_gap`` commit while nothing
  moves, and port 0 fills its headroom with a peer that ignores PFC, which
  stands for a long link. The steps of the specification do not depend on the
  apply cycle, but no test lowers ``HEADROOM`` while frames of the group are
  charged or freed.
- That a lowered ``SHARED_LIMIT`` or ``GLOBAL_RESERVE`` needs no extra step
  (Interface specification, Lowering a reserve at run time) rests on reading
  ``krn_adm_group`` and ``krn_adm_pool``, where the shared limit does not enter
  the pool and both bounds of the free shared pool take the same
  ``GLOBAL_RESERVE``. Only the second commit of ``top-headroom_lower_steps`` lowers
  ``GLOBAL_RESERVE`` at run time, with the pool far from empty.
