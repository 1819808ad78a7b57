Known issues
============

Each line names a missing feature, a missed target, a failing test or a known
weakness, with its reason. A test named under Failing tests is still run by
``make test``. It is expected to fail until the issue is fixed, and a listed
test that passes fails the run so that the list stays current.

Features not built yet
----------------------

- The replication thresholds of multicast are fixed (XOFF above one waiting
  copy per port, full at two per port) because no register holds them.
- WRED and ECN marking decisions are not built. Admission answers with no mark,
  so the ECN editor in the egress never edits, and ``DROP_WRED`` and
  ``ECN_MARK`` stay zero.
- Shapers and the PFC watchdog are not built. Their registers hold their values
  and have no effect.
- The RAM wrapper has no mapping to the PDK's memory macros, so ``make pnr``
  can only take units without large memories, and no unit has been through
  layout. ``make synth`` replaces the large RAMs by black boxes with assumed
  timing.

Failing tests
-------------

- ``top-incast_reverse_jumbo`` ends with ``TX_FRAMES`` of port 2 at 13 where
  the model predicts 12, on seed 1. Every frame is delivered in order, no
  lossless frame is dropped, and the PFC checks of the test pass. Whether the
  model or the block miscounts has not been found yet.
- ``top-large_mc_fanout`` fails in its queue-limit phase on seed 1. Port 0
  sends 40 lossy multicast frames of 600 to 1,499 B to the 15 other ports,
  with ``QUEUE_LIMIT[8]`` at 120 cells and priority 1 paused on port 15. The
  block drops copies for port 13 that the model expects and sends copies that
  the model counts as over the limit, port 15 holds 154 cells in queue 8
  where the model allows 117 to 131, and ``DROP_QUEUE`` is 32 where the model
  allows 33 to 34. The frames that reach the queues are delivered in order.
  The interface specification lets a queue exceed its limit by the frames
  admitted and not yet enqueued, and the model's band near the limit is
  narrower than that, so the model is the likely side to fix. The lossless
  and replication phases of the test pass their checks.

Missed targets
--------------

Each cover point below is named in ``make coverage`` and was never hit by the
tests of ``make test``.

- ``cover-c_drop_wred`` and ``cover-c_wd_drop``: WRED and the PFC watchdog are
  not built.
- ``cover-c_disc_alloc``: no test runs the buffer out of cells while frames are
  being written.
- ``cover-c_drop_pfc``: no test drives a lossless group past its headroom,
  because every peer model honours PFC.
- ``cover-c_drop_repl``: only ``top-large_mc_fanout`` fills a replication
  queue, and the large build carries no coverage.

Weaknesses found by the unit tests and by reading
-------------------------------------------------

- Timing is known for five units only (``make synth``, doc/timing.rst):
  ``krn_sched``, ``krn_cell_alloc``, ``krn_ingress``, ``krn_pfc_ctrl`` and
  ``krn_mc_repl`` meet 3.125 ns at the slow corner before placement, against
  assumed RAM figures of 400 ps clock to data and 100 ps setup. ``krn_csr``
  did not finish synthesis in 42 minutes, and ``krn_admission``, ``krn_qm``,
  ``krn_cell_buffer``, ``krn_egress`` and ``krn_read_engine`` were not timed.
  These paths are still likely to exceed one 32-bit add per stage: the stamp
  pick of the queue manager, the link path of the read engine, the release
  crossbar and the admission XON compare. Three paths run from a unit input to
  a unit output in one cycle and will take both neighbours' budgets once the
  units are joined: ``window_free`` to ``pop_valid`` in ``krn_sched``, the
  allocation grant to the next request in ``krn_ingress``, and ``port_cfg`` to
  ``pfc_frame`` in ``krn_pfc_ctrl``.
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
  matched only in part by ``a_one_owner``.
- The crossing-block model checks the queue manager without pauses in 76,168
  states. With the start gate and return store enabled it was cut to 3 and 2
  descriptors; its safety search found no error, and its liveness check did
  not finish in 420 s, so freedom from deadlock with pauses is not shown.
- Frames whose fault shows after their first cell (bad flag, oversize, a cut
  by a new start of frame) were already admitted and are counted in ``ADMIT``
  as well as in their discard counter.
- IPv6 extension headers are not parsed, so a CNP behind one is not detected.
- Between a frame's admission and its first charged cell, a port's next frames
  do not see it against their group's limits, so a group can pass its limit by
  a few short frames.
- A ``PAUSE_TIME`` of 147 quanta or less makes the refresh interval zero, so
  PFC frames are sent back to back while a priority is in XOFF.
- Clearing ``PFC_CTRL`` bit 1 while a priority is in XOFF sends no XON, so the
  peer stays paused until its timer expires. Clearing bit 0 lets running pause
  timers run out rather than clearing them.
- A pause timer can end up to one quantum early, because the fractional
  accumulator runs freely.
- A ``QUANTUM`` of zero starves its queue.
- Frames re-served from the return store are charged to their queue's DWRR
  deficit again, so a queue that was paused gives up some of its share.
- The scheduler's pause mask is one cycle late, so a frame popped in the cycle
  a pause begins is returned at the start gate.
- ``UNDERRUN`` also counts gaps caused by a full release queue, not only late
  cell reads.
- Allocation refusals reach 30% when about one cell per link half is free
  (large build, ``make unit-alloc``), against 0.3% at about 13.

Mutants
-------

Of the 30 deliberate faults in ``dv/mutants.tsv``, rows 7, 13, 23 and 28 are
proved equivalent by eqy on the small build only (``scripts/prove_mutants.sh``,
run by ``make mutants``). Row 30 is waived: its fault only shows when the
replicator holds a frame end back while the next frame closes. With lossy
frames now dropped for descriptors, that needs lossless frames waiting for
descriptors or a multicast frame with more copies than cycles per frame, which
only the large build reaches. Row 30 was run against ``top-mc_xoff``,
``top-mc_two_prios``, ``top-mc_lossless_flood``, ``top-mc_bad_discard``,
``top-desc_drop``, ``top-desc_exhaust`` and ``top-uniform`` by hand and
survived every one. The other 25 rows were killed by their tests when
last run. The proof of row 23 takes about 5 minutes.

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
- The throughput tests send each port's traffic to the next port. With random
  destinations (``top-uniform``, ``top-large_uniform``) the shared limit is
  never reached, so PFC does not act, and the worst egress port reaches
  86.95% of line rate in ``top-large_uniform`` (a measure, not the target).
- The reverse jumbo frames of ``top-incast_reverse_jumbo`` are lossy and run
  on the small build only, and the test is listed as failing above.
- The 8-cycle figure from the XOFF decision to the PFC frame request is met by
  construction (3 cycles in admission, 1 in PFC control) but cannot be
  separated from the receive and transmit delays at the ports, where the worst
  case seen from a cell's last beat to the PFC frame is 11 cycles for a later
  cell and 21 cycles for a first cell on seed 1 (``make top-pfc_latency``).
- The top-level tests run one fixed seed in CI.

