Protocol models
===============

Two protocols decide whether the block keeps order and loses no lossless
frame. They are the PFC exchange between two link partners and the pipeline of
the queue manager's crossing blocks, and each has a Murphi model. You check
both with ``make model``, which compiles each model with rumur and a C
compiler (``-O2 -mcx16``) and fails on any error, deadlock or a run longer
than five minutes.

PFC messages
------------

``model/pfc.m`` has two link partners with two lossless priorities. Partner A
owns the lossless buffer and sends PFC frames, and partner B obeys them. Time
moves in ticks of one quantum at the high speed. At the low speed a quantum
passes every second tick, as with the fractional accumulator of the RTL. Sizes
are scaled down as in the table below.

.. list-table::
   :header-rows: 1

   * - Item
     - Model value
     - Stands for
   * - Pause time
     - 12 quanta
     - 1,000
   * - Refresh setting
     - 11 quanta
     - 990
   * - Maximum frame
     - 3 quanta
     - 9,216 B
   * - PFC frame
     - 1 quantum
     - 
   * - Link and response delay
     - 2 ticks
     - 
   * - Headroom (budget rule)
     - 9 quanta
     - A's maximum frame, the PFC frame, the delay and B's maximum frame

The model covers PFC frames in flight on the link (up to three), refresh before
expiry, a zero time racing a refresh on the wire, a speed change at any moment,
a PFC frame that arrives while B is in mid-frame, and A's PFC frame waiting
behind its own maximum frame. It checks that headroom never overflows, that no
stale XOFF follows an XON, that refresh runs while a priority is in XOFF, that
the peer can always resume every priority, and that no state is stuck.

.. list-table::
   :header-rows: 1

   * - Rule checked
     - Result
   * - Refresh interval min(``REFRESH``, ``PAUSE_TIME`` - (maximum frame + PFC frame)), contents taken when the frame starts
     - No error, 1,051,536 states, about 10 s
   * - Refresh interval ``REFRESH`` alone
     - Headroom overflow. The refresh waits behind a maximum frame and B's pause expires first
   * - Margin of one maximum frame only
     - Headroom overflow. B's timer runs out in the tick the refresh arrives
   * - Contents latched when the frame is requested
     - Stale XOFF. An XON that arrives while a refresh waits is followed by the old XOFF

The RTL uses the first rule with a margin of 147 quanta and a floor of 147
quanta, so its interval is max(147, min(``REFRESH``, ``PAUSE_TIME`` - 147))
whole quanta of the port's quantum count, which can end up to one quantum
early. The model leaves this floor out as a simplification.
With the model's pause time of 12 quanta and margin of 4, the interval is 8
quanta, so a floor at the margin would never apply. In the RTL the floor
applies only when ``PAUSE_TIME`` is below 294 quanta or ``REFRESH`` is below
147, and the model does not check those settings. The model also leaves out
the other link direction, more than two priorities, lossy priorities and
frame sizes other than one quantum and the maximum.

In the model a paused priority starts no frame by construction. In the RTL
the assertion ``a_no_start_paused`` of ``krn_egress_gate`` checks in every
cycle of every top-level test that the start gate starts no frame while a
priority of its queue's ``QUEUE_PRIOS`` set is paused and not drained by the
watchdog. It does not time the path from the received PFC frame to the gate.
That is checked at the ports by the scoreboard of every top-level test, which
fails when a frame starts while a priority of its queue's set is paused, from
12 cycles after the last beat of the PFC frame on ``rx_tdata`` until the pause
ends, less an allowance for the fixed-point timer. ``top-pfc_latency`` also
prints the latest start of a paused priority after the PFC frame and fails
above 12 cycles.

Crossing-block pipeline
-----------------------

``model/crossing.m`` follows one queue of one egress port, fed by two ingress
ports, cycle by cycle. It contains these parts:

- the sub-lists with next-but-one frame links,
- the head and successor cache,
- the tail and the frame before it,
- enqueue and pop of one sub-list in the same cycle,
- the pool read latency,
- the pool read arbiter, which can refuse reads in any cycle and stands for
  the other egress ports,
- the in-flight window,
- the arrival stamps, equal for frames that both ingress ports enqueue in one
  cycle,
- the stamp pick with its round-robin pointer for equal stamps,
- the scheduler's test of whether the queue holds a frame, and the pop hold
  (``pop_hold``),
- the start gate, where a pause can begin or end in any cycle and the window
  head can wait for its cells for any number of cycles,
- the return store, served again from its oldest entry after each pause.

The model checks that each frame is in exactly one place, that descriptors in
use match the sub-lists and the reads in flight, that the descriptor popped is
the next frame of its ingress port, that start order holds per ingress port,
that every re-served copy in the window still has its entry in the return
store, and that the queue empties once arrivals and pauses stop.

At every pick it also checks stamp order across the ingress ports. The popped
frame must carry the oldest stamp among all frames of the queue enqueued
before the pick, on both ingress ports, including frames whose stamp is still
in a link read. When both ports hold a frame of that stamp, the winner must be
the first port in round-robin order after the port of the last pop, which is
the pointer the RTL's pick keeps. With the pop hold, every sub-list that holds
a frame must also have its head known at the pick.

For the settle check, the model can stop arrivals and pauses in every state it
reaches. From then on every pool read is granted, every frame at the gate has
its cells, and the scheduler pops or serves the queue whenever the window has
room. While frames are left, at most four cycles in a row may pass without a
start (``SettleLimit``). A single frame spends four cycles between the stop
and its start (pick, pop, pool read and window entry), so a limit of three
fails. The pop hold needs no larger limit, because a head waits only while the
read of the frame popped before it is in flight, and that frame starts within
the limit. Because the stop can come in any state, a pass also shows that the
queue can empty from every state and that no state is stuck. Rumur's own
liveness check is not used, because its final search runs on one thread and
did not finish in 420 s with pauses, even at three and two descriptors.

``make model`` runs the model with four descriptors on the first ingress port
and one on the second, three window slots, three return-store entries, and the
start gate with pauses. The window needs three slots, because a head is
unknown only after two pops of its sub-list in a row, and a third pick must
then be in flight before the read returns. With two slots the stamp check
passes even on the faulty pick. The second port keeps one descriptor to hold
the run within the limit. Two reductions keep the run short, and both merge
only states that behave alike. Inputs that cannot change the next state are
left out of a cycle (a read grant with no read waiting, for example), and a
pause is recorded only while a frame is in the window, because only the frame
at the gate sees it. The constant ``OldestOnly`` selects the return-store rule
and ``PopHold`` the pop rule. The results are in the table below, measured
with ``make model`` on two threads.

.. list-table::
   :header-rows: 1

   * - Rule
     - Result
   * - A re-served copy starts only while its entry is the oldest of its queue, any other copy is dropped as stale while its entry stays, and a copy returned by a pause restarts the serving from the oldest entry (``OldestOnly`` 1). The queue holds a frame while its sub-list counts exceed the pick pending on it, and the pop is held while a head the pick needs waits for its link (``PopHold`` 1). These are the RTL's rules.
     - No error, 540,247 states, about 65 s
   * - Any copy starts at an open gate and is returned at a pause (``OldestOnly`` 0)
     - Start order broken, and a copy left in the window after its frame started
   * - As the first rule, but a copy returned by a pause leaves the serving where it stands
     - The settle check fails, because the returned entry is never served again
   * - The queue holds a frame while a head is known, there is no pop hold, and the pick skips heads that wait for their link (``PopHold`` 0)
     - Stamp order broken. A younger head of the second ingress port is popped while the first port's head waits for its link

The second rule fails in two ways. In the first, two returned
frames are both re-served, a new pause returns the older copy, and the younger
one then starts first. In the second, a stale copy is returned by a pause and
restarts the serving, so two copies of the oldest entry reach the window and
the second is left there after the frame starts. The third row is a fault put
in by hand to show that the settle check fails on a queue that hangs.

The fourth rule fails in six cycles. The first ingress port enqueues frames
a, b and c in three cycles, and the second port enqueues x in the fourth,
while a is popped and the scheduler pops again. In the fifth cycle b is
popped, which leaves c's link in the pool read of a, and the scheduler pops a
third time because x is known, so in the sixth cycle the pick sees only x and
takes it ahead of the older c. ``top-stamp_order_burst`` is the top-level test
for this counterexample.

The RTL follows these rules of the model:

- Each sub-list keeps an exact frame count, because with two link reads in
  flight the successor's index is not yet known and a length of two cannot be
  told from the index registers.
- Within a block, the pop comes first, the returned link then fills the
  first waiting slot, and the enqueue comes last. A frame enqueued while the
  only frame is popped therefore becomes the head directly.
- A descriptor index is freed at its pool read, not at the pick.
- The scheduler counts a queue as holding a frame while its sub-list counts
  exceed the pick pending on it. ``pop_hold`` stops a pop of the queue while a
  sub-list that holds a frame waits for the link of its head, or, with a pick
  pending, while a sub-list of two or more frames waits for the link of its
  successor. The scheduler then waits and pops no lower queue in its place.
- The pick considers only known heads. Because of the hold, every sub-list
  that holds a frame has its head known at the pick, so the oldest stamp of
  the queue always goes first.

The model leaves out these parts of the design:

- Queues, priorities and egress ports beyond one each. A pause stands for any
  paused priority of the queue's set, and the choice of other queues (strict
  order, DWRR and shapers) is a free input of each cycle. The model therefore
  does not show that a held queue keeps a lower queue from being popped in
  its place.
- Ingress ports beyond two, descriptors beyond four and one, and window slots
  and return-store entries beyond three. The RTL's window holds 16 frames in
  the large and small builds and 8 in the reduced build.
- A second sub-list of more than one frame. Two pops of one sub-list in a
  row, links in flight and the hold arise only on the first ingress port, and
  the second port's frame is always a known head.
- The cycle in which the return store reads a served copy. In the model the
  copy enters the window in the cycle of the serve.
- The slot numbers of return-store entries. A copy is matched to its entry by
  ingress port and sequence number, so a wrap of the RTL's slot count is not
  covered.
- The PFC watchdog's drain at the gate, release room, PFC insertion and frame
  lengths.
- The rule that a paused queue is neither popped nor served. The model may
  pop or serve it while paused, which only adds behaviour.
- Starvation after the stop. The settle check grants every pool read and
  buffers every frame, so reads refused for other egress ports, other queues
  that keep winning, continued arrivals and cells that never arrive are not
  covered.

The order checks of ``top-dr8_order`` and ``top-return_order`` toggle pauses
while a window holds several frames of one queue. Neither has seen a frame out
of order or sent twice, but neither replays the two counterexamples step by
step.

``top-return_reserve_order`` and ``top-return_stale_copy`` are directed
replays of the two counterexamples at the ports of the small build. Each makes
40 runs. A frame of another queue is held on transmit port 1 while frames of
queue 3 wait behind it in the window, their priority is paused, and they are
returned at the start gate when the held frame ends. A zero time then ends the
pause, and the re-served copies meet short pauses at offsets that change from
run to run.

- ``top-return_reserve_order`` returns two frames and sends one pause of 1 to
  3 quanta 0 to 19 cycles after the zero time, to return the re-served older
  copy while the younger one is in the window (the first counterexample).
- ``top-return_stale_copy`` returns three frames and sends pauses of 1 and 2
  quanta, so that the first returns the oldest re-served copy and the second
  meets a stale copy at the gate (the second counterexample).

Both check order per (ingress, egress, queue) and single delivery, and fail
when no run returns a re-served copy. They replay the sequence of events, not
the model's cycles. Because they watch only the ports and ``RETURNED``, they
do not show that a run reached the exact state of its counterexample. The
test plan gives no result for either test.
