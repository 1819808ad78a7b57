Known issues
============

Each entry names a feature not built, a missed target, a failing test, a
weakness or a verification gap, with its reason. A test listed under Failing
tests is still run by ``make test`` and is expected to fail, and a listed test
that passes fails the run so that the list stays current. ``make coverage``
does the same for a goal or cover point under Missed targets. The scripts read
the names in double backquotes under these two headings (``top-NAME``,
``unit-NAME``, ``cover-NAME``, ``coverage-line``, ``coverage-branch``).

Features not built yet
----------------------

- The layout of ``krn_csr_settings`` (57,464 cells) has not been run, because
  a layout of about 60,000 cells takes over 90 minutes and 22 GB of the 24 GB
  of this machine, so the layouts run one after another and this one did not
  fit in the time. ``krn_tm`` is not laid out whole (Timing, Layouts).
- The layout of ``krn_sched`` in the small build, which ``syn/pnr_units.txt``
  now names for it, has not been run. Its layout in the reduced build passed
  the checks of that time (Timing, Finished layouts).
- Both builds were synthesized and timed before the urgent discards, the lent
  bank pairs, ``SHARED_FREE``, the replication RAM of the large build, the pop
  hold of ``krn_qm`` and ``krn_sched``, the group clamp of ``PRIO_GROUP`` and
  the control-frame keep check of ``krn_ingress``. Only
  ``krn_cell_alloc``, ``krn_ingress`` and ``krn_cell_buffer`` were synthesized
  alone in the large build after the first three of these (Timing, Results), and the netlist of ``make
  gate`` predates the last changes of several units, because ``make synth``
  and ``make gate`` need the machine's memory alone.

Failing tests
-------------

- ``top-large_uniform`` fails on seed 1 with port 8 at 96.94% of line rate
  against the goal of 99%, because the random destinations of that seed no
  longer offer port 8 its line rate in the window. The ideal output-queued
  switch reaches 96.90% on the same frames and every other port is at
  100.00%. The frames are drawn whenever a peer's backlog runs low, from one
  random sequence for all ports, so the block's XOFF timing, which the pop
  hold changed, decides which port draws which destination. Seed 2 falls
  short in the same way, with port 9 at 97.68% against 97.83% for the ideal
  switch (``make top-large_uniform SEED=2``, run by hand).

Missed targets
--------------

- The whole CI run takes 61.0 minutes on this machine (``.ci/run`` on a clean
  clone with no layout beside it), against the aim of half an hour, because
  the large top-level build takes 22 minutes beside the mutant builds and the
  large-build tests then run for about 30 minutes more.

- The area aim of ``krn_csr`` (half of its earlier cells) is missed at 67% in
  both builds (``make synth``, Timing, Small build and Large build), because
  the settings in force, the commit staging, the pending counts and the
  watermarks stay in flops (18,192 in the small build) for parallel reads,
  one-cycle commits and many counter events per cycle.

Weaknesses found by the unit tests and by reading
-------------------------------------------------

- ``top-large_uniform`` can fail on a seed whose random destinations do not
  offer every port its line rate, without a fault in the block, so the ideal
  switch's figure is printed beside the block's (test plan, Status).
- The RAM wrapper under ``KRN_RAM_MACROS`` relies on old data for a read that
  meets a write of its word and on read data held while the read enable is
  low, which the register files' Liberty models do not state (Timing, RAM
  macros). The models in ``dv/macros`` assume both, so no test can find a
  macro that differs, while the settings and curve RAMs of ``krn_csr`` rely on
  neither.
- A layout of one mapped RAM alone stops in clock-tree synthesis, because
  inputs that come straight from ports cannot meet the 50 ps hold of the
  register files, while inside a unit they come from flops (Timing, Layout of
  one RAM).
- The WC and BC slack of a layout is not a corner figure at the register-file
  pins, because their Liberty models give typical figures for every corner.
- The reset input of a laid-out unit is timed against the port budget, not the
  synchronizer flop of ``krn_tm`` and the wire from it, because only the stamp
  pick part of ``krn_qm`` lays out the synchronizer.
- A unit laid out through a wrapper has its port paths timed only to and from
  the wrapper's flops, because its ports have more bits than the die has pin
  sites (Timing, Wrappers).
- The synthesized cells of ``krn_pnr_csr`` predate the single write merge and
  those of ``krn_pnr_csr_settings`` the group clamp of ``PRIO_GROUP`` (Timing,
  Sizes and Layouts).
- Only the layout of ``krn_pnr_cell_buffer_min`` may use the hold buffers of
  the library (``HB1xp67`` to ``HB4xp67``), which the platform leaves out with
  the other weak cells for their pin access. Its router found no DRC
  violation, and the other layouts close hold without them (Timing,
  Layouts).
- In the large build one timing model stands for every instance of a part or
  per-port unit and the nets between parts have no buffers, so a net that one
  gate drives into many part pins shows as a slow stage, not as the layout
  will have it (Timing, Units timed through their parts).
- ``make synth`` times each RAM black box with an estimated buffer tree at its
  inputs, and the slack at the RAM pins is therefore an estimate until layout
  (Timing, RAM macros).
- A commit stages the shadowed settings of every port in flops (about 2,200
  more in the small build and 11,000 in the large build than one staging
  register), because staging the ports in turn would mix the sets for up to
  1,300 cycles (Design review, CS-10 to CS-12).
- Port-setting accesses and ``COMMIT`` wait for the 256-cycle initialization
  of the settings RAMs, and a port-setting read waits up to 82 cycles during a
  commit, because each port's settings are kept in one RAM (Interface
  specification, Register access).
- The DSCP map, the station address and, in the reduced build, the curve RAM
  of ``krn_csr`` stay in flops, because RAMs of 4,096 bits or less are built
  from flops and moving the map and address would change the ingress and PFC
  interfaces.
- A lossless group committed during the initialization is in XOFF until the
  free lists are filled, because the free shared pool is empty until then. No
  XOFF reaches the peer, because the transmit ports are held until then.
- No test moves a minimum reserve or a limit next to a group's use while
  frames straddle the commit, because the model of the ``commit_split`` tests
  (50G, small build) does not widen its decisions or XOFF states by its open
  cells.
- The model's earliest decision of a frame whose CNP check reads past the
  first cell follows from the decision at the second cell, because the
  specification states no such cycle (test plan, Commit tests).
- The model's band for the split of a lossless group's cells between the
  shared pool and headroom does not mark cells held back by a refused write,
  so it can be too narrow, and no run has decided a ``DROP_PFC`` inside it.
- The headroom drop rule with a ``HEADROOM`` of 0 and a group held in XOFF by
  a port cause is not tested.
- A ``HEADROOM`` lowered below a group's use goes back to the shared pool at
  once, so without the steps of the specification the pool can be
  overcommitted into ``GLOBAL_RESERVE`` and frames in flight, lossless ones
  included, can find no cell (Design review, CS-26, and test plan, Lowered
  headroom tests). The block does not hold the cells out, because that would
  also move the pool in normal operation, where the last frame admitted to
  headroom can pass ``HEADROOM``.
- A group made lossy while it holds headroom is not tested, and
  ``top-headroom_lowered`` does not check the pool (test plan, Headroom
  lowered by a commit).
- A ``MIN_RESERVE`` or ``HEADROOM`` raised while the shared pool is full is
  backed only by free cells that ``GLOBAL_RESERVE`` and other groups already
  claim, so without the steps of the specification frames in flight can find
  no cell (Interface specification, Raising a reserve at run time).
  ``top-reserve_raise_gap`` shows this with 5 frames in ``DISC_ALLOC``, and
  ``top-reserve_raise_steps`` follows the steps with none. The block does not
  hold a raise back, because the reserve in force would then depend on
  traffic.
- The steps for a raise count only ``SHARED_FREE`` reads taken 5 or more
  cycles after ``BVALID``, because an earlier read can show the pool of the
  old settings, and the block does not enforce this.
- The model takes a charge into the free shared pool from the group's due
  cycle when it decides frames, while the pool takes it 4 cycles later
  (Interface specification, XOFF state seen from the ports), so near the end
  of the pool with a dynamic limit only the model's decision slack of 4 cells
  covers the difference. This was found by reading and is not tested.
- In ``top-reserve_raise_gap`` only lossy frames are lost, because the peer of
  port 0 honours PFC and its raised headroom never fills, and the model
  accepts either decision for a frame decided in the 6 cycles after a commit.
- Near a commit that lowers a reserve, the model can take a free from another
  bucket than the block and misses that a free above the lowered reserve
  reaches the free shared pool 2 cycles later than a shared free. No test aims
  at this, because the tests lower a reserve only while the group is quiet.
- In ``top-reserve_lowered`` the model's band for ``SHARED_USE[1]`` is too
  wide to use, because most frames near the shared limit are uncertain, so the
  exact check is against ``QUEUE_DEPTH[1]`` (test plan, Commit tests).
- The stamp pick orders stamps only within half the stamp range (Interface
  specification, Where requests meet), and no test drives stamps 2^23 cycles
  apart through ``krn_qm``. Its fallback within a set of four is taken from
  the RTL, because no document states it (test plan, Stamp pick across the
  stamp range).
- A pop waits behind its port's earlier pops to busy pools, because only the
  head of each egress read queue asks for its pool (mean 22.5 and at most 37
  cycles at 0.95 pops per port per cycle, ``make unit-qm``).
- ``make unit-qm`` measures the 15-to-1 incast in one cycle as 3-to-1, because
  a bench of the large build (about 150 MB of C++) did not compile within 50
  minutes.
- The allocator, release and release-progress proofs are bounded, and the
  crossing-block proof covers two queues and four descriptors because a larger
  one did not finish (test plan, Formal proofs). Two proof properties have no
  full counterpart in simulation.
- Freedom from deadlock with pauses is shown only at the model's sizes and
  with every pool read granted and every frame's cells present once arrivals
  and pauses stop, because a larger model does not finish within the limit of
  ``make model`` (Protocol models, Crossing-block pipeline).
- A queue can pass ``QUEUE_LIMIT`` by the cells admitted and not yet counted
  (Interface specification, Decision and count times), and the overshoot is
  measured in the small build only.
- Cells of an admitted frame that is discarded later count in the queue depth
  until the discard, so they can raise ``QUEUE_PEAK`` and P and cut other
  copies (Design review, QR-2). ``top-queue_limit_discard`` does not check P,
  because WRED is off there.
- The decision, count, charge and discard times were probed in three
  small-build tests only, and a few writes came a cycle late for a reason the
  probe did not show (test plan, Commit tests). The large-build bounds are
  derived only.
- ``top-pfc_latency`` and ``top-incast_reverse_jumbo`` end the 8 cycles of the
  specification at the PFC frame's first beat, because the specification gives
  no time from the request to that beat. An XOFF raised by the first cell of a
  frame cut before its second cell gets no bound.
- When a data frame holds a PFC frame back, ``top-incast_reverse_jumbo``
  counts from the end of that frame, which is the testbench's allowance,
  because the specification gives no time for it.
- With writes refused, the cells of a discarded frame stay in the queue depth
  longer than 8 cycles after its last beat, because the frame is taken off at
  its close, after the buffer writes. No test has 16 ports writing with
  refusals at a queue limit.
- A frame whose fault shows after its first cell is counted in ``ADMIT`` as
  well as in its discard counter, because it was admitted at its first cell.
- A CNP behind an IPv6 extension header is not detected, because the parser
  does not follow extension headers.
- A group can pass its limit by a few short frames, because a port's next
  frames do not see a frame between its admission and its first charged cell.
- The pool order of admission advances every cycle whether or not the first
  port asks, which makes the port after the idle one first half of the time
  when three of four ports ask.
- A shaper with a burst smaller than one frame loses the tokens of the cycles
  its queue waits, and its rate falls below the setting (0.19% at 10G with
  1,000 B frames and no burst, ``make unit-sched`` run by hand).
- Clearing ``PFC_CTRL`` bit 1 lets an XOFF frame already requested go out
  before the XON frame, because a requested frame is not withdrawn.
- ``top-port_shaper_line`` cannot show a port shaper that pops only every
  third cycle, because a 60 B frame takes 8.6 cycles at 25G (test plan,
  Shaper, watchdog and counter tests).
- A congested release path makes a port wait between frames, which costs
  throughput, counts in ``UNDERRUN`` and can end a drain later than the
  specification's latest end, because that end leaves such waits out.
- While the discards of two or more large-build ports are urgent at once, a
  record can fill at 100 Gb/s and a frame, lossless included, can be lost to
  ``DISC_ALLOC`` while cells are free, because the urgent ports share each
  bank's release unit (Interface specification, Discards for a full record).
  No test reaches it, because the cells of every frame spread over all bank
  pairs at 100 Gb/s, and ``top-large_release_record`` peaks at 143 of 256
  cells with 2 to 16 ports discarding.
- ``top-large_release_record`` cannot confine its discards to a few bank
  pairs, because its fill leaves about 90 free cells in each filled pair that
  the bursts reuse, and its rounds of bad frames of one and two cells write no
  cell, so they do not load the record.
- Above 25 Gb/s, small-build frames whose last cell is short can pass the rule
  of Discards for a full record while all four ports are urgent, because each
  such frame adds up to one cell. No test drives this.
- A lossless port that receives short multicast frames stays lossless only
  while its XOFF stops the peer before its replication queue fills, which at
  100 Gb/s with 64 B frames to all 15 other ports takes about 2,570 cycles
  (8.0 us) in the large build (Interface specification, Admission and
  accounting), because
  the queue holds 1,024 frames. Copies that wait for a free descriptor shorten
  that time.
- The held copy count of a port can pass its descriptor pool while lossless
  multicast waits for replication, because lossless frames skip the descriptor
  check, and its assertion checks only that the count does not wrap.
- Urgent discards hold back the egress releases of their bank, and no test
  measures the delay of an egress port beside them. No small-build top-level
  test makes a discard urgent (``top-release_record_full`` peaks at 143 of 256
  cells), so the urgent path is checked by ``make unit-alloc``, ``make
  unit-alloc_min`` and the release-progress proof.
- When more large-build ports write at line rate than bank pairs hold free
  cells, each such pair takes one write a cycle although its two banks could
  take two, so frames can be lost to ``DISC_ALLOC`` while cells are free (two
  ports on one pair write 0.500 cells a cycle each, ``make unit-alloc``, and
  Interface specification, Cell allocation).
- Lent bank pairs are tested only with 69 B frames at 1, 2 and 4 free pairs
  and as many ports, and with one pair shared by two ports (``make
  unit-alloc``). No test leaves a pair's free cells only in link halves held
  by another port's newest cells.
- The watchdog counts a priority as stuck only while a frame waits in its
  queue or return store, not in the in-flight window, because it watches the
  queues and the start gate (Interface specification, PFC watchdog).
- A drain that outlasts the tail of the frame read before it takes line time
  from the port's other priorities, because no other frame starts before the
  drained frame's last cell is read (Interface specification, PFC watchdog).
- Beside a drain the model accepts either XOFF state while cells read ahead of
  the wire could reach a threshold and a busy port keeps this band open, so an
  XON early by fewer cells can pass ``top-wd_drain_lossless`` (test plan,
  Shaper, watchdog and counter tests).
- The latest end of a drain in the specification is the model's allowance, not
  derived from the read engine, and is checked only through the XOFF states of
  the watchdog tests.
- Allocation refusals reach 36% at one free cell per link half (large build,
  ``make unit-alloc``, against 0.3% at about 13), because each port is offered
  only two banks a cycle (Design review, DR-5).
- A counter read waits for the clear after reset and misses the events of its
  last few cycles, because the pending counts are folded into the counter RAM
  one a cycle (Interface specification, Port status).
- The path of a port-setting write into the settings in force is timed in the
  small build only, where it is not among the worst paths, while in the large
  build it drives 16 ports.
- ``top-lossless_toggle_free`` reads after each held queue has left, not after
  each frame, so it misses an XON made earlier by the order of frees, and
  ``top-lossless_toggle_xoff`` checks the read time of ``PFC_STATE`` for its
  XOFF bits only (Interface specification, Register access).

Mutants
-------

Every row of ``dv/mutants.tsv`` that is not listed here was killed by its
tests when last run.

- Rows 7, 13, 23, 28 and 33 are proved equivalent by eqy on the small build
  only (``make mutants``), because the proof wrappers take the small
  configuration.
- Rows 2 and 9 are missing because their lines are gone. Rows 39 and 40 were
  written by hand for the PFC round and for the XON hysteresis beside a drain,
  and rows 42 to 44 for the control-frame keep check, the group clamp and the
  pop hold.
- Row 30 is waived, because its fault shows only when the replicator holds a
  frame end back while the next frame closes, which only the large build
  reaches. It survived ``top-mc_xoff``, ``top-mc_two_prios``,
  ``top-mc_lossless_flood``, ``top-mc_bad_discard``, ``top-desc_drop``,
  ``top-desc_exhaust`` and ``top-uniform``, run by hand.
  ``top-large_mc_lossless_short`` now sends multicast frames with more copies
  than cycles per frame in the large build and has not been run against it.
- Row 31 is waived as equivalent by reading, because the wait flag it leaves
  set is read only while a decision is pending and the next first cell sets it
  again. It survived ``top-errors``, and eqy ends undecided after 330 s,
  because a decision can stay pending for any number of cycles.

Verification gaps
-----------------

- The layouts of ``krn_mc_repl`` and ``krn_pnr_qm_min`` were not checked for
  the Liberty files of each corner, and those of ``krn_pfc_watchdog``,
  ``krn_pfc_ctrl``, ``krn_rel_xbar``, ``krn_qm_xblock``, ``krn_qm_pool``,
  ``krn_csr_peaks``, ``krn_cell_alloc``, ``krn_csr_counters`` and
  ``krn_egress`` passed only the layout checks of their time, because they
  have not been repeated since the later checks were added. Some of them may
  predate later changes of their RTL (Timing, Finished layouts).
- The netlist of ``krn_tm`` runs one traffic test in the reduced build only,
  without delays, with plain flops and only on the netlist that keeps the
  hierarchy, because the larger builds do not map or simulate whole on this
  machine (Timing, Gate-level).
- The replays of model counterexamples (``top-return_reserve_order``,
  ``top-return_stale_copy``, ``top-pfc_xon_during_refresh``) show their exact
  state only through ``RETURNED`` and the XON to refresh time, because the
  tests watch the ports (Protocol models, Crossing-block pipeline).
- Only ``top-large_mc_lossless_short`` reaches the replication XOFF and the
  replication RAM of the large build, on seed 1, because a small-build 64 B
  frame takes 4 beats and its 3 copies never fall behind (Design review,
  DR-15).
- In ``top-large_mc_lossless_short`` the block's XOFF in the 566 B phase comes
  22 cycles before the model's XOFF at the shared limit, so no XOFF raised by
  a charge is timed there. The block's cause was not probed and is taken by
  reading to be the replication count at ``REPL_XOFF``.
- The release proof shows that no cell is freed before its last copy, not that
  every cell is freed, because a bounded proof cannot show that something
  eventually happens (Design review, DR-12). The drain check of ``unit-alloc``
  stands for the second part.
- Cover points inside generate loops count over all their instances, because
  ``make coverage`` folds the instances of a module.
- Lines reached only by the large configuration are not measured, because the
  large top-level build carries no coverage.
- The WRED checks assume that a release follows the cell's last byte on
  ``tx_tdata`` within a few cycles, because the specification does not bound a
  wait of the release path or a drain that runs the read ahead (test plan,
  ECN, WRED and CNP tests).
- At a queue limit the model counts an uncertain copy as admitted only for a
  paused queue with no release or discard in the last 64 cycles, which assumes
  a delay to ``tx_tdata`` that the specification does not bound.
- In ``top-mc_queue_limit`` the decisions at port 2 are checked loosely,
  because at a queue held at its limit the model's doubt carries from copy to
  copy.
- A WRED decision can be called certain while an uncertain, uncharged copy is
  in the block's depth, because the WRED band takes charged copies only, and
  no test with WRED sets a queue limit.
- ``top-disc_alloc`` checks the accounting and the return of every cell, not
  each counter, because the model cannot tell which frame runs out of cells.
- ``top-large_underrun`` relies on the rate of short frames to make releases
  collide, because the ports cannot aim releases at banks.
- The pass bounds of ``top-dcqcn`` and ``top-large_dcqcn`` come from a fluid
  model run outside the project.
- The model names the frames that a full replication queue drops only at a
  ``REPL_FULL`` of 0 in ``top-mc_repl_fill``, because it follows the
  replication waits only for the XOFF cause and with every write granted.
  Elsewhere a replication drop shows as a missing frame.
- ``top-repl_xoff`` cannot require a given frame to raise the replication
  XOFF, because small-build copies pass ``REPL_XOFF`` for only a few cycles,
  so a block without that cause fails only by sending no XOFF.
- The latest entry of a frame into the replication queue (6 cycles after its
  last beat) is an allowance, because the units give no cycle counts, and the
  PFC content check passes a block up to about 64 cycles late on the port-wide
  causes. No test reaches either cause with writes refused or no descriptor
  free.
- Under line-rate traffic an XOFF at a dynamic limit is checked only in the
  warm-up of ``top-uniform``, because the traffic alone sends no XOFF and the
  PFC round sets its XON while group 0 is quiet.
- The PFC frame checks allow the testbench's 32 cycles after a state settles,
  and only the request check inside ``krn_tm`` measures the 8 cycles of the
  specification (test plan, Checks).
- The full-window figures of ``top-large_mesh`` and ``top-large_mesh69``
  predate the PFC round, because those runs have not been repeated.
- The XOFF band assumes that every write is granted and allows the testbench's
  own time for the release path, because the specification bounds neither
  (test plan, Checks). It counts no free before the cell's last byte, which
  holds only from 25G in the small build and 50G in the large build.
- The model takes the split between a group's minimum reserve and the shared
  pool as exact, and no test near the end of the pool sets a minimum reserve.
- The model sees the pending charges of the other ports once a cycle, so a
  later change in the same cycle reaches them a cycle late.
- The model charges and frees a cell at its last beat on receive and transmit,
  while the block uses the write and the release path, so near a limit the
  checks rest on the uncertainty band.
- Near the end of the pool the model's band for a group's headroom use spans
  several cells, so ``top-xon_pool_edge`` accepts either XOFF state while the
  band includes zero.
- The ideal output-queued switch of the uniform and mesh tests sends each
  port's frames in arrival order, takes a PFC request at once and applies the
  XON check to the use of the same cycle, so it does not model the block's own
  delays.
- ``top-throughput`` and ``top-large_throughput`` offer every egress port
  exactly its line rate, because each port sends to the next one.
- ``top-large_incast`` sends no reverse jumbo traffic on the congested port
  (the full DR-7 case), which only ``top-incast_reverse_jumbo`` runs, on the
  small build.
- ``top-mc_two_prios`` sends copies to two ports only, one of them paused, so
  wider fan-out, lossy multicast drops and the lossless flood of DR-9 are left
  to other tests.
- Outside ``desc_xoff``, ``repl_xoff``, the line-rate tests and the tests with
  the exact PFC checks, an unexplained PFC frame is not flagged and a settled
  XOFF state is checked only through the refresh rule. The PFC frame after a
  commit of new lossless priorities is accepted but not predicted.
- ``top-mid_commit`` moves no priority out of a lossless group in XOFF, so the
  zero-time rule for such a priority is reached only in
  ``top-lossless_toggle_xoff``.
- ``top-pfc_latency`` does not aim at an XOFF raised by the first cell of a
  frame that waits for its second, because the cell that raises XOFF depends
  on the seed.
- ``make unit-alloc_min`` does not measure the sustained release rate, because
  at 64 cells frames in flight hold most of the cells, and
  ``make unit-csr_min`` leaves out the two cases that need a second port (test
  plan, Units at the layout sizes and CSR block at one port).
- ``top-release_congest`` requires only one wait per bank pair and cannot see
  where cells are written, because the specification does not say how the
  release units share their cycles or how fast a drain reads.
- The top-level tests run one fixed seed in CI, so a fault that shows only on
  other seeds is found only by runs outside CI.
- ``top-headroom_pool_gap`` leaves every flood frame uncertain once the pool
  is empty, because the model cannot tell which frames find no cell (test
  plan, Lowered headroom tests).
- ``top-headroom_lower_steps`` and ``top-headroom_pool_gap`` commit while
  nothing moves and fill the headroom of port 0 from a peer that ignores PFC
  in place of a long link, so no test lowers ``HEADROOM`` while frames of the
  group are charged or freed, although the steps do not depend on the apply
  cycle.
- That a lowered ``SHARED_LIMIT`` or ``GLOBAL_RESERVE`` needs no extra step
  (Interface specification, Lowering a reserve at run time) rests on reading
  ``krn_adm_group`` and ``krn_adm_pool``, where the shared limit does not
  enter the pool and both bounds of the free shared pool take the same
  ``GLOBAL_RESERVE``. Only the second commit of ``top-headroom_lower_steps``
  lowers ``GLOBAL_RESERVE`` at run time, with the pool far from empty.
