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

- ``top-shaper_rates`` fails on two of its three rates on seed 1. A queue
  shaped to 10 Gb/s on a 25G port of the small build sends 10.093 Gb/s
  (+0.93%, within the 1% goal), and a queue shaped to 1% of 25G (0.25 Gb/s,
  ``SHAPER_RATE`` 0x6C80, burst 10,000 B, 64 B frames) sends 0.279 Gb/s
  (+11.4%). The third rate (4 Gb/s on a 10G port) is exact. The scheduler's
  own bench measures every rate within 0.03%, so the difference lies in how
  the top-level traffic meets the bucket (short frames with a burst close to
  the per-pop reserve of 9,236 bytes is the suspect); the cause is not found.
- ``top-shaper_port`` fails on seed 1: a port shaper of 12.5 Gb/s over two
  queues shaped to 10 Gb/s sends 12.854 Gb/s (+2.8%), and a queue at 5 Gb/s
  under a 20 Gb/s port shaper sends 5.15 Gb/s (+3.0%). A queue shaper alone is
  exact in the test of a shaped queue beside a DWRR queue. The cause is not
  found.
- ``top-dwrr_pause`` fails on seed 1: two DWRR queues with quanta 128 and 256,
  the first paused 16 times for 60 quanta, share the bytes started between the
  pauses 0.380 to 0.620 where the test expects 0.333 +- 0.04. The
  specification does not say whether a paused queue keeps its deficit while
  it is paused, so the test's expectation and the design's rule still have to
  be settled.
- ``top-wd_storm`` fails on seed 1: while priority 3 of port 1 drains, the
  backlogged priority 0 of the same port gets 86.6% of the line, where the test
  asks for 98%. A drained frame holds the start gate while its cells are read
  and released, so sending does not overlap it. The storm flag, count,
  interrupt, drain and restore checks of the test pass.
- ``top-wd_deadlock`` and ``top-wd_headroom`` fail on seed 1 on the model's
  side: the model releases a drained frame's cells only when the test
  settles it as drained, not when the block drains it, so the block's XON is
  reported as sent while the model still holds XOFF, and ``top-wd_headroom``
  also reports later frames as unknown. In ``top-wd_deadlock`` the loop holds
  with the watchdog off (no frame moved for 20,000 cycles, no drop), and with
  it every port fires once, drains 40 frames counted in ``WD_DROP`` and
  ``Q_WD_DROP[3]``, restores, and the new frames make all their hops.
- ``top-wred_curve`` fails on seed 1: at the held depth of 700 cells on the
  100% curve the block leaves frames unmarked whose draws the model puts just
  below the probability (draws 16,270 to 16,286), so the depth that the block
  used was lower than the model's band of depths around the frame. The depth
  age is specified as 4 to 16 cycles before the decision, and the test holds
  the depth by serving the queue while frames arrive, so the band is the
  likely side to fix. The marked fractions per point are not printed until
  the test passes its per-frame checks.

- ``top-large_mc_fanout`` fails in its queue-limit phase on seed 1: port 0
  sends 40 lossy multicast frames of 600 to 1,499 B to the 15 other ports,
  with ``QUEUE_LIMIT[8]`` at 120 cells and priority 1 paused on port 15. Port
  15 holds 156 cells in queue 8 where the model allows 119 to 136, copies
  that the model counts as dropped arrive on ports 5, 7, 10 and 13 (and one
  copy is reported as overtaking a copy that the model expected before it),
  and ``QUEUE_PEAK`` reaches 156 against the test's bound of 143 cells (one
  frame per ingress port above the limit). The limit is checked against the
  enqueued depth, which the specification lets pass the limit by the frames
  admitted and not yet enqueued, so both the model's band and the test's peak
  bound are narrower than the specification. The lossless and replication
  phases pass their checks.

- ``top-large_dcqcn`` fails on seed 1 on its queue-depth checks: eight DCQCN
  senders into one 100G port over 400,000 cycles, with PFC as the backstop,
  drop nothing, and every sender's mean rate over the second half lies within
  50% to 150% of the fair share (7.29 to 11.45 Gb/s against 12.50), but the
  port carries only 76.5 Gb/s, and the queue is between the marking thresholds
  (40 and 3,200 cells) in 50.5% of the samples (goal 60%) and above them in
  11.3% (goal at most 10%). The senders swing between the 0.1 Gb/s floor (at
  cycle 76,448 with 9,683 cells queued) and above their fair share, so the
  loop does not settle with the test's sender parameters. The three-sender
  run of the same test on the small build passes.
- ``top-large_uniform`` misses the throughput target on seed 1: with all 16
  ports at 100GbE sending lossless frames of 64 to 9,216 B to random
  destinations, measured over 100,000 cycles after 72,454 cycles of warm-up,
  the worst egress port reaches 90.20% of line rate and the mean 96.78% (goal
  99% on every port), with no loss and no underrun. Ports 3 and 7 sat idle for
  2,845 and 3,003 cycles while a frame received for them was waiting in the
  block, so the egress side, not the offered load, falls short. The pop
  latency behind busy descriptor pools (see below) is the first suspect; the
  cause is not found.

Missed targets
--------------

- The throughput target (uniform unicast, 99% of line rate on every port of
  the large build) is missed: worst port 90.20%, mean 96.78%
  (``make top-large_uniform``, listed under Failing tests).
- The marking target at held depths is met at unit level only
  (``make unit-admission``); ``top-wred_curve`` is listed under Failing tests.

Each cover point below is named in ``make coverage`` and was never hit by the
tests of ``make test``.

- ``cover-c_drop_repl``: only ``top-large_mc_fanout`` fills a replication
  queue, and the large build carries no coverage.

Weaknesses found by the unit tests and by reading
-------------------------------------------------

- Timing is not known for the assembled block. ``make synth`` elaborates
  ``krn_tm`` once, cuts out each unit, times it and times the top from the
  unit timing models. On this machine (23 GB, shared) the whole large top did
  not fit, the large ``krn_qm`` and ``krn_read_engine`` runs were stopped by
  the kernel for memory, and only ``krn_ingress`` (large, 66,475 cells, 2,073
  ps of slack), ``krn_csr`` (small, 179,642 cells, +1,544 ps), ``krn_sched``
  (small, 20,115 cells, +324 ps) and ``krn_pfc_ctrl`` (small, 4,545 cells,
  +1,568 ps) finished. The stamp pick of the queue manager, the link path of
  the read engine, the release crossbar state and the allocation grant to
  request path of the ingress were restructured without a finished timing
  run of their units. The release units' count read-modify-write, the
  admission request path (eligibility, prefix count, draw select and compare)
  and the WRED probability muxes are untimed.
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
- The scheduler's pause mask is one cycle late, so a frame popped in the cycle
  a pause begins is returned at the start gate.
- The pool order of admission rotates by one port every cycle whether or not
  that port asks, so with three of four ports competing the port after the
  idle one is first half of the time (``top-pool_rotation`` measures shares
  within 0.039 of equal with all four ports competing).
- A shaper with a burst smaller than one frame loses tokens in the cycles its
  queue waits, so its rate falls (0.19% below the setting at 10G with 1,000 B
  frames and no burst, ``make unit-sched`` by hand). Short frames near line
  rate need a burst of a few maximum frames, because each pop holds 9,236
  bytes until its length returns. Clearing ``PFC_CTRL`` bit 1 lets an XOFF
  frame that is already requested go out before the XON frame.
- When the release path is congested, a port now waits between frames until
  its release queue has room for the next frame, which costs throughput
  instead of an underrun and is not counted.
- With ``PFC_CTRL`` bit 0 clear, a received PFC frame counts as an XOFF for the
  watchdog's restore time if an earlier pause of that priority is still
  running. A priority is stuck only while a frame waits in its queue or
  return store, not while one waits in the in-flight window.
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
- The top-level tests run one fixed seed in CI.
