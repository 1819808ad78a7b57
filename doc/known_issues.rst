Known issues
============

Each line names a missing feature, a missed target, a failing test or a known
weakness, with its reason. A test named under Failing tests is still run by
``make test``. It is expected to fail until the issue is fixed, and a listed
test that passes fails the run so that the list stays current.

Features not built yet
----------------------

- The RAM wrapper has no mapping to the PDK's memory macros, so ``make pnr``
  can only take units without large memories, and no unit has been through
  layout. ``make synth`` replaces the large RAMs by black boxes with assumed
  timing.

Failing tests
-------------

- ``top-wred_curve`` fails on seed 1 with 52 errors on the per-frame checks.
  With the queue held at 450, 700 and 950 cells on a curve rising by 65.5 per
  cell, the block leaves frames unmarked whose draws lie just below the
  probability of every model depth within 96 cycles before and 32 cycles after
  the frame (a draw of 16,270 against 16,318 at 449 cells). ``QUEUE_DEPTH``
  read during sampling lies between 5 cells below the model depth and equal to
  it, and ``ECN_MARK`` of every port is below the model's count of sure
  marks. The model counts a frame at its last received beat and takes a
  cell off when it has left on ``tx_tdata``. The specification bounds when a
  released cell leaves the depth against the transmit stream, but not when an
  enqueued frame enters it, so the model's band cannot be derived exactly. The
  marked fractions meet the marking target: all 10 points lie within 1 point
  of the curve over 20,000 frames each (24.46% against 25.00% at 450 cells,
  74.50% against 75.00% at 950 cells).
- ``top-large_mc_fanout`` fails in its queue-limit phase on seed 1. Port 0
  sends 40 lossy multicast frames of 600 to 1,499 B to the 15 other ports with
  ``QUEUE_LIMIT[8]`` at 120 cells and priority 1 paused on port 15. The peak of
  156 cells lies within the bound of 581 cells that the specification gives
  (the limit less one cell, plus the frames of the sending port admitted and
  not yet enqueued), and the model's depth band is 119 to 672 cells. Because
  the specification gives no time by which an admitted copy is enqueued, the
  model can call no copy surely dropped, so the test's checks that some frame
  met the limit and that some frame lost only part of its copies fail.
  The lossless and replication phases pass.
- ``top-large_uniform`` misses the throughput target on seed 1. With all 16
  ports at 100GbE sending lossless frames of 64 to 9,216 B to random
  destinations, on dynamic limits with alpha 8, the budget headroom of 1,486
  cells and a hysteresis of zero, measured over 100,000 cycles after 41,654
  cycles of warm-up, the worst egress port (3) reaches 98.00% of line rate and
  the mean 99.86% (goal 99% on every port), with no loss and no underrun. The
  ideal output-queued switch that runs on the same frames reaches 97.99% on
  port 3 and 99.87% on average, so the miss belongs to the traffic: random
  destinations gave port 3 less than its line rate in the window. Fourteen
  ports had no idle cycle. Of the 2,050 idle cycles of port 3, 1,358 had no
  frame received whole for the port (the traffic's). The other 692 are the
  block's, the start-up of a frame that reaches an empty port: 176 received
  and not enqueued, 29 queued and not popped, 89 with the pop in the queue
  manager, 183 popped and not started, 28 at the read engine and 187 with
  read beats held at egress. They cost port 3 nothing against the ideal
  switch. Port 6 had 224 idle cycles (114 the traffic's, 110 the block's) and
  reached 99.78% against the ideal switch's 99.94%. The run also reports one
  PFC frame whose contents the model does not expect, an XON for priority 4
  on port 8 at cycle 22,809 while the buffer fills with the free shared pool
  close to empty. It was not investigated. The model accepts either XOFF
  state within one ``decision_slack`` per port of the end of the pool or of a
  dynamic limit, which removed a second such error (an XOFF for priority 3 on
  port 13 at cycle 20,893) and left the figures unchanged. An
  earlier probe with a static limit of 3,000 cells, in which port 5 sent an
  XOFF for priority 3 that the model did not expect, came from the model,
  which did not put every lossless group into XOFF with the free shared pool
  empty as the specification requires (reproduced and fixed with
  ``top-pool_xoff``).

Missed targets
--------------

- The throughput target (uniform unicast, 99% of line rate on every port of
  the large build) is missed: worst port 98.00%, mean 99.86%, against 97.99%
  and 99.87% for the ideal output-queued switch on the same frames
  (``make top-large_uniform``, listed under Failing tests).
- The full-size design is not shown to meet 320 MHz. The small build meets it
  in every unit and in the assembled top (worst +1,060.7 ps, ``make synth
  KRN_BUILD=small``), but of the large build only ``krn_ingress`` was timed
  (see the timing weakness below).
- The shaper rate error of at most 0.1% is missed for short frames at rates
  that need more than one frame in flight per pop-to-length latency. With
  60-byte stream frames ``make unit-sched`` measures -4.53% at 30 Gb/s and
  -1.92% at 35 Gb/s with a burst of 30,000 bytes, and -3.25% at 40 Gb/s and
  -0.71% at 50 Gb/s with a burst of 9,236 bytes. Each pop holds 9,236 bytes of
  the bucket until the frame's length returns, and the specification lets a
  bucket go only one frame below zero, so the shaper cannot carry the extra
  frame in flight until its bucket has built up that level. The other rates
  that the bench measures (1% of 10G and of 25G, 4, 10 and 100 Gb/s, a port
  shaper over two queues, and 40, 50 and 75 Gb/s with a burst of 30,000
  bytes) are within 0.1%.

Each cover point below is named in ``make coverage`` and was never hit by the
tests of ``make test``.

- ``cover-c_drop_repl``: only ``top-large_mc_fanout`` fills a replication
  queue, and the large build carries no coverage.

Weaknesses found by the unit tests and by reading
-------------------------------------------------

- Timing is known for the small build only. ``make synth`` with
  ``KRN_BUILD=small`` mapped and timed every unit and assembled the small top,
  and no path fails (worst +1,060.7 ps in the assembled top, from an ingress
  allocation request through ``krn_cell_alloc`` to the cell write of
  ``krn_cell_buffer``; worst unit alone ``krn_admission`` at +1,473.5 ps). Of
  the large build only ``krn_ingress`` has a finished run (+2,073.5 ps). The
  whole large top did not fit in the machine's memory (23 GB), the large
  ``krn_qm`` and read engine runs were stopped by the kernel for memory, and a
  large ``krn_cell_alloc`` run did not finish in 14 minutes of mapping, so the
  paths that grow with the port count (the admission decision over 16 ports,
  the 32-bank choice of the allocator, the WRED draw order, the pairwise pick
  of the queue manager) are untimed at full size. Only port 0 of each
  per-port unit is timed, and its model stands for every port.
- The pairwise stamp pick of the queue manager is about twice the area of the
  tournament it replaced (11,543 against 5,965 cells per pick in a block run),
  about 185,000 cells over the 16 ports of the large build.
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
- The queue limit is checked against ``QUEUE_DEPTH``, which counts enqueued
  frames only, so a queue can pass its limit by the frames admitted and not
  yet enqueued (the frame being received, the frames in the receive FIFO and
  up to 16 frames waiting in the replicator). The model bounds the depth with
  a band rather than predicting each copy (see ``top-large_mc_fanout``
  above).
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
  frames and no burst, ``make unit-sched`` by hand). Short frames near line
  rate need a burst of a few maximum frames, because each pop holds 9,236
  bytes until its length returns (see Missed targets for the rates this
  leaves below their setting). Clearing ``PFC_CTRL`` bit 1 lets an XOFF
  frame that is already requested go out before the XON frame.
- When the release path is congested, a port now waits between frames until
  its release queue has room for the next frame, which costs throughput
  instead of an underrun and is not counted.
- A priority is stuck for the watchdog only while a frame waits in its queue
  or return store, not while one waits in the in-flight window.
- A drain takes line time from the port's other priorities when it outlasts
  the tail of the frame read before it. In ``top-wd_storm`` the backlogged
  priority 0 keeps 94.6% of the line while priority 3 drains (99.97% alone).
  The read engine delivers every beat of a drained cell, so a drained cell
  takes four cycles in the small build where one would do. The test's bound
  (0.98 less the drained beats per cycle of the window, 82.5% in this run)
  follows the specification's rule and is loose, so it would also pass the
  earlier drain at 86.6%.
- The cells of a sent frame read just before a drained frame are released up
  to 67 beats (small build) or 19 beats (large build) before they are on the
  wire. The model accepts either XOFF state for such a group, and no test
  feeds a lossless group from a port that sends beside a drain.
- The specification gives no slowest drain rate, because the read engine's
  delivery time is not bounded, so the model frees drained cells between the
  earliest time and a latest time of its own (16 cycles per frame beside one
  beat per cycle, plus the port's sending time).
- Allocation refusals reach 30% when about one cell per link half is free
  (large build, ``make unit-alloc``), against 0.3% at about 13.
- The counter block holds a pending count per counter in flops and folds one
  into the counter RAM each cycle, so a counter read takes 6 cycles and waits
  for the first 160 cycles after reset. Counter reads see the events up to
  the sixth cycle before ``rvalid``.

Mutants
-------

Of the 36 deliberate faults in ``dv/mutants.tsv``, rows 7, 13, 23, 28 and 33
are proved equivalent by eqy on the small build only
(``scripts/prove_mutants.sh``, run by ``make mutants``). Rows 2 and 9 left the
table because their lines are gone, and rows 31 to 38 were drawn afterwards.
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
- The WRED decisions of random traffic are checked against a band of model
  depths around each frame, not exactly, because the specification bounds
  neither the enqueue nor the release delay against the stream beats.
- ``top-disc_alloc`` checks the accounting and the return of every cell, not
  each counter against the model, because the model cannot tell which frame
  runs out of cells. ``top-large_underrun`` cannot aim releases at colliding
  banks from the ports and relies on the rate of short frames.
- The pass bounds of ``top-dcqcn`` and ``top-large_dcqcn`` (each sender within
  50% to 150% of its fair share, the depth between the thresholds in at least
  60% of samples) come from a fluid model outside the project.
- The model puts every lossless group into XOFF while the free shared pool is
  empty (``top-pool_xoff``), but not yet for the two other port-wide causes
  of the specification, free descriptors below the port's headroom and more
  than ``REPL_XOFF`` copies waiting for replication. A test that reaches
  either would see an XOFF that the model does not expect.
- The ideal output-queued switch of the uniform tests sends every frame of
  a port in arrival order with no scheduler, takes a PFC request with no
  latency, and applies the XON check to the use of the same cycle.
- The top-level tests run one fixed seed in CI.
