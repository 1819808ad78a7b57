Karnal-TM interface specification
=================================

Karnal-TM is a store-and-forward, shared-buffer traffic manager. You connect one
AXI4-Stream receive port and one transmit port per Ethernet MAC, an AXI4-Lite
master for configuration and counters, one clock and one reset. Frames enter
with their forwarding result in ``tuser``, are cut into 64-byte cells, are
stored in a banked cell buffer and leave on the transmit stream of every
destination port, scheduled per port by priority and protected by PFC.

Builds
------

The top module ``krn_tm`` has one parameter, ``Cfg`` of type
``krn_pkg::krn_cfg_t``. Two builds are shipped, each with its own file list.

.. list-table::
   :header-rows: 1

   * - Field
     - Large (``rtl/large.f``)
     - Small (``rtl/small.f``)
   * - Ports (``num_ports``)
     - 16
     - 4
   * - Stream data width (``port_data_bits``)
     - 512 bits
     - 128 bits
   * - Cell size, cells, banks x rows
     - 64 B, 131,072, 32 x 4,096
     - 64 B, 16,384, 8 x 2,048
   * - Frame descriptors per ingress port
     - 8,192
     - 4,096
   * - Replication queue per ingress port
     - 1,024 frames
     - 16 frames
   * - Queues per egress port
     - 8 unicast, 4 multicast, 1 CNP
     - same
   * - Priorities, lossless groups
     - 8, up to 4
     - same
   * - Frame length on the wire
     - 64 to 9,216 B
     - same
   * - In-flight window, prefetch buffer
     - 16 frames, 32 cells
     - same
   * - Counter width
     - 40 bits
     - same

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 320 MHz target
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``rx_tdata[p]``
     - in
     - ``port_data_bits``
     - Receive data of port p, byte i in bits 8i+7..8i
   * - ``rx_tkeep[p]``
     - in
     - ``port_data_bits/8``
     - Byte enables, contiguous from byte 0, partial only on the last beat. Bytes whose enable is clear are not part of the frame, and their ``rx_tdata`` is ignored
   * - ``rx_tlast[p]``, ``rx_tvalid[p]``, ``rx_tready[p]``
     - in, in, out
     - 1
     - Frame end and handshake
   * - ``rx_tuser[p]``
     - in
     - ``num_ports + 5``
     - Bit 0 start of frame, bit 1 bad frame (last beat), bits 4..2 traffic class and bits ``num_ports+4``..5 destination bitmap (first beat). Bit 1 is read on the last beat only, and the class and bitmap on the first beat only. Their values on other beats are ignored
   * - ``tx_tdata[p]``, ``tx_tkeep[p]``, ``tx_tlast[p]``
     - out
     - as receive
     - Transmit data of port p
   * - ``tx_tvalid[p]``, ``tx_tready[p]``
     - out, in
     - 1
     - Handshake
   * - ``tx_tuser[p]``
     - out
     - 1
     - Start of frame, on the first beat of every frame
   * - ``s_axil_*``
     - 
     - 18-bit address, 32-bit data
     - AXI4-Lite slave with AW, W, B, AR and R channels, ``awprot`` and ``arprot`` ignored
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` non-zero

Streams
-------

The streams carry no FCS. The MAC checks and strips it on receive and flags a
bad frame with ``tuser`` bit 1 on the last beat. On transmit it appends the FCS.
A wire frame of N bytes is N-4 bytes on the stream, and a frame on the stream
is 60 to 9,212 bytes long.

Every frame starts with a beat that has the start-of-frame bit set. The bit on
the transmit stream lets the MAC abort a frame that a reset left open. After a
reset the block discards receive beats until it sees a start-of-frame beat. A
start-of-frame beat that arrives while a frame is still open ends the open
frame as a discard.

The destination bitmap and the traffic class are taken from the first beat. A
frame with one destination bit is unicast and goes to unicast queue ``tc`` of
that port, or to the CNP queue when it is a CNP (UDP destination port 4791 and
BTH opcode 0x81, over IPv4 or IPv6, behind zero, one or two VLAN tags). A frame
with two or more destination bits is multicast and goes to multicast queue
``TC_MCQ[tc]`` of every destination port, taken from the ingress port's
settings. Its cells are written once and freed after the last copy is sent.

The frame's priority comes from the DSCP of an IPv4 or IPv6 header when the
port trusts DSCP, otherwise from the PCP of the outer VLAN tag (0x8100 or
0x88A8), otherwise from the port's default priority. The priority selects the
frame's group through ``PRIO_GROUP``. Groups 0 to 3 are lossless when their bit
in ``LOSSLESS`` is set, and group 4 is always lossy.

CNPs carry congestion feedback, and PFC must not hold them back. With its reset
``QUEUE_PRIOS`` (see `Port settings`_), the CNP queue is not blocked by a
received pause. Keep ``QUEUE_PRIOS[12]`` empty, and give CNPs a priority that
is not in a lossless group through the PCP or DSCP that the hosts set and
``PCP_MAP`` or ``DSCP_MAP``. A CNP of a lossless priority would be charged to
that group and would be paused at the sending peer while the group is in XOFF.

Frames with EtherType 0x8808 are MAC control frames, which the block consumes
and never forwards. A control frame is good when it is addressed to
01-80-C2-00-00-01, is at least 60 stream bytes long and is not flagged bad.
When ``PFC_CTRL`` bit 0 is set, a good frame with opcode 0x0101 (PFC) loads the
pause timer of every priority whose class-enable bit is set. A good frame with
opcode 0x0001 (802.3x PAUSE) loads all eight timers when the port is in
link-pause mode, whatever ``PFC_CTRL`` bit 0 holds, and is dropped otherwise.
A control frame is judged by these rules alone, so its destination bitmap and
a length over 9,212 stream bytes do not matter. One that is cut by a start of
frame is dropped as bad and counted in ``CTRL_DROP``. Each control frame is
counted once.

.. list-table::
   :header-rows: 1

   * - Control frame
     - Counted in
   * - Good PFC frame, also when ``PFC_CTRL`` bit 0 is clear
     - ``PFC_RX`` of every priority whose enable bit is set
   * - PAUSE frame that was acted on
     - ``PAUSE_RX``
   * - Every other control frame (bad, short, wrong destination, other opcode, an empty class-enable vector, or a PAUSE frame outside link-pause mode)
     - ``CTRL_DROP``

A received time of T quanta pauses its priority for exactly
ceil(T x 65,536 / ``QUANTA_INC``) cycles, which is T x 512 bit times at the
port speed rounded up to a whole cycle. The count starts afresh with every
frame and honours the full time from the end of the frame. Frames of the
priority start again no earlier than that many cycles after the last beat of
the PFC frame on ``rx_tdata``. The count starts in cycle L + 5, where L is the
cycle of that last beat. At 10G (``QUANTA_INC`` 4,000) a quantum is
16.384 cycles, and a time of 100 quanta pauses for 1,639 cycles. A time of zero
unpauses at once. A speed change while a priority is paused times the
remaining quanta at the new speed from the next cycle. When you clear
``PFC_CTRL`` bit 0, every running pause of the port ends in the next cycle,
including one loaded by a PAUSE frame.

While ``PFC_CTRL`` bit 1 is set and admission puts one of the port's lossless
groups into XOFF or back into XON, the block requests a PFC frame on that port
that lists the group's priorities with the new state. The request comes no
later than 8 cycles after the first cycle of the new state. The frame itself is
sent between data frames, ahead of the next data frame, so it waits for the end
of a data frame that is already on the port. No bound is given from the request
to the frame's first beat on ``tx_tdata``. A PFC frame lists every priority of
the port's lossless groups, with ``PAUSE_TIME`` for priorities in XOFF and zero
for the others. The frame is 60 stream bytes long and holds these fields in
order:

- destination 01-80-C2-00-00-01,
- source ``STATION``,
- EtherType 0x8808,
- opcode 0x0101,
- the class-enable vector,
- eight 16-bit times for priorities 0 to 7 in network byte order,
- zero padding.

While any priority is in XOFF, the frame is repeated every max(147,
min(``REFRESH``, ``PAUSE_TIME`` - 147)) quanta, counted from the start of the
previous PFC frame. The interval is counted in whole quanta of the port's
free-running quantum count, so it can end up to one quantum early. The margin
of 147 quanta covers the PFC frame itself and one maximum frame that may hold
the refresh back. The refresh therefore reaches the peer before the last sent
pause expires, even when ``REFRESH`` is close to ``PAUSE_TIME``. The refresh
interval is never shorter than 146 quanta, which keeps a refresh from
following the previous PFC frame back to back. A ``PAUSE_TIME`` below 294
quanta therefore cannot keep the peer paused without a gap, because such a
pause does not cover a maximum frame ahead of the next refresh. A frame for an
XOFF, an XON or a commit is requested at once and can follow the previous PFC
frame back to back. A change of ``REFRESH`` or ``PAUSE_TIME`` sets the
interval that the next PFC frame starts, or the one after it when that frame
starts less than 2 cycles after the change takes effect. The interval already
running keeps its length.

Because the block takes the frame's contents when the frame starts on the
stream, an XON is never followed by a stale XOFF. A change of ``PAUSE_TIME``
reaches the contents one cycle after it takes effect. A priority that leaves
the lossless groups while in XOFF is listed once more with a time of zero, so
the peer does not wait out the pause.

When you clear ``PFC_CTRL`` bit 1 while the peer may still hold an XOFF from
the port (a priority was in XOFF in the last PFC frame sent), the port sends
one more PFC frame that lists the same priorities with every time zero. It
then sends no PFC frame until you set the bit again. A frame that was already
requested when you cleared the bit can go out ahead of the zero-time frame.
The zero-time frame is not counted in ``PFC_TX``. When you set the bit again
while a group is in XOFF, the port sends an XOFF frame at once.

A commit reaches the PFC frames of a port in t + 87, where t is the cycle in
which the block takes the ``COMMIT`` write (see `Register access`_). Because
the XOFF states first follow from the new settings in the same cycle (see
`Admission and accounting`_), a frame never lists the new lossless priorities
with the old states. A commit that changes a port's lossless priorities
therefore sends one PFC frame. It lists the new lossless priorities with their
states in t + 87 (``PAUSE_TIME`` for a group made lossless past its limit, zero
for a group in XON), and it lists the priorities that left the lossless groups
while in XOFF with a time of zero.

A data frame never starts on a port while any priority of its queue's priority
set (``QUEUE_PRIOS``) is paused, unless the PFC watchdog drains one of those
priorities (see `PFC watchdog`_). No new frame of a paused priority starts
later than 12 cycles after the last beat of the received PFC frame.

A frame starts only when the port's release queue has room for every cell of
the frame, counting the cells that frames already started have still to
release. The queue holds 256 cell releases, more than the 144 cells of a
maximum frame, so releases never hold back a started frame. When the buffer's
release path is congested, the port waits between frames instead. Each wait of
a frame that is otherwise ready to start or to drain is counted once in
``UNDERRUN``. Once started, a frame is sent without gaps unless a cell read is
late. Each such gap is also counted once in ``UNDERRUN``. ``tx_tvalid`` and
the data stay stable while ``tx_tready`` is low.

A frame starts only when at most one beat of earlier frames still waits for
the wire, and the port normally reads no more than two beats ahead of the
wire. When the next frame at the start gate is to be drained (see
`PFC watchdog`_), the frame being read runs ahead of the wire into a lead
buffer of 1,024 bytes per port (64 beats in the small build, 16 in the large
build), so the wire keeps sending its tail while the drained frame is read.

A cell is released as soon as its last beat has been read, whether the frame
is sent or drained, so the releases of a port follow its read order. The
release leaves the port for the buffer 3 cycles later when the port's release
queue is empty, and later when earlier releases or a congested release path
hold it back. The queue depth is counted down from the cycle the release
leaves the port. When a cell's last beat is read, at most one earlier beat of
the port still waits for the wire. While a frame runs ahead of a drained
frame, up to 67 beats wait in the small build (1,072 bytes) and 19 in the
large build (1,216 bytes). The release of a sent cell can therefore leave the
port before the cell's last byte is on ``tx_tdata`` by the wire time of those
beats less 3 cycles, and it leaves at the latest 2 cycles after that byte plus
any wait in the release path.

``TX_FRAMES`` counts a data frame in the cycle its last beat is accepted, and
PFC frames are not counted there. Byte counts of sent and drained frames are
stream bytes (60 to 9,212 per frame), without the FCS that the MAC appends.

PFC watchdog
------------

Each egress port watches each of its eight priorities for a pause that never
ends. A queue belongs to every priority in its ``QUEUE_PRIOS``. A priority is
stuck in a cycle when all of these hold:

- ``WD_CTRL`` bit 0 is set,
- the priority is paused by received PFC or PAUSE frames,
- one of its queues holds a frame, either in the queue itself or returned at
  the start gate,
- no frame of its queues starts in that cycle.

When a priority has been stuck for ``WD_DETECT`` x 256 consecutive cycles, the
watchdog fires and the priority drains. Any cycle in which the priority is not
stuck starts the count again. While a priority drains, its received pause is
ignored, its queues are served as if it were not paused, and every frame of
its queues that reaches the start gate is drained instead of sent. A drained
frame's cells are read and released as for a sent frame, but the frame never
appears on ``tx_tdata`` and it is counted in ``WD_DROP`` rather than
``TX_FRAMES``. The read engine hands over each drained cell whole, at up to
one cell per cycle, without waiting for ``tx_tready``, and PFC frames can be
sent while it is read. Because drained cells are freed, the ingress groups
that hold them can leave XOFF, which is how a full headroom empties.

Drains of a port follow each other in the order of their frames. Take a
drained frame of N cells and B stream beats (16 bytes per beat in the small
build, 64 in the large build, so B = N in the large build), whose last beat
is on ``rx_tdata`` in cycle R, with the watchdog fired in cycle F. Its drain
ends no earlier than N cycles after the latest of R, F - 16 and the earliest
end of the port's previous drain. It ends no later than B + 16 cycles after
the latest of R + 16, F + 16 and the latest end of the previous drain, plus
every cycle from then on in which ``tx_tdata`` is inside a sent frame. Because
each cell is released in the cycle it is read, the cells of a drained frame
are released within its drain.

No other frame starts before the last cell of a drained frame has been read.
Meanwhile the wire sends the tail of the frame read before it from the lead
buffer. A drain therefore takes line time from the port's other priorities
only when it outlasts that tail.

A draining priority is restored once no XOFF for it has arrived for
``WD_RESTORE`` x 256 cycles, counted from the fire or from the last XOFF,
whichever is later. An XOFF is a good PFC frame with the priority's enable bit
set that leaves the priority paused (a non-zero time, with ``PFC_CTRL`` bit 0
set), or an 802.3x PAUSE frame with a non-zero time acted on in link-pause
mode. A PFC frame that gives the priority a time of zero is not an XOFF. If
the priority is still stuck after the restore, the count starts again from
zero and the watchdog fires again after ``WD_DETECT`` x 256 cycles. When you
clear ``WD_CTRL`` bit 0, every draining priority of the port is restored in
the next cycle.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Setting
   * - ``WD_CTRL``
     - 0
     - Enables detection and draining
   * - ``WD_DETECT``
     - 23..0
     - Detection time in units of 256 cycles (0.8 µs at 320 MHz), zero drains as soon as a priority is stuck
   * - ``WD_RESTORE``
     - 23..0
     - Restore time in units of 256 cycles
   * - ``WD_STORM``
     - 23..0
     - Storm window in units of 256 cycles, zero turns storm detection off
   * - ``WD_STORM``
     - 31..24
     - Storm share in 1/256 of the window

The times are counted at the watchdog, which sees the received pause, the
queues and the start gate a few cycles after the ports. Allow 16 cycles for
these paths when you time a fire or a restore from the ports.

The drain acts on frames at the start gate. Frames already past the gate or
not yet there behave as in the table below.

.. list-table::
   :header-rows: 1

   * - Frame
     - When the priority starts draining
     - When the priority is restored
   * - In mid-transmission
     - Sent to its end, counted in ``TX_FRAMES``
     - Sent to its end
   * - Being drained
     - 
     - Drained to its end, counted in ``WD_DROP``
   * - In the in-flight window or the return store
     - Drained when it reaches the start gate
     - Sent when it reaches the start gate, or returned if its priority is still paused
   * - Of a queue with one draining and one paused priority (a multicast queue)
     - Drained, because the drain takes precedence over the pause
     - Held back by the pause as usual

A multicast copy that is drained releases only its own copy of each cell, so
the other copies are sent as usual and each cell is freed once, after its last
copy is sent or drained. Order per (ingress, egress, queue) holds among the
frames that are sent, because a drained frame is only missing from the
sequence.

Storm detection runs whenever the ``WD_STORM`` window is non-zero, whether or
not ``WD_CTRL`` bit 0 is set. Windows of exactly the set number of cycles
follow one another from the cycle the window becomes non-zero. At the end of
each window a priority is in storm when it was paused, by received pause and
also while draining, for more than share x window cycles of that window (more
than share/256 of it). The storm state holds until the end of the next window,
and setting the window to zero clears it. A storm is reported once when it
begins, however many windows it lasts. The watchdog reports every fire, restore
and storm that begins to the counters and the interrupt.

Egress scheduling
-----------------

Each port picks the next frame from its 13 queues in this order:

#. the CNP queue (12),
#. the queues set in ``STRICT``, lower queue first,
#. the other queues by deficit weighted round robin (DWRR) in bytes.

A queue takes part while it holds frames, no priority of its ``QUEUE_PRIOS``
set is paused, and both its own shaper and the port shaper are open. A pause
takes effect in the cycle it reaches the start gate. No frame of a paused
queue is popped or served from the return store in that cycle or later. The
scheduler runs up to 16 frames ahead of the transmit stream and makes its
choice when a frame is popped from its queue, not when it starts.

DWRR charges the stream length of each frame to its queue once, when the
frame is popped. A frame that the start gate returned because of a pause is
served again from the return store, ahead of newer frames of its queue, and is
not charged again. When no DWRR queue that takes part has credit left, each
of them gets its ``QUANTUM`` in bytes. A queue with a ``QUANTUM`` of zero
still gets 64/(64 + Q) of the bytes beside a queue with a quantum of Q. A
quantum below the largest frame is allowed, but the port can
then idle for a few cycles while credit builds up.

A paused queue takes no part in DWRR. It keeps its deficit, positive or
negative, until the pause ends, and the other queues get their quanta without
waiting for it. The quanta therefore set the shares of the bytes popped while
the queues take part. The frames that start between two pauses also include
the frames that the gate returned at the previous pause, which were charged
before it. This raises the paused queue's share of the started bytes over
short stretches.

``make unit-sched`` measures the first queue's shares with quanta of 128 and
256, 64-byte stream frames at 25 Gb/s and a pause of 60 quanta. With a pause
every 1,094 cycles the first queue gets 0.334 of the bytes popped. Its shares
of the bytes started between pauses, with the first 16 frames of each stretch
left out, are in the table below.

.. list-table::
   :header-rows: 1

   * - Pause every
     - Share of the bytes started
   * - 1,094 cycles
     - 0.390
   * - 5,394 cycles
     - 0.34

Shapers
~~~~~~~

Every queue and every port has a token bucket in bytes. A frame is charged
with its length on the wire, which is its stream length plus 24 bytes (FCS,
preamble and inter-frame gap), so a 60-byte stream frame costs 84 bytes and a
shaper set to the port speed allows exactly line rate. The rate is given in
bytes per cycle of the core clock, as a 12-bit mantissa M in bits 11..0 and a
4-bit exponent E in bits 15..12 of ``SHAPER_RATE`` and ``PORT_SHAPER``:

   rate = M x 2^E / 2^21 bytes per cycle

The largest rate is 63.98 bytes per cycle (163.8 Gb/s at 320 MHz). To set a
rate of r bytes per cycle, take the smallest E for which r x 2^21 / 2^E is
below 4,096 and round that quotient to the nearest integer for M. If it rounds
to 4,096, use E + 1 and M = 2,048. The rounding error is then at most 0.025%
for every rate from 2.5 Mb/s up. At 320 MHz, 1 Gb/s is 0.390625 bytes per
cycle and every multiple of 100 Mb/s is exact. For 1 Gb/s, r x 2^21 is 819,200,
which divided by 2^8 gives 3,200 (divided by 2^7 it would still be 6,400), so
E is 8 and M is 3,200. For 40 Gb/s, 15.625 x 2^21 is 32,768,000, and divided by
2^13 it gives 4,000.

.. list-table::
   :header-rows: 1

   * - Rate at 320 MHz
     - Bytes per cycle
     - E
     - M
     - Bits 15..0
   * - 100 Mb/s (1% of 10G)
     - 0.0390625
     - 5
     - 2,560
     - 0x5A00
   * - 1 Gb/s (1% of 100G)
     - 0.390625
     - 8
     - 3,200
     - 0x8C80
   * - 10 Gb/s
     - 3.90625
     - 11
     - 4,000
     - 0xBFA0
   * - 25 Gb/s
     - 9.765625
     - 13
     - 2,500
     - 0xD9C4
   * - 40 Gb/s
     - 15.625
     - 13
     - 4,000
     - 0xDFA0
   * - 100 Gb/s
     - 39.0625
     - 15
     - 2,500
     - 0xF9C4

A bucket gains the rate every cycle and stops filling once it holds the burst
(``SHAPER_BURST`` or ``PORT_SHAPER_BURST``, in bytes). Because the test uses
the level of the previous cycle, it can pass the burst by up to two cycles of
tokens.

A popped frame is charged two cycles after its pop, because its length is
registered between the queue manager's pick and the buckets. The shaper is
shut in the cycle after the pop. In the cycle of the charge its open test
already uses the level less the frame's wire bytes, so a bucket can start a
frame every second cycle and a port shaper set to the port speed carries
60-byte frames at line rate. A shaper is open while this level is at zero or
above and no frame was popped through it in the previous cycle. A bucket
therefore never holds more than one frame's charge of debt, and the rates and
bursts are the same as those of a bucket charged in the cycle after the pop.

Once the burst is spent, a backlogged queue or port leaves at its set rate.
You must measure the rate from that point, because a full bucket adds its
burst to the first frames (10,000 bytes over 1,000 frames of 84 bytes read as
11.9% above the rate). The rates below were measured from the pops of a backlogged
queue after the burst was spent, against a link model at the port speed, by
``make unit-sched``.

.. list-table::
   :header-rows: 1

   * - Setting
     - Port
     - Stream frames
     - Burst
     - Measured
     - Error
   * - 0.1 Gb/s (1% of 10G)
     - 10G
     - 60 B
     - 10,000 B
     - 0.1000 Gb/s
     - 0.0000%
   * - 0.25 Gb/s (1% of 25G)
     - 25G
     - 60 B
     - 10,000 B
     - 0.2500 Gb/s
     - 0.0000%
   * - 4 Gb/s
     - 10G
     - 60 to 1,514 B
     - 10,000 B
     - 4.0000 Gb/s
     - +0.0001%
   * - 10 Gb/s
     - 25G
     - 60 to 1,514 B
     - 10,000 B
     - 10.0000 Gb/s
     - -0.0003%
   * - 100 Gb/s
     - 100G
     - 60 B
     - 40,000 B
     - 99.9953 Gb/s
     - -0.0047%
   * - Port 12.5 Gb/s over two queues at 10 Gb/s
     - 25G
     - 508 B
     - 20,000 B (queues 10,000 B)
     - 12.5000 Gb/s
     - +0.0001%

Every frame is charged its own wire length in the cycle after its pop. The
crossing blocks of the queue manager keep each frame's stream length beside
its index and stamp at the head of every sub-list, so the pick that serves the
pop names the length one cycle later, long before the descriptor returns. The
queue's bucket and the port's bucket are both charged in that cycle, and
neither is open in it. A bucket that is open at zero therefore goes at most
one frame of its own length below zero, and a queue or port can be popped
every other cycle at any level from zero up, which carries 60-byte stream
frames at up to 107 Gb/s. The charge carries no reserve for frames in flight,
so short frames reach the set rate with a burst of one maximum frame. With
60-byte stream frames, a link at 100 Gb/s and a burst of 9,236 bytes,
``make unit-sched_short`` measures these rates over 2,000 frames after the
burst is spent (the 75 Gb/s row is from ``make unit-sched``):

.. list-table::
   :header-rows: 1

   * - Setting
     - Queue shaper
     - Port shaper
   * - 30 Gb/s
     - 0.000%
     - 0.000%
   * - 35 Gb/s
     - 0.000%
     - Not measured
   * - 40 Gb/s
     - 0.000%
     - Not measured
   * - 50 Gb/s
     - -0.016%
     - -0.016%
   * - 75 Gb/s
     - +0.007%
     - Not measured
   * - 100 Gb/s
     - -0.005%
     - -0.005%

With a burst of 30,000 bytes the queue shaper gives the same figures within
0.02%, and a 60-byte frame at 25 Gb/s on a 25 Gb/s link is at +0.001%.

Set the burst to at least the largest frame of the queue. A smaller burst
cannot keep the tokens of a cycle in which the queue has to wait for another
queue or for DWRR credit, so the rate falls below the setting.

A disabled shaper never holds a queue back. Its bucket is kept full, so
enabling a shaper starts it with a full burst, and frames popped while it was
disabled are not charged to it. Note that a frame popped in either of the two
cycles before you enable a shaper is charged to it. A shaper that is enabled with a rate of
zero stops its queue once the bucket is below zero. A frame served from the
return store was charged after its pop and needs no tokens.

Shapers only take a queue out of the choice. A shaped strict queue that waits
for tokens lets the strict and DWRR queues below it go ahead, and the start
rule under PFC is the same with or without shapers.

While the PFC watchdog drains a priority, every queue whose ``QUEUE_PRIOS``
set includes that priority is served even though the priority is paused, and
neither its shaper nor the port shaper holds it back. A frame of such a queue
that is popped while the queue drains is not charged to the shapers, and one
whose length returns while the queue drains is dropped unsent. Both are charged
to DWRR as usual.

Reset and initialization
------------------------

``rst_n`` resets the whole block. It is asserted asynchronously and released
through a two-stage synchronizer, so the block leaves reset on the second rising
edge of ``clk`` after ``rst_n`` rises. In this document "after reset" means from
that edge on.

While reset is asserted, and during the initialization that follows it, every
``rx_tready`` and every ``tx_tvalid`` is low and no stream port accepts or
offers a transfer. Every buffered frame is lost, registers return to their
reset values, pause timers and XOFF states clear, and counters clear.
Initialization fills the cell free lists and clears the count RAMs. It takes
4,096 cycles in the large build and 2,048 cycles in the small build, counted
from the first cycle after reset (measured by ``make unit-alloc``).
``STATUS.INIT_DONE`` reads 1 once it is over, and the receive ports become
ready within a few cycles of it. Every ``rx_tready`` then stays high until the
next reset.

The AXI4-Lite slave is held off while reset is asserted. It accepts an access
from the first cycle after reset, also during initialization, and you can
configure the block while it initializes. The port settings are kept in one
RAM per port, which the block fills with the reset values in the first 256
cycles after reset. Writes to the port settings or to ``COMMIT``, and reads of
port settings, wait for the end of those 256 cycles (see `Register access`_).
Global, port status and counter accesses do not wait for it.

Register map
------------

Addresses are byte addresses. Every register is 32 bits wide and byte writes
are honoured through ``wstrb``. An access to an address that is not listed
completes with SLVERR and has no effect. A write to a read-only register or to
a counter also completes with SLVERR and has no effect. Reserved bits read as
zero.

The address space has three regions.

.. list-table::
   :header-rows: 1

   * - Region
     - Base
     - Contents
   * - Global
     - 0x00000
     - Identification, status, commit, interrupt
   * - Port settings
     - 0x10000 + 0x1000 x port
     - Settings of one port
   * - Port status
     - 0x20000 + 0x1000 x port
     - Counters, live depths and watermarks of one port

Register access
~~~~~~~~~~~~~~~

The block takes one write and one read at a time, and reads and writes do not
wait for each other except as described below. In this section cycle 1 is the
first cycle after reset, and t is the cycle in which the block takes a write.
That is the latest of these cycles:

- the AW handshake of the write,
- the W handshake of the write,
- the B handshake of the previous write,
- cycle 256, for a write to the port settings or to ``COMMIT``.

A write takes effect in cycle t + 3, and ``BVALID`` rises in the same cycle.
A write of 1 to ``COMMIT`` takes effect and raises ``BVALID`` in t + 86 (see
`Shadowed settings`_). A write whose handshakes come while an earlier write
waits for its response is held in the block until it is taken.

``RVALID`` of a read rises in cycle a + 6, where a is the cycle of its AR
handshake. The XOFF bits of a ``PFC_STATE`` read show the state of cycle a + 2,
and a ``SHARED_FREE`` read returns the free shared pool that admission uses in
cycle a + 1. That pool takes a charge some cycles after the group counts do
(see `XOFF state seen from the ports`_).
A read of a port setting reads the settings RAM of its port in a + 2. When the
RAM is busy then, the read takes the first later cycle in which the RAM is
free, and ``RVALID`` rises four cycles after that RAM read. The settings RAM
of a port is busy in these cases:

- in cycles 1 to 256, while it is initialized,
- in cycles t + 3 to t + 84 of a commit,
- in cycles t + 1 and t + 2 of a write of a listed setting of that port,
  whatever its strobes, while the write reads the old word and writes back
  the merged one.

A write to an address of the port-settings region that lists no register
answers SLVERR, leaves the RAMs free and still waits for cycle 256. A read of
a port setting returns the old value of a write when it reads the settings
RAM in t or earlier, and the written value when it reads it in t + 3 or
later. A read that waits for nothing else therefore returns the written value
when a is t - 1 or later, and the old value when a is t - 2 or earlier. A read
that waits for the initialization returns the value of a write of its port
taken in cycle 256.

A read of ``GLOBAL_RESERVE`` or ``IRQ_ENABLE`` returns the written value
when a is t + 1 or later. The block accepts the next AR handshake only after
the R handshake of the previous read. A read that waits for a settings RAM
therefore holds back the reads behind it at the AR channel, and each of them
keeps its own timing from its handshake.

Shadowed settings
~~~~~~~~~~~~~~~~~

Registers marked S in the tables are shadowed. A write goes to a shadow copy,
and a read returns the shadow copy. The values in force change only when you
write 1 to ``COMMIT``. The block then reads the shadow copies of every port and
puts them into force in one cycle, together with ``GLOBAL_RESERVE``. A
half-written set is never in force, and no check sees the old settings of one
port beside the new settings of another. The shared pool takes
``GLOBAL_RESERVE`` and the reserves of every port from the same cycle and is
never computed from old and new settings together.

A commit runs as in the table below, where t is the cycle in which the block
takes the write of 1 to ``COMMIT`` (see `Register access`_). The shadow copies
of all ports are read at once, each from the settings RAM of its port, and the
cycles are the same in both builds.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle, both builds
   * - The block reads the shadow copies
     - t + 3 to t + 84
   * - Every LFSR is loaded with its ``LFSR_SEED``
     - t + 85
   * - Every shadowed setting of every port, ``GLOBAL_RESERVE``, ``WRED_EN`` and the WRED curves in force, ``BVALID`` rises
     - t + 86
   * - The free shared pool computed from the new settings
     - t + 92
   * - Every P computed from the new curves
     - t + 102

A frame takes its group and its class from ``PRIO_GROUP`` and ``LOSSLESS``
in force at its first beat, and its cells keep that group until they are
freed. It is a lossless frame when those bits make its group lossless. The
class selects the checks of its admission (see `Admission and accounting`_),
and the checks take the limits, reserves and counts in force in its decision
cycle. A frame whose first beat comes before t + 86 and whose decision comes
later is therefore classified with the old map and the old ``LOSSLESS`` bits and
admitted with the new limits. Because the class is taken with the group, a
frame is not judged by an old group and new bits that were not in force
together, and a frame that the peer sent as lossless is not dropped by policy.

Each cell goes to the minimum reserve, the shared pool or headroom by the
settings in force in its write cycle, which is the cycle before admission
holds its charge (see `XOFF state seen from the ports`_). It goes to headroom
only while its group is lossless in force, whatever the class of its frame,
because headroom is held out of the shared pool only then. A cell of a
lossless frame written after a commit has made its group lossy therefore goes
to the shared pool, and a cell of a lossy frame written after a commit has
made its group lossless can go to headroom. A lossless frame whose group is
lossy in its decision cycle is never dropped for headroom and is admitted.

A commit moves no charged cell. A freed cell is released to the group that
took it by the rule of `Admission and accounting`_, whatever bucket it was
charged to, because a free carries only its port and group. A minimum reserve
that a commit lowers below its use therefore stays out of the shared pool
until the cells above it are freed, and those cells are freed before the
group's shared cells. The headroom use of a group that a commit makes lossy
stays out of the shared pool in the same way. A ``HEADROOM`` that a commit
lowers below the use of a group that stays lossless is given back to the
shared pool at once, and its cells leave first because headroom is freed
first. `Lowering a reserve at run time`_ gives the steps that keep those cells
out of the shared pool. A reserve or headroom that a commit raises is taken
out of the shared pool at once, also when the shared use is above the smaller
pool, and `Raising a reserve at run time`_ gives the steps that keep the raise
held by free cells. After a commit has changed the bucket of a group's new cells,
``HEADROOM_USE`` and ``SHARED_USE`` do not show where the held cells were
charged. For example, when a group in XOFF is made lossy and then lossless
again, the frees of the cells charged to the shared pool in between come off
headroom, so XON can come before the cells charged to headroom have left.

A write that arrives during a commit is held and taken at the B handshake of
the ``COMMIT`` write, which keeps the shadow copies from changing while the
block reads them. A read of a port setting during a commit waits for the end of
those reads and returns the shadow copy, which for a shadowed register is the
value in force from t + 86. Reads of other registers are answered as usual. A
reset during a commit ends it, and every setting returns to its reset value,
the shadow copies included, as after any reset. Because a commit takes effect
in a single cycle, no part of an interrupted commit stays in force.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x4B524E10
     - Block identifier (bits 31..8, ASCII ``KRN``) and release (bits 7..4 major, 3..0 minor), 1.0 in this release
   * - 0x004
     - ``BUILD``
     - RO
     - 
     - Bits 15..8 ports, 23..16 banks, 31..24 stream bytes per beat
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - Bit 0 ``INIT_DONE``
   * - 0x00C
     - ``COMMIT``
     - WO
     - 
     - Write 1 to bit 0 to put every shadowed setting into force
   * - 0x010
     - ``GLOBAL_RESERVE``
     - RW, S
     - see below
     - Cells held out of every shared limit, bits 19..0. Raised for a time when you lower ``HEADROOM`` or raise a reserve (see `Lowering a reserve at run time`_ and `Raising a reserve at run time`_)
   * - 0x014
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Bit 0 a PFC drop on any port, bit 1 an underrun on any port, bit 2 a watchdog fire on any port and priority, bit 3 a watchdog storm on any port and priority
   * - 0x018
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Bits 3..0, enables for ``IRQ_STATUS``
   * - 0x01C
     - ``FREE_CELLS``
     - RO
     - 
     - Free cells of the buffer
   * - 0x020
     - ``SNAPSHOT``
     - RO
     - 0
     - Bits 39..32 of the counter whose low word was read last
   * - 0x024
     - ``SHARED_FREE``
     - RO
     - 
     - Free shared pool in cells, bits 19..0 (see `Admission and accounting`_)

The reset value of ``GLOBAL_RESERVE`` is 145 cells per port, one cell more
than the 144 cells of a maximum frame, plus 5 cells per link half. That is
2,640 cells in the large build and 660 in the small build.

Port settings
~~~~~~~~~~~~~

Offsets are from 0x10000 + 0x1000 x port. Tables indexed by priority, DSCP or
traffic class pack one entry per 4-bit nibble, entry i in bits 4i+3..4i. Bit
3 of each entry of ``PCP_MAP`` and ``DSCP_MAPn`` and bits 3..2
of each ``TC_MCQ`` entry are reserved. Per group registers have a stride of 4
bytes, group g at offset + 4g. Per queue registers have a stride of 4 bytes,
queue q at offset + 4q, with queues 0 to 7 unicast, 8 to 11 multicast and 12
the CNP queue. Thresholds, limits and depths are in cells.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``CLASS``
     - RW
     - 0
     - Bit 0 trust DSCP, bits 6..4 default priority
   * - 0x004
     - ``PCP_MAP``
     - RW
     - 0x76543210
     - Priority of each PCP value
   * - 0x008
     - ``TC_MCQ``
     - RW
     - 0x33221100
     - Multicast queue (0 to 3) of each traffic class
   * - 0x00C
     - ``PRIO_GROUP``
     - RW, S
     - 0x44444444
     - Group (0 to 4) of each priority, larger values read back as 4
   * - 0x010
     - ``LOSSLESS``
     - RW, S
     - 0
     - Bits 3..0, groups that are lossless. Set a bit as `Raising a reserve at run time`_ describes
   * - 0x014
     - ``DESC_RESERVE``
     - RW, S
     - 0
     - Bits 19..0, descriptors kept free of lossy frames
   * - 0x020 to 0x03C
     - ``DSCP_MAP0`` to ``DSCP_MAP7``
     - RW
     - DSCP >> 3
     - Priority of DSCP 8n+i in nibble i of ``DSCP_MAPn``
   * - 0x040 + 4g
     - ``MIN_RESERVE[g]``
     - RW, S
     - 0
     - Bits 19..0, minimum reserve of group g (0 to 4). Raise it as `Raising a reserve at run time`_ describes
   * - 0x060 + 4g
     - ``SHARED_LIMIT[g]``
     - RW, S
     - 0xFFFFF
     - Bits 19..0, static shared limit of group g
   * - 0x080 + 4g
     - ``GROUP_CTRL[g]``
     - RW, S
     - 0x60
     - Bit 0 dynamic limit, bits 7..4 alpha code c (0 to 9) for alpha = 2^(c-6), from 1/64 to 8. Codes above 9 read back and act as 9
   * - 0x0A0 + 4g
     - ``HEADROOM[g]``
     - RW, S
     - 0
     - Bits 19..0, headroom of lossless group g (0 to 3). Lower and raise it as `Lowering a reserve at run time`_ and `Raising a reserve at run time`_ describe
   * - 0x0B0 + 4g
     - ``HYSTERESIS[g]``
     - RW, S
     - 0
     - Bits 19..0, XON hysteresis of lossless group g
   * - 0x0C0 + 4q
     - ``QUEUE_LIMIT[q]``
     - RW, S
     - 0xFFFFF
     - Bits 19..0, depth limit of queue q for lossy frames
   * - 0x100 + 4q
     - ``QUANTUM[q]``
     - RW
     - 2048
     - Bits 15..0, DWRR quantum of queue q in bytes, values below 64 act as 64
   * - 0x140 + 4q
     - ``QUEUE_PRIOS[q]``
     - RW
     - see below
     - Bits 7..0, priorities whose pause blocks queue q
   * - 0x180
     - ``STRICT``
     - RW
     - 0
     - Bits 12..0, queues served by strict priority (lower queue first)
   * - 0x190
     - ``PFC_CTRL``
     - RW
     - 0x3
     - Bit 0 act on received PFC, bit 1 send PFC, bit 2 link-pause mode
   * - 0x194
     - ``QUANTA_INC``
     - RW
     - 40000
     - Bits 19..0, pause quanta per cycle with 16 fraction bits (port speed x 3.125 ns / 512 x 65,536)
   * - 0x198
     - ``PAUSE_TIME``
     - RW
     - 0xFFFF
     - Bits 15..0, pause time sent for XOFF, in quanta
   * - 0x19C
     - ``REFRESH``
     - RW
     - 0x7FFF
     - Bits 15..0, PFC refresh interval in quanta
   * - 0x1A0, 0x1A4
     - ``STATION_LO``, ``STATION_HI``
     - RW
     - 02-00-00-00-00-port
     - Source address of sent PFC frames, bits 31..0 and 47..32
   * - 0x1B0
     - ``LFSR_SEED``
     - RW
     - 0x1D872B41 ^ port
     - Seed of the port's marking LFSR, must be non-zero
   * - 0x1C0
     - ``WRED_EN``
     - RW, S
     - 0
     - Bits 12..0, queues with WRED and ECN marking
   * - 0x200 + 4q
     - ``WRED_MIN[q]``
     - RW, S
     - 0
     - Bits 19..0, lower marking threshold
   * - 0x240 + 4q
     - ``WRED_MAX[q]``
     - RW, S
     - 0xFFFFF
     - Bits 19..0, upper marking threshold
   * - 0x280 + 4q
     - ``WRED_SLOPE[q]``
     - RW, S
     - 0
     - Bits 15..0 mantissa, bits 20..16 shift
   * - 0x300 + 4q
     - ``SHAPER_RATE[q]``
     - RW
     - 0
     - Bits 15..12 exponent and bits 11..0 mantissa of the rate (see Shapers), bit 31 enable
   * - 0x340 + 4q
     - ``SHAPER_BURST[q]``
     - RW
     - 0
     - Bits 19..0 burst in bytes
   * - 0x380, 0x384
     - ``PORT_SHAPER``, ``PORT_SHAPER_BURST``
     - RW
     - 0
     - Port shaper, as the queue shapers
   * - 0x390, 0x394, 0x398
     - ``WD_CTRL``, ``WD_DETECT``, ``WD_RESTORE``
     - RW
     - 0
     - PFC watchdog enable (bit 0), detection time and restore time (bits 23..0)
   * - 0x39C
     - ``WD_STORM``
     - RW
     - 0
     - Bits 23..0 storm window, bits 31..24 storm share
   * - 0x3A0
     - ``REPL_XOFF``
     - RW, S
     - ports
     - Bits 15..0, copies waiting for replication above which the lossless groups of the port go XOFF
   * - 0x3A4
     - ``REPL_FULL``
     - RW, S
     - 2 x ports
     - Bits 15..0, copies waiting for replication at which lossy multicast frames of the port are dropped

``QUEUE_PRIOS`` resets to priority q alone for unicast queue q, priorities 2m
and 2m+1 for multicast queue m, and no priority for the CNP queue. The
watchdog times, the storm window and the storm share are in the units given
under PFC watchdog. ``REPL_XOFF`` and ``REPL_FULL`` count the copies that wait
for replication on the port as an ingress port. They reset to one and two
copies per port, which is 16 and 32 in the large build and 4 and 8 in the
small build.

Set ``QUANTA_INC`` to S x 400 for a port speed of S Gb/s, which gives 40,000
at 100G, 10,000 at 25G and 4,000 at 10G.

Port status
~~~~~~~~~~~

Offsets are from 0x20000 + 0x1000 x port. Each counter is 40 bits wide and
occupies 8 bytes. A read of the low word returns bits 31..0 and latches bits
39..32 into ``SNAPSHOT``, which the high word 4 bytes above it and the global
``SNAPSHOT`` register return. Read the low word first. Counters clear only at
reset. They count every event, also when several arrive in one cycle. A
per-queue counter can take one event from every ingress port in the same
cycle, and a byte counter adds up to 16,383 bytes a cycle.

A low-word read counts exactly the events reported to the register unit
(``krn_csr``) up to the sixth cycle before ``rvalid`` rises. After reset the
counters are cleared over 160 cycles, and a counter read issued before the
clear ends waits for it.

The per-port counters are at offset 8n.

.. list-table::
   :header-rows: 1

   * - n
     - Counter
     - Counts
   * - 0
     - ``RX_FRAMES``
     - Frames received (start-of-frame beats accepted), control frames included
   * - 1
     - ``DISC_BAD``
     - Frames discarded for the bad-frame flag
   * - 2
     - ``DISC_OVERSIZE``
     - Frames discarded for exceeding 9,212 stream bytes
   * - 3
     - ``DISC_RUNT``
     - Frames other than MAC control frames discarded for being shorter than 60 stream bytes
   * - 4
     - ``DISC_EMPTY``
     - Frames dropped for an empty destination bitmap
   * - 5
     - ``DISC_ALLOC``
     - Frames discarded because no cell could be allocated or recorded in time
   * - 6
     - ``CTRL_FRAMES``
     - MAC control frames received
   * - 7
     - ``ADMIT``
     - Frames admitted
   * - 8
     - ``DROP_SHARED``
     - Lossy frames dropped at the shared limit
   * - 9
     - ``DROP_QUEUE``
     - Lossy frames dropped at a queue limit
   * - 10
     - ``DROP_DESC``
     - Lossy frames dropped for lack of descriptors
   * - 11
     - ``DROP_WRED``
     - Lossy frames that lost at least one copy to WRED
   * - 12
     - ``DROP_REPL``
     - Lossy multicast frames dropped on a full replication queue
   * - 13
     - ``DROP_PFC``
     - Lossless frames dropped with full headroom (PFC drops)
   * - 14
     - ``ECN_MARK``
     - Admitted frames with at least one copy marked CE
   * - 15
     - ``PAUSE_RX``
     - 802.3x PAUSE frames received
   * - 16
     - ``CTRL_DROP``
     - MAC control frames dropped (bad, malformed, other opcodes, PAUSE outside link-pause mode)
   * - 17
     - ``TX_FRAMES``
     - Data frames sent
   * - 18
     - ``UNDERRUN``
     - Gaps inside a sent frame, and waits between frames for release room
   * - 19
     - ``RETURNED``
     - Frames returned at the start gate by a pause
   * - 20
     - ``WD_DROP``
     - Frames drained by the PFC watchdog
   * - 21
     - ``RX_BYTES``
     - Stream bytes of the frames received with a start-of-frame beat and a last beat, control and discarded frames included, at most 16,383 per frame
   * - 32 + i
     - ``PFC_TX[i]``
     - PFC frames sent with priority i in XOFF
   * - 40 + i
     - ``PFC_RX[i]``
     - PFC frames received with the enable bit of priority i set
   * - 48 + i
     - ``WD_FIRE[i]``
     - PFC watchdog fires (drain starts) on priority i
   * - 56 + i
     - ``WD_STORM[i]``
     - Storms that begin on priority i

The per-queue counters belong to the port as an egress port. A multicast
frame counts once for each destination port that its outcome applies to.

.. list-table::
   :header-rows: 1

   * - Offset
     - Counter
     - Counts
   * - 0x800 + 8q
     - ``Q_ECN_MARK[q]``
     - Copies for queue q marked CE
   * - 0x880 + 8q
     - ``Q_WRED_DROP[q]``
     - Copies for queue q dropped by WRED
   * - 0x900 + 8q
     - ``Q_PFC_DROP[q]``
     - Copies for queue q of lossless frames dropped with full headroom
   * - 0x980 + 8q
     - ``Q_TX_FRAMES[q]``
     - Data frames of queue q sent
   * - 0xA00 + 8q
     - ``Q_TX_BYTES[q]``
     - Stream bytes (without the FCS) of the frames of queue q sent
   * - 0xA80 + 8q
     - ``Q_WD_DROP[q]``
     - Frames of queue q drained by the PFC watchdog

The port status registers other than counters are listed below.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x400
     - ``PFC_STATE``
     - RO
     - Bits 7..0 received pause per priority, bits 11..8 XOFF per lossless group
   * - 0x404
     - ``WD_STATE``
     - RO
     - Bits 7..0 priorities draining under the PFC watchdog, bits 15..8 priorities in storm
   * - 0x408
     - ``WD_EVENTS``
     - W1C
     - Bits 7..0 a watchdog fire, bits 15..8 a storm that began, per priority since the bit was last cleared
   * - 0x440 + 4q
     - ``QUEUE_DEPTH[q]``
     - RO
     - Received cells of admitted copies of queue q that are not yet released (see `Admission and accounting`_)
   * - 0x480 + 4q
     - ``QUEUE_PEAK[q]``
     - RW
     - Peak of ``QUEUE_DEPTH[q]``, a write of any value restarts it from the live depth
   * - 0x4C0 + 4g
     - ``SHARED_USE[g]``
     - RO
     - Cells of group g (0 to 4) charged to the shared pool
   * - 0x4E0 + 4g
     - ``SHARED_PEAK[g]``
     - RW
     - Peak of ``SHARED_USE[g]``, cleared by a write
   * - 0x500 + 4g
     - ``HEADROOM_USE[g]``
     - RO
     - Cells of lossless group g (0 to 3) charged to headroom
   * - 0x520 + 4g
     - ``HEADROOM_PEAK[g]``
     - RW
     - Peak of ``HEADROOM_USE[g]``, cleared by a write

Admission and accounting
------------------------

Admission decides once per frame, at its first cell (at its second cell when a
CNP check needs bytes past the first 64). A dropped frame writes no cell. An
admitted frame is never dropped later by policy.

Each written cell is charged to its ingress (port, group). The charge goes
first to the group's minimum reserve, then to the shared pool, and then, for a
lossless group at its shared limit or with the free shared pool empty, to
headroom. A freed cell is taken off the group's headroom use first. Otherwise
it is taken off the cells charged to the minimum reserve (the reserve use)
while they are more than ``MIN_RESERVE`` in force, then off the shared use,
and last off the reserve use. The three uses of a group add up to its cells
and never go below zero.

The shared pool is the buffer less ``GLOBAL_RESERVE``, less the larger of
``MIN_RESERVE`` and the reserve use of every group of every port, and less the
headroom of groups 0 to 3 of every port. The headroom of such a group is its
``HEADROOM`` while it is lossless and its ``HEADROOM_USE`` while it is lossy.
The free shared pool is the smaller of the shared pool less the shared use of
all groups, and the free cells less ``GLOBAL_RESERVE``. With a dynamic limit,
the shared limit of a group is alpha times the free shared pool, rounded
down to whole cells.

Queue depth is charged on the receive side, not at the write. Each received
cell of an admitted frame adds one cell to the queue of every copy that
admission kept, whether the copy is unicast or multicast. Each cell takes one
cell off when its release leaves the egress port (see `Streams`_ for the
release time). A cell waiting in the receive FIFO for its buffer write, and a
copy waiting in the replicator or for a descriptor, is therefore already in
the depth. When an admitted frame is discarded, every received cell of the
frame is taken off every queue of the frame in one step (see `Decision and
count times`_). Until then the cells count like any other cells, and a frame
that ends bad can raise ``QUEUE_PEAK`` and P and cut copies of other frames at
the queue limit. ``QUEUE_LIMIT`` and the queue depth belong to the egress port
that owns the queue.

The queue limit check of a frame whose admission is decided in cycle t sees
the depth of cycle t and keeps a copy while that depth is below
``QUEUE_LIMIT``. The depth can pass the limit only by the cells of copies
admitted and not yet counted. With one ingress port sending frames of at most
C cells to the queue, the depth stays at or below ``QUEUE_LIMIT`` - 1 + C + 5
cells in the large build and ``QUEUE_LIMIT`` - 1 + C + 2 in the small build.
With several ports the excess of each port adds up. The bound is derived in
`Decision and count times`_.

A lossy frame's drop reasons are checked in this order:

#. shared limit (the group is past its minimum reserve and past its shared
   limit, or the free shared pool is empty), which drops the frame whole,
#. queue limit and then WRED (see `ECN and WRED`_), for each copy on its own,
#. descriptors (the frame's copies do not fit in the free descriptors of its
   ingress port less ``DESC_RESERVE``), which drops the frame whole,
#. replication queue full (``REPL_FULL`` or more copies of the ingress port
   wait for replication, multicast only), which drops the frame whole.

A frame below its group's minimum reserve is never dropped for the shared
limit, also when the free shared pool is empty. The queue limit of a lossy
multicast frame is checked for each destination. A copy cut by its queue limit
or by WRED is dropped and the other copies go on, and the frame is dropped
whole when no copy is left. The free descriptors exclude one for each copy of
every frame already admitted and not yet enqueued, so the last descriptors go
to the frames admitted first. The descriptor check counts every copy that the
frame asks for, and the copies that are left hold descriptors until they are
enqueued.

A lossless frame is never dropped by policy. Its group goes XOFF when its
shared use reaches the limit, and returns to XON when its shared plus headroom
use falls below the limit minus ``HYSTERESIS`` and its headroom use is zero.
The XON check takes the shared plus headroom use of the previous cycle. When
the free shared pool is empty, every lossless group goes XOFF, whether its
limit is static or dynamic. A lossless frame is dropped, and counted in
``DROP_PFC``, only when its first cell would go to headroom and the headroom
is full. This is the case when its group is lossless in the decision cycle,
past its minimum reserve and past its shared limit (or the free shared pool is
empty), and ``HEADROOM_USE[g]`` has reached ``HEADROOM[g]``. A group that
stays in XOFF below its shared limit, for example after a dynamic limit has
grown while its headroom is still full, therefore admits the frame to the
shared pool.

Two causes of the ingress port put every lossless group of the port into
XOFF, whatever the group's shared use:

- the free descriptors of the port's pool, less the copies of admitted frames
  not yet enqueued, fall below the sum of ``HEADROOM[g]`` over the port's
  lossless groups,
- more than ``REPL_XOFF`` copies of the port wait for replication.

The group stays in XOFF while either cause holds, and then returns to XON by
the rule above. These causes do not send cells to headroom.

Both causes count copies. A multicast frame counts once for each destination
it was admitted to, and a unicast frame counts once. You need the times below
when you predict the XOFF state from the ports.

.. list-table::
   :header-rows: 1

   * - Count
     - A copy counts from
     - A copy counts until
   * - Descriptors in use
     - Its frame's admission answer in t + 2 (see `Decision and count times`_), which reaches the descriptor check and the XOFF causes in t + 5. That is no later than 12 cycles after the beat that completes the frame's second cell (13 after its first cell when it has only one)
     - The read of its descriptor that serves its pop. The read comes 2 cycles after the pop, or later while other egress ports read descriptors of the same ingress port, and before the copy's first beat on ``tx_tdata``. An egress port has at most 16 copies popped and not yet started
   * - Copies waiting for replication
     - Its frame's entry into the replication queue of the ingress port, the cycle after the writer closes the frame. The entry comes no earlier than the cycle after the frame's last beat on ``rx_tdata``. While the allocator grants every write of the port when it is asked for, the entry comes in max(L + 6, t + 3 + n), where L is the last beat and n the frame's cells
     - Its enqueue. The queue enqueues one copy per cycle, oldest frame first, while the port's descriptor pool has a free entry

The 12 cycles are the 7 cycles from the beat that completes the second cell to
the decision, 2 cycles to the answer and the 3 cycles in which the held count
reaches the checks. The pool and the held count see an enqueue at different
times. For up to 5 cycles around its enqueue a copy can count twice or not at
all against the descriptors.

The replication queue of a port holds every frame that still has a copy to
enqueue, up to the number of frames given in `Builds`_. While the queue is
full the port closes no frame and writes no cell, so its receive FIFO can
overflow and discard frames in ``DISC_ALLOC``, lossless frames included. A
large-build port at 100 Gb/s that receives 64 B frames for all 15 other ports
takes a frame every 2.15 cycles and enqueues one copy a cycle. Its queue then
grows by 0.40 frames a cycle and fills about 2,570 cycles (8.0 µs) after it
starts to grow. The XOFF that ``REPL_XOFF`` raises must stop the peer within
that time, which includes the PFC frame and the round trip of the link. With
fewer destinations or longer frames the queue grows more slowly, and copies
that wait for a free descriptor make it grow faster. In the small build the
copies of a frame never outnumber its beats, so the queue fills only while
the descriptor pool has no free entry.

The XOFF and XON rules apply while the group is lossless in force. A commit
that makes a group lossy clears its XOFF state in t + 87, where t is the cycle
in which the block takes the ``COMMIT`` write, and the group stays in XON
while it is lossy. A commit that makes a group lossless applies the XOFF rule
to its counts as a level from t + 87. The group is in XOFF from t + 87 when its
shared use has reached the limit, the free shared pool is empty or a
port-wide cause holds, without waiting for a cell to be charged, and in XON
otherwise.

Your settings must leave the shared pool non-empty and ``HYSTERESIS`` below
the shared limit. Otherwise lossless groups stay XOFF and lossy frames are
dropped until the settings are corrected.

Decision and count times
~~~~~~~~~~~~~~~~~~~~~~~~

The times in this section follow from the receive, parse and admission
pipeline, which is the same in both builds. A cell is 4 beats in the small
build and 1 beat in the large build, and only the beats that complete a cell
differ. The table gives the stages of a beat on ``rx_tdata`` in cycle c.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - c + 1
     - Input register of the receive stream
   * - c + 2
     - Beat decode. A cell that c completes enters the receive FIFO
   * - c + 3
     - Header token of the frame's first or second cell
   * - c + 4 to c + 6
     - Link, network and class stages of the parser
   * - c + 7
     - Parser decision stage of a frame decided at its first cell, which issues its request
   * - t
     - Admission registers the request and its status flags (group, pool, queue, descriptor and replication state) from the counts and settings of this cycle, and the WRED draw reads P and ``WRED_EN``
   * - t + 1
     - Admission picks the outcome
   * - t + 2
     - Admission answer to the ingress port
   * - t + 3
     - The ingress resolves the frame. Its held cells are charged to its queues, and the writer takes its first cell

Cycle t is the frame's decision cycle. Every check of the frame takes the
counts and the settings in force in t. A frame decided at its first cell has t
= R0 + 8, where R0 is the beat that completes its first cell. A frame whose CNP
check needs bytes past the first cell waits in the decision stage for its
second cell, whose token reaches that stage in R1 + 6, and has t = R1 + 7,
where R1 is the beat that completes the second cell. Every frame is therefore
decided no earlier than 8 cycles after the beat that completes its first cell
and no later than 7 cycles after the beat that completes its second cell (8
after the first for a one-cell frame). Its first cell completes on its first
beat in the large build and 3 beats later in the small build. A frame that
waits for its second cell and is cut by the next start of frame instead is
decided 7 cycles after that start-of-frame beat.

A cell of an admitted copy, completed by the beat in cycle R, counts in
``QUEUE_DEPTH`` from max(R + 5, t + 6). A cell that the receive FIFO takes in
R + 2 after the frame resolves is charged at once and counts from R + 5. The
cells taken in t + 3 or before are held and counted together from t + 6. A
frame decided at its first cell thus has every cell counted from max(R + 5,
R0 + 14), and a frame decided at its second cell from max(R + 5, R1 + 13).
These times hold whatever the other ports send and whether or not the
allocator grants the port's writes.

A discarded admitted frame is taken off its queues 3 cycles after the writer
closes it. The writer closes it 3 cycles after the beat that discards it (its
bad last beat, the beat past 9,212 bytes or the next start of frame), but not
before it has handled the frame's last received cell. The writer takes a cell
from the receive FIFO no earlier than 5 cycles after the beat that completes
it, and the cells of a frame one a cycle from t + 3. While the allocator grants
every write, the cells leave the depth in max(D + 6, R + 8, t + 5 + n), where
D is the discarding beat, R the beat that completes the last received cell
and n the number of received cells. A frame that ends bad has D = R, so its
last cell counts for 3 cycles. In the large build at one beat a cycle the last
term decides for a long frame, which keeps its cells in the depth until 14
cycles after its bad last beat.

The queue limit bound follows from these times. Take the last copy that one
ingress port has admitted to the queue, decided in t with a depth of at most
``QUEUE_LIMIT`` - 1. The cells not yet counted in t are those of this frame,
at most C, and the held cells of earlier frames of the port that were decided
in t - 5 to t - 1. Every other cell of an earlier frame completed before the
frame's first cell, which is at least 8 cycles before t, so it already counts.
An earlier frame decided in t - 5 or later completed its first cell no earlier
than t - 13 or its second cell no earlier than t - 12, and all its cells lie
before t - 8 in the large build and before t - 11 in the small build. At one
cell a cycle this leaves at most 5 such cells in the large build. With 4 beats
a cell, and a first cell that takes 4 beats, it leaves at most 2 in the small
build.

XOFF state seen from the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Admission charges a cell to its group when the cell is written to the buffer,
and it takes the charge off when the buffer frees the cell. The limit, XOFF and
XON checks of a cycle use the group counts of the previous cycle, and the free
shared pool follows those counts a few cycles later (see below). Counts that
you take at the ports, where a cell counts from the receive beat that
completes it to its last byte on ``tx_tdata``, therefore run ahead of
admission's counts. While the allocator grants the port's writes, a
cell reaches admission within the times below.

.. list-table::
   :header-rows: 1

   * - Cell
     - Charged by admission
     - Freed by admission
   * - Cell k of a frame (k = 0 for the first), completed by a receive beat in cycle R, with the frame's decision in cycle t
     - No earlier than R and no later than the later of R + 6 and t + 4 + k
     - 
   * - Sent cell with its last byte on ``tx_tdata`` in cycle T
     - 
     - After its release has left the port, which is no earlier than T + 3 less the wire time of one beat (see `Streams`_), and has passed the buffer's release path, which has no stated bound

The writer takes a cell from the receive FIFO 5 cycles after the beat that
completes it, and the frame's first cell once the answer is there in t + 3
(see `Decision and count times`_). It writes the frame's cells in order, one a
cycle, and admission holds each charge from the cycle after the write, which
gives the terms R + 6 and t + 4 + k. Because the
checks take the counts of the previous cycle, a free counts no earlier than T
while one beat takes at most 4 cycles on the wire, which holds at 25G and
faster in the small build and at 50G and faster in the large build.

The free shared pool is summed over every port in a pipeline of its own. It
takes a charge 5 cycles after the first cycle in which admission holds it, and
a free 4 cycles after the free leaves the group counts. A cell from the table
is therefore in the free shared pool that admission uses no later than the
later of R + 11 and t + 9 + k. A ``SHARED_FREE`` read whose AR handshake comes
in cycle a counts the cell when a + 1 is that cycle or later, for example from
a = R + 10 when the term R + 11 decides.

Take the counts at the ports in a cycle. Admission's use of a group can
differ from them by the group's cells that are charged or freed at the ports
and not yet by admission. Its free shared pool can differ by those cells of
every port and group and by the cells that the pool has not yet taken from
the group counts. A cell that admission charges while the headroom rule has
both outcomes for such counts can go to the shared pool or to headroom, so the
split of a group's use between the two is known only within these bounds:

- a cell goes to the shared pool only while the group's shared use is below
  its limit and the free shared pool is not empty, so the shared use never
  passes the limit of the cycle in which it grew,
- a cell goes to headroom only while the shared use has reached the limit or
  the free shared pool is empty,
- a freed cell leaves headroom first, so after a free the shared use is at
  most the group's use that is left.

The group can be in either XOFF state in every cycle in which the rules of
this section give different states for counts and splits inside these
ranges. Because XON needs the headroom use to be zero, a cell split the other way can
move a group's XON, or keep it in XOFF, until the group has freed that cell,
which can be long after the counts have settled. With a dynamic limit each
cell of the free shared pool moves the limit by alpha cells, so the band is
widest near the end of the pool. Away from the end of the pool and from every
limit the band is empty, and a group that is charged one cell at a time follows
the counts at the ports exactly.

Lowering a reserve at run time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A commit that lowers ``MIN_RESERVE``, ``SHARED_LIMIT`` or ``GLOBAL_RESERVE``
needs no extra step. A minimum reserve lowered below its use stays out of the
shared pool until the cells above it are freed (see `Shadowed settings`_). A
lowered limit changes only which frames are dropped and when groups go XOFF.
A lowered ``GLOBAL_RESERVE`` leaves fewer cells for frames in flight, just as
the same value would from the start.

A ``HEADROOM[g]`` lowered below ``HEADROOM_USE[g]`` of a group that stays
lossless is different. The shared pool takes the difference at once, while
the cells above the new value stay in the buffer until they are freed. Shared
cells can then fill the cells that ``GLOBAL_RESERVE`` and the unused reserves
and headroom of other groups keep, and frames in flight, lossless frames
included, can find no cell and be discarded in ``DISC_ALLOC``. Because you
cannot know the headroom use in the apply cycle, lower the ``HEADROOM`` of a
lossless group in these steps:

#. Write the new ``HEADROOM[g]``, raise ``GLOBAL_RESERVE`` by the D cells that
   you take off, and commit both together. The shared pool keeps its size,
   and the free cells less ``GLOBAL_RESERVE`` are D cells fewer, so the cells
   that the old headroom held stay out of the shared pool.
#. Read ``HEADROOM_USE[g]`` until it is at most the new ``HEADROOM[g]``. It
   falls as the group's cells are freed, because headroom is freed first.
#. Lower ``GLOBAL_RESERVE`` by D in a second commit.

To lower the headroom of several groups at once, raise ``GLOBAL_RESERVE`` by
the sum and wait for every group in step 2. While ``GLOBAL_RESERVE`` is raised,
the free shared pool of a nearly full buffer can be up to D cells smaller than
before the first commit, so lossless groups can go XOFF and lossy frames can be
dropped sooner. As with any ``HEADROOM``, the new value must hold what the
peer can send after an XOFF, because a lossless frame whose first cell finds
the headroom use at or above it is dropped in ``DROP_PFC``.

Raising a reserve at run time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A commit that raises ``SHARED_LIMIT`` or ``GLOBAL_RESERVE`` needs no extra
step. A raised limit changes only which frames are dropped and when groups go
XOFF. A raised ``GLOBAL_RESERVE`` makes the shared pool smaller, and the free
shared pool stays empty while the shared use is above the smaller pool. Until
enough shared cells are freed, the free cells hold less than the new
``GLOBAL_RESERVE``, but no group can take more cells than before the commit,
so frames in flight still find the cells of the old value.

A commit that raises ``MIN_RESERVE[g]`` or ``HEADROOM[g]``, or that sets a bit
of ``LOSSLESS``, is different. The shared pool gives up the raise with the
commit, whatever its shared use. When the free shared pool is smaller than the
raise, the raise is held only by the free cells that ``GLOBAL_RESERVE`` and the
unused reserves and headroom of other groups already keep. A group below its
raised reserve, which is never dropped for the shared limit, and a lossless
group that fills its raised headroom can then take those cells until enough
shared cells are freed, and frames in flight, lossless frames included, can
find no cell and be discarded in ``DISC_ALLOC``. Because the free shared pool
can fill between your last read and the apply cycle, raise these settings in
these steps, where D is the sum of the raises:

#. Raise ``GLOBAL_RESERVE`` by D and commit.
#. Read ``SHARED_FREE`` until it is not zero. Count only the reads whose AR
   handshake comes 5 or more cycles after ``BVALID`` of the ``COMMIT`` write
   rises, because earlier reads can return the pool of the old settings. A
   value above zero shows that the shared use is below the smaller pool, so
   the free cells hold the raised ``GLOBAL_RESERVE`` beside every reserve and
   headroom. It stays so, because a shared cell is added only while the free
   shared pool is not empty, apart from the later cells of frames already
   admitted, which the old ``GLOBAL_RESERVE`` covers as usual.
#. Write the raised settings, lower ``GLOBAL_RESERVE`` by D, and commit them
   together. The shared pool keeps its size, and the D cells that
   ``GLOBAL_RESERVE`` held go to the raised settings.

For a group that the commit of step 3 makes lossless, count its whole
``HEADROOM[g]`` in D. A D larger than the sum of the raises is also safe, and
after step 3 the shared pool is that of the new settings in either case.
While ``GLOBAL_RESERVE`` is raised, the free shared pool is D cells smaller,
so lossless groups can go XOFF and lossy frames can be dropped sooner. Step 2
lasts as long as the shared cells above the smaller pool are held, for
example in a paused queue.

ECN and WRED
------------

Marking and WRED drops follow the depth of each egress queue. Every queue has
a probability P, out of 65,536, computed from its depth in cells
(``QUEUE_DEPTH``) and the settings of the port that owns the queue. In the
table, m and s are the mantissa and the shift of ``WRED_SLOPE``.

.. list-table::
   :header-rows: 1

   * - Depth
     - P
   * - Below ``WRED_MIN``
     - 0
   * - From ``WRED_MIN`` up to ``WRED_MAX`` - 1
     - min(((depth - ``WRED_MIN``) x m) >> s, 65,535)
   * - ``WRED_MAX`` or more
     - 65,536, and every eligible copy is hit

The slope is m / 2^(16 + s) of probability per cell. For a curve that reaches
Pmax at ``WRED_MAX``, choose m / 2^(16 + s) = Pmax / (``WRED_MAX`` -
``WRED_MIN``) with m as large as fits in 16 bits. For example, 20% over 4,800
cells is m = 44,739 and s = 14, and 1% over 100,000 cells is m = 54,976 and
s = 23. The ``WRED_MAX`` test comes first, so a ``WRED_MAX`` at or below
``WRED_MIN`` gives a step from 0 to 65,536 at ``WRED_MAX``.

Each egress port recomputes P for its 13 queues in turn, one queue per cycle,
and refreshes the P of a queue every 13 cycles. A frame whose admission is
decided in cycle t uses a P computed from the depth of a cycle between t-16
and t-4. When a depth is held for 16 cycles, the decision therefore uses
exactly that depth. With the decision cycle given in `Decision and count
times`_, the oldest depth that a frame's decision can see is that of 8 cycles
before the beat that completes its first cell, and the newest is that of 3
cycles after the beat that completes its second cell (4 cycles after its first
cell when it has only one). ``WRED_EN`` and the curves of every port take
effect with the rest of a commit, and `Shadowed settings`_ gives the cycle
from which every P follows the new curves.

A copy is eligible when bit q of ``WRED_EN`` of its destination port is set,
where q is the frame's queue. Every eligible copy takes one draw from the LFSR
of its ingress port, whatever the depth, the frame's ECN field and group, and
whatever the other admission checks decide. Every data frame with a non-empty
destination bitmap reaches admission, except a frame that ends inside its
first cell with the bad-frame flag or as a runt. When the draw is below P, the
copy is hit.

.. list-table::
   :header-rows: 1

   * - Frame
     - Hit copy
   * - IPv4 or IPv6 with ECN field ECT(0), ECT(1) or CE
     - Marked CE, never dropped by WRED
   * - Any other lossy frame
     - Dropped (WRED)
   * - Any other lossless frame
     - Sent unchanged

Lossy and lossless are the class that the frame takes at its first beat (see
`Shadowed settings`_), whatever ``LOSSLESS`` holds in its decision cycle.

A frame that arrives with CE leaves with CE. It counts as marked only when a
draw hits it. A marked copy carries its mark to the transmit port, where the
ECN field is set to CE and the IPv4 header checksum is updated.

CNPs (queue 12) are never marked or dropped by WRED and take no draw, so bit
12 of ``WRED_EN`` has no effect.

A lossy frame's copies meet the queue limit first and WRED second (see
`Admission and accounting`_). A frame counts once in ``DROP_QUEUE`` when a
queue limit cut one of its copies, and once in ``DROP_WRED`` when WRED cut one,
whether it was admitted or dropped for having no copy left. An admitted frame
that lost copies also counts once in ``ADMIT``. A frame dropped for the shared
limit, descriptors or replication counts that reason only. ``ECN_MARK`` counts
admitted frames with at least one marked copy. The per-queue counts of marks
and WRED drops count copies, each at its destination port and queue.

LFSR
~~~~

Each ingress port has one 32-bit Galois LFSR that shifts right, with the
feedback mask 0x80200003 (x^32 + x^22 + x^2 + x + 1). One step shifts the
state right by one bit and, when the bit shifted out was 1, XORs the mask
into the result. A draw is bits 15..0 of the state after its step.

The LFSR holds the reset value of ``LFSR_SEED`` from the first cycle after
reset. Every commit loads it with ``LFSR_SEED`` in cycle t + 85 (see `Shadowed
settings`_), whether or not the seed has changed, and a frame decided in
t + 86 or later draws from the loaded seed. A seed of zero loads 1. A
multicast frame takes its draws in ascending order of destination port. The
first eligible destination gets the state after one step, the next the state
after two steps, and so on, and the LFSR keeps the state after the last draw.
The draws of a frame decided in t + 85 are not specified. Commit while no
frames arrive when you need to predict every draw.

The table gives the first three steps from the reset seed of port 0
(0x1D872B41).

.. list-table::
   :header-rows: 1

   * - Step
     - State
     - Draw
   * - 1
     - 0x8EE395A3
     - 38,307
   * - 2
     - 0xC751CAD2
     - 51,922
   * - 3
     - 0x63A8E569
     - 58,729

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Frames from several ingress ports into one queue in one cycle
     - All are enqueued in that cycle. They leave in order of their enqueue cycle (the arrival stamp), and frames with the same stamp leave in round-robin order of their ingress ports. The order starts after the ingress port of the egress port's previous pop from any of its queues, and at port 0 after reset.
   * - Pop and enqueue on one sub-list in one cycle
     - Both take effect. A frame enqueued while the only frame of its sub-list is popped becomes the head directly.
   * - Queue limit checked by several ingress ports in one cycle
     - Each check sees the depth of the frame's decision cycle, without the frames decided in that cycle, and the depth counts the received cells of admitted copies. `Admission and accounting`_ bounds the excess over the limit.
   * - Admission decisions of several ports in one cycle
     - Limits of a (port, group) and of a queue are checked against the counts of the decision cycle, which do not hold the decisions of that cycle. The free shared pool is shared out in rotating port order. The first port of the order advances by one every cycle, wrapping to port 0, so every port is first once in any run of as many cycles as there are ports. When the pool has room for N cells, only the first N ports that ask in that cycle, counted from the first port, are admitted, and each admitted frame holds one cell of room for 12 cycles until its first cell is charged.
   * - WRED draws of one multicast frame
     - One per eligible destination, all in the frame's decision cycle, in the order given in `LFSR`_.
   * - Order across ingress ports
     - Exact while the heads of the queue's sub-lists are younger than 2^23 cycles (26 ms at 320 MHz). Beyond that the order among sub-list heads is free, and order within a sub-list always holds.
   * - Order per (ingress, egress, queue)
     - Always kept, including frames returned at the start gate by a pause.
   * - Unicast, multicast and CNP frames of one priority
     - Their relative order is free, because they sit in different queues.
   * - Two releases of one multicast cell in consecutive cycles
     - Both count, and the cell is freed once, after its last copy.
   * - A write of a shadowed register and ``COMMIT`` while frames flow
     - Every port takes the new set in the same cycle. `Shadowed settings`_ gives the set that classifies, admits and charges a frame that arrives across the commit.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
     - Counter
   * - Bad-frame flag on the last beat, or a start-of-frame beat while the frame is open
     - Frame discarded, its cells released
     - ``DISC_BAD``
   * - Frame longer than 9,212 stream bytes
     - Discarded once it passes the maximum, the rest consumed
     - ``DISC_OVERSIZE``
   * - Frame other than a MAC control frame shorter than 60 stream bytes
     - Discarded
     - ``DISC_RUNT``
   * - Empty destination bitmap
     - Dropped at its first cell
     - ``DISC_EMPTY``
   * - Lossy admission refusal
     - Dropped at its first cell
     - ``DROP_SHARED``, ``DROP_QUEUE``, ``DROP_WRED``, ``DROP_DESC``, ``DROP_REPL``
   * - Lossless frame with full headroom
     - Dropped at its first cell
     - ``DROP_PFC``
   * - No cell can be allocated (see `Cell allocation`_), the port's record is full (see `Discards for a full record`_), or the port's replication queue is full (see `Admission and accounting`_), before the receive FIFO would overflow
     - Frame discarded, never truncated
     - ``DISC_ALLOC``
   * - Bad or unexpected MAC control frame
     - Dropped
     - ``CTRL_DROP``
   * - AXI4-Lite access to an unmapped address, or write to a read-only register or a counter
     - SLVERR, no effect
     - 

Cell allocation
~~~~~~~~~~~~~~~

The banks of the buffer are used in pairs, bank b together with bank b + 16 in
the large build and b + 4 in the small build, which gives one pair per port.
In each cycle every pair is offered to at most one port, and a port that asks
for a cell takes one from the pair it is offered. The pairs rotate over the
ports by one step a cycle. A port that asked in the previous cycle while the
pair it would be offered next holds no free cell is offered instead a pair
that holds free cells and whose own port did not ask. When such ports
outnumber such pairs, they take the pairs in turn. A link half (the rows of
one parity in one bank) that holds one of the two newest cells of another
port's open frame is not offered, so a pair whose free cells all lie in such
halves counts as holding none.

A port that receives at line rate in the large build completes at most 0.878
cells a cycle, which is the two cells of a 69 B frame in its 89 B of wire time
at 100 Gb/s. Because a port that is offered a pair with free cells takes one
cell a cycle, no frame is discarded in ``DISC_ALLOC`` for want of an offered
cell while the ports that write are no more than the pairs that hold free
cells. A pair holds at most 8,192 cells in the large build and 4,096 in the
small build. With N ports writing you can therefore rely on this while more
than 8,192 x (N - 1) cells are free in the large build and 4,096 x (N - 1) in
the small build.

When more ports write than pairs hold free cells, each of those pairs takes
one write a cycle, although its two banks could take two, and the writing
ports share the pairs in turn. A port at line rate in the large build then
writes fewer cells than it receives, and its frames can be discarded in
``DISC_ALLOC`` although cells are free. With one pair and two such ports, each
port writes 0.500 cells a cycle (``make unit-alloc``).

Discards for a full record
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each ingress port records the address of every cell that it writes, 256 cells
at most. A cell leaves the record when its frame is closed as a good frame, or,
when its frame is discarded, once its release has been issued to the buffer.
While the record is full the port writes no cell, and a frame whose cell then
meets a full receive FIFO (8 cells in the small build, 32 in the large build)
is discarded and counted in ``DISC_ALLOC`` although cells are free.

While a port's record holds more than 160 cells, its discards are urgent. The
release unit of a bank takes an urgent discard ahead of every other release,
and the ports with urgent discards take the bank in turn, one release each.
The oldest waiting discard of such a port is therefore taken within k cycles,
where k is the number of ports whose discards are urgent (at most 4 in the
small build and 16 in the large build). The urgency starts 2 cycles after the
record passes 160 cells, and a taken discard leaves room in the record 2
cycles after it is taken. The record issues the discards of a frame two a
cycle, with one cycle between frames, which keeps ahead of the bank except
with k of 1 and frames of one cell. A record can fill only if its port writes
at least 95 + floor((n - 4) / k) cells within some n cycles, counted from the
cycle in which the record passes 160 cells.

In the small build and the reduced build a cell takes 4 beats, and k is at
most the 4 ports (2 in the reduced build). A port at 25 Gb/s receives at most
0.22 cells a cycle whatever its frame lengths, and a port at one beat a cycle
with frames of 9,216 B receives one cell in 4 cycles. Neither can fill its
record with its 8 receive FIFO cells added, so no frame is lost for a full
record, even while every port discards long frames into one bank. Above 25
Gb/s, frames whose last cell is short add up to one cell per frame, and you
must check the rule above for them.

A large-build port at 100 Gb/s receives at most 0.88 cells a cycle (frames of
69 B) and 0.48 frames of one cell a cycle. Its record cannot fill while no
other port's discards are urgent at the same time (k of 1). With frames of
9,216 B the port still receives 0.61 cells a cycle, which is more than one
cell in 2 cycles. While the discards of two or more large-build ports are
urgent at once, the specification therefore gives no bound, and a frame, a
lossless one included, can be lost in ``DISC_ALLOC`` although cells are
free.
