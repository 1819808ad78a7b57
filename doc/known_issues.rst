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

- ``top-large_mc_fanout`` expects a lossy multicast frame to be dropped whole
  when one of its destination queues is past ``QUEUE_LIMIT``. The interface
  specification drops only the copies for the full queues, as the block does,
  so the test and the model must follow it.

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
replicator holds a frame end back while the next frame closes, which needs
exhausted descriptors, and ``top-desc_exhaust`` reaches that state but fails
for the reason given above. The other 25 rows were killed by their tests when
last run. The proof of row 23 takes about 5 minutes.

Verification gaps
-----------------

- The two counterexamples of the crossing-block model (a later re-served copy
  starting first, and a frame sent twice) are not replayed as directed tests.
  ``top-dr8_order`` and ``top-return_order`` toggle pauses over a window of
  one queue's frames and check order and single delivery, which covers them
  only at random. The PFC model's refresh-margin counterexamples are the case
  of ``top-pfc_refresh``, and its stale-XOFF counterexample is checked by the
  scoreboard in every PFC test rather than by a test built for it.

- The incast tests send no reverse jumbo traffic, so the case behind DR-7 is
  only partly exercised.
- The throughput tests send each port's traffic to the next port, not to
  random destinations.
- No test reaches ``DROP_REPL``, ``DROP_WRED`` or a 15-way multicast in the
  large build, and no test drives a lossless group to XOFF under multicast
  pressure.
- The 8-cycle figure from the XOFF decision to the PFC frame request is met by
  construction (3 cycles in admission, 1 in PFC control) but cannot be
  separated from the receive and transmit delays at the ports, where the worst
  case seen from a cell's last beat to the PFC frame is 16 cycles.
- The top-level tests run one fixed seed in CI and have no coverage
  collection yet.

