Protocol models
===============

Two protocols decide whether the block keeps order and loses no lossless
frame: the PFC exchange between two link partners, and the pipeline of the
queue manager's crossing blocks. Both were model-checked in Murphi before their
RTL was written. You run them with ``make model``, which compiles each model
with rumur and a C compiler (``-O2 -mcx16``) and fails on any error, deadlock
or a run longer than five minutes.

PFC messages
------------

``model/pfc.m`` has partner A, which sends PFC frames and owns the lossless
buffer, and partner B, which obeys them, with two lossless priorities. Time
moves in ticks of one quantum at the high speed. At the low speed a quantum
passes every second tick, as with the fractional accumulator of the RTL. Sizes
are scaled down.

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
     - our maximum frame, the PFC frame, the delay and the peer's maximum frame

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
     - no error, 1,051,536 states, about 10 s
   * - Refresh interval ``REFRESH`` alone
     - headroom overflow: the refresh waits behind a maximum frame and B's pause expires first
   * - Margin of one maximum frame only
     - headroom overflow: B's timer runs out in the tick the refresh arrives
   * - Contents latched when the frame is requested
     - stale XOFF: an XON that arrives while a refresh waits is followed by the old XOFF

The first rule is the one the RTL uses, with a margin of 147 quanta. The model
leaves out the other link direction, more than two priorities, lossy
priorities and frame sizes other than one quantum and the maximum. That a
paused priority starts no frame is true by construction in the model, and in
the RTL it is covered by assertions and by ``top-pfc_latency``.

Crossing-block pipeline
-----------------------

``model/crossing.m`` follows one queue of one egress port fed by two ingress
ports, cycle by cycle: the sub-lists with next-but-one frame links, the head
and successor cache, the tail and the frame before it, enqueue and pop of one
sub-list in the same cycle, the pool read latency, the pool read arbiter
refusing reads in any cycle (standing for other egress ports), the in-flight
window and the arrival stamps. It checks that each frame is in exactly one
place, that descriptors in use match the sub-lists and the reads in flight,
that the descriptor popped is the next frame of its ingress port, that start
order holds per ingress port, and that everything drains.

The committed setting has four descriptors on the first ingress port and two
on the second, two window slots and a gate that starts every frame. It finds
no error in 76,168 states (about 75 s).

Writing the model settled these points, which the RTL follows:

- Each sub-list keeps an exact frame count, because with two link reads in
  flight the successor's index is not yet known and a length of two cannot be
  told from the index registers.
- Within a block, a pop comes first, then the returned link fills the first
  waiting slot, then the enqueue. A frame enqueued while the only frame is
  popped therefore becomes the head directly.
- A descriptor index is freed at its pool read, not at the pick.
- The pick ignores heads that still wait for their link read, so a younger head
  of another ingress port can go first, while order within a sub-list always
  holds.

With the start gate and the return store switched on, the model found two
faults in the return-store rule of the plan. In the first, two returned frames
were both re-served, a new pause returned the older copy, and the younger one
then started first. In the second, a frame was sent twice after a stale copy
restarted the serving. The rule was changed so that a re-served copy may start
only while its entry is the oldest of its queue, and any other copy that
reaches the gate is dropped as stale while its entry stays. With that rule, a
run cut to three and two descriptors found no error in its safety search. Its
liveness check did not finish in 420 s, so freedom from deadlock with pauses
is not shown. That run is not part of ``make model``. The order checks of
``top-dr8_order`` and ``top-return_order`` toggle pauses while a window holds
several frames of one queue, and neither has seen a frame out of order or sent
twice, but neither replays the two counterexamples step by step.
