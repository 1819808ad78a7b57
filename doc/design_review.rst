Design review
=============

The plan of the block was reviewed before design work by reviewers who had no
part in it and who worked concrete cases through it. Each row below gives a
fault that a failing case can show, the fix now in the design, and the test or
run that covers it. You run a named test with ``make top-NAME`` or ``make
unit-NAME``, and the models and proofs with ``make model`` and ``make formal``.
Most top-level tests end with a drain, after which every queue depth and group
use must be zero and every cell free.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - One flow of 64 B frames through one sub-list. A new head needs a pool read of at least 3 cycles, so a singly linked sub-list gives one frame per 3 cycles, 72% of line rate.
     - high
     - Frame links are next-but-one. The crossing block keeps the head, its successor, the tail and the frame before the tail, and an enqueue writes the next entry of the frame before the tail.
     - ``unit-qm`` (one sub-list gives 0.504 frames per cycle against 0.465 needed), crossing-block model (``make model``), ``top-throughput`` (each port sending to the next)
   * - DR-2
     - 69 B frames on every port. Pop to start takes at least 10 cycles, so a window of four frames gives 0.40 frames per cycle against the 0.44 needed.
     - high
     - The in-flight window holds 16 frames, sized from the measured pop-to-start latency.
     - ``unit-read`` (line rate at 69 B with no underrun, and arrival to gate-ready at 69 B of 7.5 cycles on average and 13 at the 99th percentile), ``top-throughput``
   * - DR-3
     - 69 B frames on every port with one read grant per port per cycle. A port wins about 80% of the time against 15 others, which caps throughput near 91%, and long frames underrun.
     - high
     - Two read grants per port per cycle, 32 return lanes, rotating round robin per bank. Urgency only picks which cells a port requests.
     - ``unit-read`` (64, 69 and 9,216 B at 99.95% of line rate or better on every port in the large build, no underrun)
   * - DR-4
     - Releases at 0.88 cells per cycle per port into random banks. An in-order release queue per source saturates at 0.78, so the backlog grows and the buffer fills.
     - high
     - Each source issues up to two releases per cycle from a window of its four oldest pending releases.
     - ``unit-alloc`` (0.880 releases per cycle accepted per source, queue high-water 7 of 8)
   * - DR-5
     - A greedy match of 16 ports to 32 banks needs 16 dependent steps in one cycle, and a refused cell request discarded the frame.
     - high
     - A rotating two-bank offer per port, disjoint across ports. A refused port waits one cycle and never discards. The global reserve holds 5 cells per link half.
     - ``unit-alloc`` (every port granted in each cycle in which every port asks and every link half is ready, and the refusal rate near full printed), bounded single-allocation proof at depth 20 (``make formal``)
   * - DR-6
     - A WRED slope stored as an integer marks 7.3% instead of 10% at the midpoint of a common curve, and marks nothing for a small maximum probability over a wide span.
     - high
     - The slope is a 16-bit mantissa and a 5-bit shift, in three pipeline stages.
     - ``top-wred_curve`` (curve A rises to 10% over 4,000 cells, and each of its five points, the midpoint included, must lie within 1 point of the curve over 20,000 samples)
   * - DR-7
     - Headroom of 1,412 cells misses the PFC frame that waits behind a 9,216 B frame on our own egress, during which the peer sends 208 more cells of 69 B frames.
     - medium
     - Headroom is ceil((4 µs + maximum frame time + internal delay) x rate / 89 B) x 2 + 144, which is 1,486 cells at 100G.
     - ``top-incast_reverse_jumbo`` (3-to-1 in the small build with 9,216 B frames on the transmit of the congested ports, zero drops, and on seed 1 a peak headroom of 295 of 636 cells and 3 XOFF frames that waited behind a 9,216 B frame). Its earlier ``TX_FRAMES`` mismatch is CR-9. ``top-incast`` (3-to-1 in the small build) and ``top-large_incast`` (15-to-1, zero drops, peak headroom 582 of 1,486 cells) fail on any PFC drop.
   * - DR-8
     - A frame returned at the start gate by a pause is overtaken by a frame of the same queue popped behind it when the pause ends early.
     - high
     - While a queue has frames in the return store, every frame of that queue reaching the gate is returned behind them, and returned frames are served first.
     - ``top-dr8_order``, and the crossing-block model with the start gate and the return store at 4 and 2 descriptors (``make model``)
   * - DR-9
     - Multicast depths leak because one copy's release does not decrement the other copies' queues. A copy dropped after others were enqueued never releases its cells. Lossless multicast of short frames overruns replication.
     - high
     - Every release decrements its own copy's queue. Every copy's drop decision is made at the first cell. Lossless groups go XOFF on the replication backlog and on descriptors counted at fan-out.
     - ``top-mc_two_prios`` (copies to a paused and an unpaused port), ``top-mc_queue_limit`` (copies cut at a queue limit beside copies that leave), ``top-mc_bad_discard`` (depths and uses zero, every cell free after discards), ``top-repl_xoff`` (XOFF on copies that wait for replication), ``top-mc_lossless_flood`` (no drop)
   * - DR-10
     - Priority 4 moves from group 1 to group 0 while group 1 holds 800 cells. Later releases credit group 0, which underflows, and group 1 keeps 800 phantom cells.
     - high
     - The group is stored in the descriptor and carried by every release. The group map is shadowed and applied between frames.
     - ``top-mid_commit``
   * - DR-11
     - A reset while the egress is in mid-frame drops ``tvalid`` without ``tlast``, and the MAC appends the next frame to the fragment. The same happens on receive when ``tready`` rises in the middle of a frame.
     - high
     - A start-of-frame bit in ``tuser`` on both streams. The ingress discards until it sees one after reset, and the MAC aborts an open frame on a start-of-frame beat.
     - ``top-reset_rx``, ``top-reset_tx``
   * - DR-12
     - Two copies of one multicast cell released to one bank in consecutive cycles. The count read-modify-write loses one, and the cell is never freed.
     - medium
     - The release unit forwards its count to the next release of the same cell.
     - ``unit-alloc`` (back-to-back releases of one cell forwarded, and every cell free after the burst), bounded release proof at depth 13 (``make formal``). The proof shows that no cell is freed before its last copy, not that a cell is freed at all.

Second review
-------------

A second reading of the plan found the cases below. Each was checked against
the design and, where it held, the design was changed at its cause.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-13
     - With a dynamic limit, a group's shared plus headroom use can fall below the limit because the free pool grew, while its headroom is still full. XON is sent, the peer resumes, and at the next XOFF too little headroom is left, so lossless frames are dropped.
     - high
     - XON also needs the group's headroom use to be zero.
     - ``top-lossless_xon``
   * - DR-14
     - Re-served frames from the return store are returned again behind younger frames when they reach the gate while older returned frames are still stored, or when a new pause begins, so flow order breaks.
     - high
     - A returned frame keeps its place in the return store until it starts. After a new pause, serving starts again from the oldest entry, and only newly popped frames are added at the tail. The crossing-block model found two more orders that broke this rule (a later copy starting first, and a frame sent twice), so a re-served copy may start only while its entry is the oldest of its queue, and any other copy that reaches the gate is dropped as stale while its entry stays.
     - ``top-return_order``, ``top-return_reserve_order`` and ``top-return_stale_copy`` (the two orders that the model found, each reached in the small build), and the crossing-block model with the start gate (counterexamples before the fix, none after at 4 and 2 descriptors in ``make model``).
   * - DR-15
     - Short lossless multicast frames evaluated one destination per cycle back up in the ingress FIFO, where nothing raises XOFF, and the FIFO overflows.
     - high
     - Admission evaluates every destination of a frame in one pipelined pass, so the excess collects in the replication queue, where XOFF works.
     - ``top-large_mc_lossless_short`` (64 B lossless multicast at 100G from four ports to the 15 others with four destinations paused, where the first XOFF of every sender must come from the replication queue and no frame may be lost, then frames of 566 B, the shortest that the replicator takes at line rate). It was not run on the admission that takes one destination per cycle, so whether it fails on this fault is known only by reasoning. Its first run found the fault of CR-15. ``top-mc_xoff`` (lossless multicast from every port to all others with one port paused, XOFF sent by every sender and no loss), ``top-mc_lossless_flood`` (64 B lossless multicast at line rate, no drop) and ``top-mc_lossless_short`` (the body of the large test in the small build) run in the small build. Each output port of ``top-mc_lossless_flood`` gets exactly its line rate, so XOFF is not reached. None of the three can fail on this fault, because in the small build a 64 B frame takes at least 4 beats and its 3 destinations would take 3 cycles one at a time.
   * - DR-16
     - A multicast queue carries several priorities but was masked by one configured priority, so a paused priority could still start frames.
     - high
     - Each queue has a set of priorities (``QUEUE_PRIOS``), and the queue is blocked while any of them is paused, at the scheduler and at the start gate.
     - ``top-mc_two_prios``
   * - DR-17
     - A refresh requested shortly before the pause expires waits behind a maximum frame and reaches the peer after the pause has expired, so the peer sends into headroom that is already used.
     - high
     - The refresh interval is the smaller of the setting and the pause time less 147 quanta (one maximum frame and one PFC frame), counted from the start of each PFC frame.
     - PFC model (``make model``, 1,051,536 states and no error, and without the margin it finds the overflow), ``top-pfc_refresh``
   * - DR-18
     - A bad multicast frame is discarded after its cells were charged to the depth of every destination queue, and the per-copy releases of the discard decrement only one queue, so depths leak.
     - high
     - Queue depth is charged at enqueue, so a discarded frame never touches a queue depth, and a discard release frees the cell at once whatever its copy count.
     - ``top-mc_bad_discard``, ``unit-alloc`` (discard releases)

Review of the landed block
--------------------------

A later review of the block as built, against the requirements, found the
faults below. Each row names its failing case, the fix now in the design and
the test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR-1
     - The throughput target was measured with each port sending to the next, which has no contention, and the random-destination run measured its warm-up (worst port 86.95%).
     - high
     - The uniform test sends lossless traffic to random destinations, warms up until every port has reached its shared limit and sent XOFF, then measures 100,000 cycles and fails below 99% on any port or on any loss. The permutation test stays as a datapath figure.
     - ``top-large_uniform`` (passes on seed 1 with the PFC round in the window, worst port 99.99%, see the known issues on the draws of random destinations), ``top-uniform`` (small build)
   * - CR-2
     - Clearing the transmit enable of ``PFC_CTRL`` while a priority is in XOFF leaves the peer paused until its timer runs out.
     - medium
     - One PFC frame with every time zero is sent when the bit is cleared, then none until it is set again.
     - ``top-pfc_tx_disable`` (10G and 100G)
   * - CR-3
     - Clearing the receive enable lets running pause timers run out.
     - medium
     - Every running pause of the port ends in the next cycle.
     - ``top-pfc_rx_disable``
   * - CR-4
     - A pause timer ends up to one quantum early because its fraction runs freely, which is 16 cycles at 10G.
     - medium
     - Each priority's timer is loaded with the whole time and counts down by the quanta increment, so the pause lasts exactly ceil(T x 65,536 / ``QUANTA_INC``) cycles.
     - ``top-pfc_pause_exact``, ``unit-sched``
   * - CR-5
     - A ``PAUSE_TIME`` of 147 quanta or less makes the refresh interval zero, so PFC frames go back to back and data frames can starve.
     - medium
     - The refresh interval has a floor of 147 whole quanta of the port's quantum count (at least 146 quanta of time), and the specification says that a pause time below 294 quanta cannot cover a maximum frame.
     - ``top-pfc_short_pause``
   * - CR-6
     - A frame re-served from the return store is charged to its queue's DWRR deficit again, so a paused queue loses part of its share.
     - medium
     - Each frame is charged once, when it is popped. A paused queue keeps its deficit and takes no part in the refill until its pause ends.
     - ``top-dwrr_pause`` (share 0.339 against 0.340 from the rule), ``unit-sched``
   * - CR-7
     - A ``QUANTUM`` of zero starves its queue.
     - low
     - A quantum below 64 acts as 64.
     - ``top-quantum_zero``
   * - CR-8
     - Near the global reserve, the pool check in port order always admits the low-numbered ports first.
     - medium
     - The first port of the pool order advances every cycle.
     - ``top-pool_rotation`` (shares within 0.039 of equal, small build)
   * - CR-9
     - ``top-incast_reverse_jumbo`` read ``TX_FRAMES`` of port 2 as 13 against the model's 12.
     - low
     - The testbench read the counters while a jumbo frame was still on a transmit stream. The drain now waits until no transmit port is in mid-frame.
     - ``top-incast_reverse_jumbo``
   * - CR-10
     - Near ``QUEUE_LIMIT`` the block and the model disagree on which copies of 15-way lossy multicast are dropped.
     - low
     - The depth is charged per received cell for every admitted copy, so a copy waiting in the replicator or for a descriptor is already counted. The limit holds to within the cells each sending port has admitted and not yet counted (``QUEUE_LIMIT`` - 1 + C + 5 cells with one sender in the large build, counted on the receive side), and the model predicts each copy from the stated write and count times.
     - ``top-large_mc_fanout`` (peak 125 against the bound of 150, and the 34 frames that lost copies were predicted, one of them as uncertain)
   * - CR-11
     - The 8 cycles from the XOFF decision to the PFC frame request were stated as met by construction and never measured.
     - medium
     - A checker in the testbench watches admission's XOFF state and the PFC generator's request in every top-level test and fails above 8 cycles.
     - every top-level test (worst 0 cycles after the XOFF state changes in ``top-uniform`` and ``top-incast``)
   * - CR-12
     - No test drove a peer that ignores PFC.
     - medium
     - None needed in the design.
     - ``top-pfc_ignored`` (``DROP_PFC`` and the interrupt)
   * - CR-13
     - No test ran the buffer out of cells while frames were being written.
     - medium
     - None needed in the design.
     - ``top-disc_alloc`` (discards counted, every cell back)
   * - CR-14
     - A full release queue could hold back a started frame, which ``UNDERRUN`` counted as a gap.
     - high
     - A frame starts only when the port's release queue (256 entries) has room for all of its cells.
     - ``top-large_underrun``, and a bench of the release crossbar run by hand (38,620 of 100,000 cycles held before, none after)
   * - CR-15
     - The replication queue held 16 frames. Large build, 64 B lossless multicast at 100G from ports 0 to 3 to the 15 other ports, ``REPL_XOFF`` 16. At 0.40 frames a cycle the queue fills about 40 cycles after XOFF, long before the peer stops, and the writer then held the next frame end, so the receive FIFO overflowed and 922 frames of each sender were discarded in ``DISC_ALLOC``. Only 25,440 of 81,720 copies arrived.
     - high
     - The queue holds 1,024 frames in the large build, 16 in flops and the rest in a RAM that a frame bypasses while it is empty. The held and waiting copy counts are widened for a full queue. The interface specification gives the size and the time in which short multicast fills it.
     - ``top-large_mc_lossless_short`` (at most 7,770 copies waited, none lost)

Review of the shaper charge rule
--------------------------------

A rule that charges every frame its own length at the pop was written down
before any RTL and reviewed with worked cases. In the reviewed rule, the queue
manager offered the length of every queue's next frame ahead of the pop. The
rule that was built instead takes the length from the head that the stamp pick
chose, one cycle after the pop, and keeps both buckets of the pop shut in that
cycle.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - Two frames of one queue (60 B and 9,212 B) enqueued from two ingress ports with the same stamp. The offered length is taken from one choice of the oldest head and the pop from another, so if the tie order changes in between, the shaper is charged 84 bytes for a 9,236-byte frame and the error is never corrected.
     - medium
     - The length comes from the head that the pick of the pop chose, so the length charged and the frame popped cannot differ.
     - ``unit-qm`` (the length of every pop against the bench's reference frame, ties included)
   * - SR-2
     - One queue fed from two ingress ports, 60 B frames at 100 Gb/s. A re-compare of the stamps after each pop gives a bubble of two cycles, one pop per three cycles, 71.6% of line rate.
     - medium
     - No length is needed before a pop, so unshaped queues have no bubble. A shaped queue and a port with a port shaper wait exactly one cycle after each pop, which allows 42 bytes per cycle of 60-byte frames against the 39.06 of 100 Gb/s.
     - ``unit-sched`` (``line_100g_60``), ``unit-sched_short`` (queue and port shapers at 100 Gb/s)
   * - SR-3
     - A bucket at exactly zero pops a 9,236-byte frame at 100 Mb/s and reaches -9,235.96 bytes, below the stated bound of -(L - 1).
     - low
     - The bound is stated as at most one frame of its own length below zero.
     - ``a_debt_bounded`` in ``krn_shaper``, which ``unit-sched`` checks on every pop with frames up to the maximum length, and the shaper model of the top-level tests, which now allows the frame's own cost

Review of the queue depth rules
-------------------------------

The rules for the depth behind a WRED decision and for the queue limit with
per-cell charging were reviewed before they were built. Each row is a case
worked through the draft rule.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - QR-1
     - Two ingress ports each write a cell for one queue in each of the three cycles before a check, with the depth one below the limit. The draft bound, N x (F + 144) + 2 cells over the limit, is 2 cells short.
     - low
     - The bound is stated per sending port and includes up to 4 cells between the receive beat and the count for each of them.
     - ``top-queue_limit_two_senders`` (two and three senders at a limit in the small build, the peak of each round against the bound summed over the senders), ``top-large_mc_fanout`` (one sender, peak 125 against the bound of 150). The large build is not measured with two senders.
   * - QR-2
     - A 9,000 B lossy frame that ends bad counts its written cells until the discard, so 64 B frames of another port to the same queue are dropped at a limit of 20 cells although nothing in the queue will be sent.
     - low
     - None in the design. The specification states that cells of a frame discarded later count until 3 cycles after the discard.
     - ``top-queue_limit_discard`` (bad, oversize and cut frames near the limit in the small build, with the short frames of another port cut while the discarded cells count and kept after them, the peak, and the return of the cells). The case is listed in the known issues.
   * - QR-3
     - The draft gave no write delay, and a frame's first cell cannot follow a fixed delay because it waits for the admission answer, so a model is off by the answer latency on every short frame.
     - medium
     - The specification gave the write of a later cell as 2 to 6 cycles after its completing beat and the first cell as 2 to 6 cycles after the later of that beat and the decision. These write figures no longer enter the depth (see QR-5). The decision falls 8 cycles after the end of the first cell or 7 cycles after the end of the second, figures derived from the pipeline that the model uses.
     - ``top-wred_curve``, ``top-wred_drop``
   * - QR-4
     - The draft added 3 cycles from the release leaving the port to the depth, which Streams does not have, so a model built from one text is 3 cycles off against a block built from the other.
     - medium
     - The depth rule gives no release delay of its own. Streams stays the only statement, and the model counts a release from 4 cycles before to 5 cycles after the cell's last byte on ``tx_tdata``.
     - ``top-wred_curve``, ``top-wred_drop``
   * - QR-5
     - With 16 ports writing, a port whose two offered banks both have their link half owned by other ports is refused with the buffer nearly empty, so its writes slip by a cycle and the fixed write delay does not hold with other traffic.
     - low
     - The queue depth is charged when a cell enters the receive cell FIFO, or at the admission decision for the cells of the frame received before it, and no longer at the buffer write. A cell counts 5 cycles after its completing beat, or 4 cycles after a later decision, whatever the allocator does. A discarded admitted frame takes off every received cell. The shared-pool, group and headroom charges stay at the write. The assertions ``a_cell_after_beat`` and ``a_verdict_resolves`` hold the two pipeline steps, and the model counts each cell at the stated cycle.
     - ``top-wred_curve``, ``top-wred_drop``, ``top-queue_limit_edge``, ``top-mc_bad_discard``. No test refuses writes with 16 ports, because the large build was not run.

Review of the settings RAMs
---------------------------

The plan that moves the shadow copies, the register read path and the WRED
curves of ``krn_csr`` into RAMs was reviewed before the RTL was written. The
reviewed plan kept one settings RAM for all ports and put the ports into force
one after another. The rows below give each case that was worked through it,
with the outcome in the design as built. Rows marked none held in the plan and
were kept.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CS-1
     - A shadowed write and a plain write, with ``COMMIT`` taken in the cycle of the plain write's B handshake. The merged word must be in the settings RAM before the commit reads it.
     - none
     - None needed. The word is written in t + 3 of its write, and the first commit read is in t + 3 of the commit, after that B handshake.
     - ``unit-csr`` (commit taken in the cycle of a register write's response)
   * - CS-2
     - Writes that arrive during a commit, a shadowed one with its AW and W in the first cycles of the commit and a plain one in its middle.
     - none
     - None needed. A write waits until the B handshake of ``COMMIT``, so the shadow copies cannot change under the commit.
     - ``unit-csr`` (writes held by a commit)
   * - CS-3
     - Commits back to back, the second taken in the cycle of the first one's B handshake.
     - none
     - None needed. Each commit writes the spare curve bank and flips it.
     - ``unit-csr`` (commits back to back with new curves, the curve output checked in every cycle)
   * - CS-4
     - Reads of a shadowed setting, a plain setting, a counter and a global register with AR in t, t + 1 and in the middle of a commit. The plan did not say how many reads the read path holds.
     - none
     - The read path holds one read, and the next AR handshake follows the R handshake, as the specification now states.
     - ``unit-csr`` (reads during a commit)
   * - CS-5
     - A read of a word that reaches the settings RAM in the cycle the word is written back. The RAM wrapper returns the old word, but a register file that does not would give a mix of two words.
     - low
     - A read of a port waits through the command and write-back cycles of a write to that port, so it never meets a write of its word. A read with its AR handshake before t returns the old value, from t on the new one.
     - ``unit-csr`` (reads of a word in the cycles of its write, AR in t - 1, t and t + 1)
   * - CS-6
     - Reset in the middle of a commit, with part of the ports switched in the plan.
     - none
     - None needed. Every setting and every shadow copy returns to its reset value. A commit now takes effect in one cycle, so no part of it stays.
     - ``unit-csr`` (reset in the middle of a commit)
   * - CS-7
     - The plan took no write, global writes included, until one settings RAM for all ports was initialized in 4,096 cycles of the large build. Settings written at start-up would take effect after the receive ports are ready, so lossless frames would be classified with the reset map.
     - high
     - One settings RAM per port, all initialized in 256 cycles. Global writes are taken at once. Port-setting and ``COMMIT`` writes wait at most until cycle 256.
     - ``unit-csr`` (accesses from the first cycle after reset), ``top-csr_reset`` (a lossless group committed from the first cycle after reset is in force before ``rx_tready`` rises)
   * - CS-8
     - The definition of t did not cover a write held by the initialization or by an earlier write, so a ``COMMIT`` handshaken in cycle 5 after reset had the wrong cycle.
     - low
     - t is the latest of the AW and W handshakes, the B handshake of the previous write and, for port settings and ``COMMIT``, cycle 256.
     - ``unit-csr`` (``COMMIT`` in the first cycle after reset answered in cycle 342, and the cycle model that predicts every response from this rule)
   * - CS-9
     - Byte writes of ``PRIO_GROUP`` and ``GROUP_CTRL`` that make a group code above 4 or an alpha code above 9, and a write with no strobe.
     - none
     - None needed. The merged word is clamped and cut to the register's bits before it is written back.
     - ``unit-csr`` (byte strobes and clamps, random writes with any strobes)
   * - CS-10
     - A frame decided while the ports of the plan switch one after another meets the new set of its ingress port and the old settings of its destinations.
     - none
     - The plan's text disclosed it. The design as built has no such window, because every port takes its set in the same cycle.
     - ``unit-csr`` (the settings in force of every port against the model in every cycle), ``top-mid_commit``
   * - CS-11
     - Two ports swap a reserve of 8,000 cells. With the ports switched one after another, the reserves in force add up to both and the shared pool is empty for 129 cycles (small build), so every lossless group goes XOFF and lossy frames are dropped.
     - medium
     - Every port and ``GLOBAL_RESERVE`` switch in one cycle, and the pool delays ``GLOBAL_RESERVE`` to the registered reserve sums of the ports, so it is never computed from old and new settings together.
     - ``top-commit_reserve_swap`` (no XOFF change across the commit, and 8 on a copy of the tree without the delay in the pool), ``unit-csr`` (every port and ``GLOBAL_RESERVE`` switch in the same cycle)
   * - CS-12
     - The plan switched the curves of every port at once but ``WRED_EN`` port by port, so a queue could run with a new curve of zero and its old enable, and every lossy copy to it would be dropped.
     - medium
     - ``WRED_EN`` and the curves of every port take effect in the same cycle, and P follows within 16 cycles as before.
     - ``unit-csr`` (``WRED_EN`` and the curve output against the model in every cycle)
   * - CS-13
     - The text said that a frame is classified, admitted and charged with one set, but a frame whose first beat comes before the commit and whose decision comes after it is classified with the old map and admitted with the new limits.
     - low
     - The specification now gives the group from the first beat, the admission from the decision cycle and each cell's charge from its own cycle.
     - ``top-mid_commit`` commits while frames flow. ``top-commit_split_frame`` aims first beats and decisions at the two sides of 96 commits. Every frame takes the group of its first beat and the limits of its decision cycle, which the specification derives from the pipeline. ``top-commit_split_lossless`` alternates ``LOSSLESS``, a headroom and two minimum reserves instead of the map, and checks the class of the first beat and the bucket of each cell's write cycle.
   * - CS-14
     - The text named the cycle in which a port takes its set as the unpredictable draw, but the LFSR is loaded a cycle earlier.
     - low
     - The specification gives the load in t + 85 and the draws from the seed from t + 86.
     - ``unit-csr`` (``seed_load`` exactly in t + 85 with every seed), ``unit-admission`` (a frame decided in the cycle after a load draws 38,307 for the reset seed of port 0)
   * - CS-15
     - The cycle table of the plan's commit.
     - none
     - Replaced by the commit of the design as built, 86 cycles in both builds.
     - ``unit-csr`` (every response and every output against the cycle model)
   * - CS-16
     - A seed of zero at a commit.
     - none
     - None needed. The draw unit loads 1, as before.
     - ``unit-admission`` (random loads, one in eight with a seed of zero)
   * - CS-17
     - The description of ``COMMIT``, reserved bits, release to the group that took a cell, the PFC frame sent when a commit changes lossless priorities, and settings that are not shadowed.
     - none
     - None needed.
     - ``unit-csr``, ``top-mid_commit``, ``top-csr_reset``

Review of the single write merge
--------------------------------

The plan that merges a port-setting write once in the settings block, with
the settings in force loading the merged word, was reviewed while the RTL was
written. The rows below give each case that was worked through it and the
outcome in the design as built. CS-20 replaces the read timing given in CS-5,
whose rule that a read never meets a write of its word still holds.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CS-18
     - A port-setting read that waits for the initialization, beside a write to the same port taken in cycle 256. The merge read takes cycle 257 and the write-back 258, so the read reaches the RAM in 259 and returns the written value, although its AR handshake came long before t. The plan's rule, stated by the AR handshake, gave the old value.
     - low
     - The specification gives the value by the cycle in which the read reaches the RAM (the old value in t or earlier, the written value in t + 3 or later) and states that a read that waits for the initialization returns the writes of its port taken in cycle 256.
     - ``unit-csr`` (reads with AR in cycles 1, 5, 254 and 255 beside a write of the last port taken in cycle 256, of that port and of port 0, value and ``RVALID`` cycle checked, every response also against the cycle model)
   * - CS-19
     - The text put the RAM read of a port-setting read in the third cycle after the AR handshake and ``RVALID`` four cycles later, one cycle past the sixth cycle it also gave.
     - low
     - Register access counts from a, the cycle of the AR handshake. The RAM read is in a + 2, or in the first free cycle after it, and ``RVALID`` rises four cycles after the RAM read, in a + 6 without a wait.
     - ``unit-csr`` cycle model (every ``RVALID`` predicted from the rule)
   * - CS-20
     - A read with its AR handshake in t - 1 of a write of the same port meets the merge read in t + 1. It waits to t + 3 and returns the new value with ``RVALID`` in t + 7, where CS-5 gave the old value. Reads with AR in t and t + 1 answer one cycle earlier than before.
     - low
     - The busy cycles of a write are t + 1 and t + 2. The specification gives the new value from a = t - 1 on and the old value for a = t - 2 or earlier, for a read that waits for nothing else.
     - ``unit-csr`` (AR in t - 2 to t + 2 of a ``PRIO_GROUP`` write, for the same word, another word of the port and another port, value and ``RVALID`` cycle checked). The same cases fail on the RTL before the change.
   * - CS-21
     - Writes that change no word: an unmapped word of a port region, a write with no strobe, and a full-strobe write. The busy list did not say which of them occupy the RAM, or whether an unmapped port-region write waits for cycle 256.
     - low
     - A write of a listed port setting makes the RAM busy in t + 1 and t + 2 whatever its strobes. A write to an address of the region that lists no register answers SLVERR, leaves the RAMs free and waits for cycle 256 like every port-settings write. The specification says so.
     - ``unit-csr`` (read with AR in t - 1 beside a write with no strobe and beside a write of offset 0x018, ``RVALID`` cycle checked, and a write of offset 0x018 handshaken in cycle 1 and answered in 259 with SLVERR)
   * - CS-22
     - The single cut and clamp of the written word also feeds the settings in force. Applying an act-as rule there (``QUANTUM`` below 64, a zero ``LFSR_SEED``) would change the value read back.
     - low
     - None needed. The stored word is clamped only for the group code and the alpha code, on the whole written field, and then cut to the register's bits. ``QUANTUM`` and the zero seed keep their rules in the scheduler and the draw unit.
     - ``unit-csr`` (byte strobes and clamps, ``QUANTUM`` of 10 read back and in force as 10, ``LFSR_SEED`` of 0 read back as 0)
   * - CS-23
     - A plain register is merged against its RAM word instead of its own value in force, so a reset word that differs from the field's reset value would move unwritten bytes into force at the first byte write.
     - low
     - None needed. The reset words of the RAMs and the reset values in force both come from ``setting_reset``, and the package check compares both with the register tables of the model, per port and per queue.
     - ``unit-csr`` (settings functions, and after a reset one byte in a random lane of every plain register of every port, the settings in force against the model in every cycle)
   * - CS-24
     - ``COMMIT`` beside a register write (one cycle before, interleaved in both AXI orders, one cycle after, shadowed and plain, same and another port), back-to-back byte writes of one word, a write during a commit, reads during a commit, reset in a commit or in t + 1 to t + 3 of a write, and byte writes of the global registers beside reads.
     - none
     - None needed. Writes are taken one at a time, so a merge read never meets a commit read and the write port is never shared. The write-back enable comes from the command register, which is reset. The global registers keep their own merge, and the shared read value register takes them in a + 2 as before.
     - ``unit-csr`` (commit taken in the cycle of a register write's response, writes held by a commit, reads during a commit, reset in the middle of a commit, reset in t + 1 and t + 2 of a write with the word and the setting in force read back at their reset values, a byte of ``GLOBAL_RESERVE`` with AR in t and t + 1, random writes with any strobes)

Review of the commit class and charge rules
-------------------------------------------

The rules that give a frame its group and class at its first beat and charge
each cell by the settings of its write cycle were reviewed after they were put
into the specification. The cases were worked through the text first, and
``krn_adm_group``, ``krn_adm_decide``, ``krn_adm_pool`` and ``krn_pfc_tx`` were
read afterwards. The row marked none lists the cases that held.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CS-25
     - Small build, priority 1 in group 1 of port 0, lossy, with a static ``SHARED_LIMIT[1]`` of 300 and a ``MIN_RESERVE[1]`` of 1,000. Port 1 is paused for priority 1 until the group holds 1,200 cells (1,000 in the reserve, 200 shared). A commit sets ``MIN_RESERVE[1]`` to 0, the pause ends, and port 0 keeps sending at line rate into a queue that is shaped to half of it. A freed cell undoes the charge in reverse order, so every free takes the shared pool before the reserve, and the reserve use stays at 1,000 until ``SHARED_USE[1]`` reaches zero, which never happens while the queue stays busy. The group settles near 1,300 cells against a limit of 300 with no reserve, and the shared pool counts the 1,000 cells as free. A lossless group in steady XOFF keeps a lowered reserve in the same way.
     - medium
     - A freed cell leaves headroom first, then the minimum reserve while its use is above ``MIN_RESERVE`` in force, then the shared pool, then the reserve. The text, ``krn_adm_group`` (which takes headroom, shared and minimum in that order) and the model's ``release_cell`` change together. A raised reserve needs no change, because it is carved from the pool at once and the shared cells are freed first.
     - ``top-reserve_lowered`` drives the case with port 1 at 12.5G. After the old cells are freed, ``SHARED_USE[1]`` must equal ``QUEUE_DEPTH[1]`` of port 1 with the model's reserve use at 0, and ``DROP_SHARED`` of port 0 must rise. It passes on seeds 1 to 3 and fails on the admission RTL before the change.
   * - CS-26
     - Group 0 of port 0 holds its ``MIN_RESERVE[0]`` of 1,000 cells in a paused queue, group 1 of port 1 has an unused reserve of 500 cells, and group 2 of port 2 is lossy with a static limit of 0xFFFFF. A commit sets ``MIN_RESERVE[0]`` to 0 and port 2 floods. The text says a lowered reserve is given back only as its cells are freed, but the shared pool is computed from the reserves in force and grows by 1,000 cells in the apply cycle. Only the free cells less ``GLOBAL_RESERVE`` then bound it, so group 2 fills the buffer down to ``GLOBAL_RESERVE``, and the frames of port 1 that are below their reserve, which are never dropped for the shared limit, are written into the cells that ``GLOBAL_RESERVE`` keeps for frames in flight. A ``HEADROOM`` lowered below ``HEADROOM_USE`` and a group made lossy with cells in headroom open the same gap for as long as those cells are held.
     - low
     - The shared pool carves out, for each group, the larger of ``MIN_RESERVE`` in force and its reserve use, and for a group that is not lossless in force its ``HEADROOM_USE``. A lossless group keeps ``HEADROOM`` in force as now, because its headroom is freed first. ``reserve_sum`` in ``krn_adm_group`` is taken from the settings alone and changes with the text. With CS-25 the reserve excess is freed first, so the gap also closes sooner.
     - ``top-reserve_pool_gap`` drives the case with group 2 of ports 2 and 3 flooding. ``FREE_CELLS`` must not fall more than 48 cells in flight below ``GLOBAL_RESERVE``, and ``DISC_ALLOC`` must stay zero. It passes on seeds 1 to 3 and fails on the admission RTL before the change. The lowered ``HEADROOM`` is bounded instead by the steps in Lowering a reserve at run time of the interface specification. ``top-headroom_lower_steps`` follows them without loss, and ``top-headroom_pool_gap`` lowers it in one commit and loses lossless frames in ``DISC_ALLOC``. The group made lossy with cells in headroom is not tested.
   * - CS-27
     - Group 3 is lossless and in XOFF with 100 cells of a frame E in headroom. A commit makes it lossy, and 50 cells of a lossless frame F that straddles the commit go to the shared pool. A second commit makes group 3 lossless again, and F leaves through another queue before E. The text says a charged cell stays in its bucket, but the reverse-order rule takes F's frees from headroom, so ``HEADROOM_USE[3]`` reads 50 instead of 100 after F is freed, ``SHARED_USE[3]`` reads 50 more, and XON can come 50 frees earlier than a reading that releases each cell from the bucket that took it.
     - low
     - The text says that a commit moves no charged cell and that a freed cell is taken off its group's headroom use first, then its shared use, then its reserve use, whatever bucket it was charged to. The three uses add up to the group's cells and never go negative. ``krn_adm_group`` and the model's ``release_cell`` already release this way, because a free carries only the port and the group.
     - ``top-lossless_toggle_free`` (group 3 in XOFF with 40 shared and 100 headroom cells, made lossy while 52 lossy cells go to the shared pool, made lossless again, then its three queues released one at a time). ``SHARED_USE[3]``, ``HEADROOM_USE[3]`` and ``PFC_STATE`` are read after each queue has left, not after each frame, and equal the model (92 shared and 48 headroom cells once the 52 cells have left).
   * - CS-28
     - Group 1 is lossless and in XOFF with cells in headroom, and a commit makes it lossy. A later commit makes it lossless again while its shared use is past its limit. The XOFF and XON rules are given for lossless groups only, so the text does not say whether the group keeps its XOFF state while lossy, what ``PFC_STATE`` bit 9 reads then, or whether a group made lossless past its limit goes XOFF at the commit, because it "goes XOFF when its shared use reaches the limit" and the PFC frame time is counted from an admission decision. The PFC frame of the commit lists the current times, which depend on the answer. ``krn_adm_group`` clears XOFF with the ``LOSSLESS`` bit and sets it again as a level in t + 87. ``krn_pfc_tx`` sees the change of lossless priorities in t + 86 and the XOFF change in t + 87, so a frame taken in t + 87 lists the group's priorities with a time of zero and an XOFF frame follows right behind it, although the text says that PFC frames never go out back to back. The model's ``xoff_next`` agrees with the RTL.
     - low
     - The text states that a commit that makes a group lossy clears its XOFF state in t + 87 and that a group made lossless follows the XOFF rule as a level from t + 87. ``krn_pfc_ctrl`` passes the map and ``LOSSLESS`` to ``krn_pfc_tx`` one cycle late, in step with the XOFF state, so a commit that changes the lossless priorities sends one frame with the new priorities and their XOFF states. The sentence on frames back to back is limited to refreshes.
     - ``top-lossless_toggle_xoff`` (group 1 lossy at 92 cells against a limit of 90 in a paused queue, seven commits that set and clear ``LOSSLESS`` bit 1, ``PFC_STATE`` read in t + 85 to t + 87 and later, the PFC frames on ``tx_tdata`` against the model). ``krn_pfc_ctrl`` now passes the map and ``LOSSLESS`` to ``krn_pfc_tx`` a cycle late, in step with the XOFF state, so such a commit sends one XOFF frame, and the text says so. On a copy with the earlier ``krn_pfc_ctrl`` the test fails on seed 1 with 8 errors, a frame listing priority 1 with a time of zero starting in t + 88 and an XOFF frame starting 4 cycles later at each of the four commits that set the bit.
   * - CS-29
     - A frame of priority 1 without ECT is classified lossless, and a commit makes group 1 lossy before its decision, with ``WRED_EN`` bit 1 set and ``WRED_MAX[1]`` at 0 so that every draw hits. The class selects the checks, but the table of hit copies gives the outcome for a frame "of a lossy group" and "of a lossless group", so the frame is either dropped and counted in ``DROP_WRED`` or sent unchanged.
     - low
     - The table names lossy and lossless frames, by the class of the first beat. ``krn_adm_decide`` cuts no copy of a frame of the lossless class (``wred_cut``), so only the text changes.
     - ``top-wred_class_commit`` (a frame held across the commit is admitted and counted in ``ADMIT``, and only the 3 frames classified lossy after the commit are counted in ``DROP_WRED`` and ``Q_WRED_DROP[1]``).
   * - CS-30
     - A lossless group with a dynamic limit is in XOFF with cells in headroom, and the free shared pool grows so that its limit passes its shared use. The first paragraph of Admission and accounting sends a cell to headroom "for a lossless group in XOFF", while the shared pool paragraph sends it there only when the shared use has reached the limit or the free pool is empty, and Shadowed settings adds that the group must be lossless in force. The first two give different buckets here and for a group held in XOFF by descriptors or replication. The bullet in XOFF state seen from the ports that the shared use never passes the limit also holds only for a group lossless in force, because a group made lossy takes the cells of its straddling lossless frames into the shared pool past its limit.
     - low
     - The first paragraph gives the one rule (headroom only while the group is lossless in force and its shared use has reached the limit in force or the free shared pool is empty), and the bullet is limited to groups lossless in force. ``to_headroom`` in ``krn_adm_group`` already follows that rule. The model's charge rule was not read for this row.
     - ``top-headroom_limit_grows`` (a lossless group on a dynamic limit held in XOFF with its headroom full while the limit grows past its shared use, the outcome of every frame against the test's own rule, and the shared and headroom use against the model). A group held in XOFF by descriptors or replication, and the bullet on a group made lossy, are not tested for this row.
   * - CS-31
     - Cases that held. When a commit makes a group lossy while a frame of it classified lossless waits for its decision, the frame is admitted even past its shared, queue and descriptor limits and counted in ``ADMIT`` only, and its later cells go to the reserve or the shared pool. When a commit makes a group lossless with its shared use past the limit, frames classified lossy are dropped in ``DROP_SHARED``, cells of admitted lossy frames can go to headroom and fill it, and a lossless frame that then finds it full is dropped in ``DROP_PFC``. When a commit lowers ``HEADROOM`` below the headroom use, the cells stay, the next lossless frames are dropped in ``DROP_PFC`` until the use falls below the new value, and XON still waits for zero. When a commit raises a reserve while a frame is charged, the cells after it go to the reserve and the shared cells are freed first.
     - none
     - None needed beyond CS-25 to CS-30.
     - ``top-commit_split_lossless`` aims frames of groups made lossy and lossless at the two sides of commits and moves two reserves. ``top-headroom_lowered`` lowers ``HEADROOM`` below the headroom use of a group that stays lossless and checks the drops, the cells that stay and the frames admitted once the use falls below it. ``top-headroom_lower_steps`` and ``top-headroom_pool_gap`` lower ``HEADROOM`` below its use while the group's peer is paused, with and without the steps of the specification. No test makes a group lossless past its limit.
