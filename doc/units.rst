Unit boundaries
===============

The units of the block meet at the request and response structs of ``rtl/common/krn_types.svh``, which the top derives from the configuration and passes to each unit as type parameters.


General
-------

The block has one clock ``clk`` and one reset ``rst_n``. The reset is active low, asserted asynchronously and already synchronized in the top. ``init_done`` is the AND of the allocator's, the buffer's and the queue manager's own ``init_done``, and it rises once after reset. Until then the ingress holds ``rx_tready`` low and the egress holds ``tx_tvalid`` low.

Every stream has the same byte order. Byte i of a frame beat is ``tdata[8*i +: 8]`` with ``tkeep[i]``. Keep is contiguous from byte 0, and only a frame's last beat may be partial. The streams carry no FCS, and a wire frame of N bytes is N-4 stream bytes. ``desc.len`` and the other lengths are in stream bytes. A cell holds 64 stream bytes. Cell j of a frame holds bytes 64j to 64j+63 with byte 0 at ``data[7:0]``, and a frame has ceil(len/64) cells. A cell is one 512-bit beat in the large build and four 128-bit beats in the small build.

The receive tuser (``rx_user_t``) has the fields below. The transmit tuser is the start-of-frame bit alone.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - sof
     - First beat of a frame
   * - bad
     - Bad frame, valid on the last beat
   * - tc
     - Traffic class, on the first beat
   * - dest
     - Destination port bitmap, on the first beat

Each egress port has the queues below.

.. list-table::
   :header-rows: 1

   * - Queue
     - Frames
   * - 0 to 7
     - Unicast, selected by the frame's traffic class
   * - 8 to 11
     - Multicast (a frame with two or more destination bits), queue 8 + port_cfg.tc_mc_queue[tc]
   * - 12
     - CNP, a unicast frame detected as CNP (UDP destination port 4791 and BTH opcode 0x81)

The priority is dscp_prio[DSCP] when trust_dscp is set and the frame is IPv4 or IPv6. Otherwise it is pcp_prio[PCP of the outer tag] when the frame has a VLAN tag, and default_prio when it has none. The group is prio_group[prio] (0 to 4), and group 4 is the lossy group. A group g below 4 is lossless when port_cfg.lossless[g] is set. A frame is ECT when its ECN field is 01 or 10, and CE when it is 11.

A queue q of egress port e is blocked by PFC while any priority in port_cfg[e].queue_prios[q] is paused. The set has 8 bits per queue and is not a single priority. Both the scheduler and the start gate use this rule.

Counter event structs are one-cycle pulses, one bit per count.

Ingress -> allocator (krn_cell_alloc), same cycle
-------------------------------------------------

``alloc_req.want`` means that the ingress has an admitted, complete cell ready to write in this cycle. ``alloc_rsp.grant`` and ``alloc_rsp.addr`` come back combinationally in the same cycle from registered allocator state. On a grant the ingress writes that cell in the same cycle, with ``cell_wr_valid`` = 1 and ``cell_wr.addr`` set to the granted address. Without a grant it keeps the cell and asks again in the next cycle. A refusal is a one-cycle wait, never a discard.

``alloc_req.done`` pulses in the cycle in which a frame's cell sequence ends. That is the cycle of its last cell's grant or a later one, or the cycle in which the frame is discarded. The port's ownership of the link half ends with it.

In cycle t, port p is offered banks (p + t) mod NumBanks and (p + NumPorts + t) mod NumBanks, where NumBanks = 2 x NumPorts in both builds. No two ports therefore share a bank in a cycle. The port takes the offered bank with more free cells among those whose free list of the needed row parity is non-empty and whose link half is not owned by another port.

Ingress -> cell buffer
----------------------

``cell_wr_valid[p]`` and ``cell_wr[p]`` carry addr and data (the 64-byte cell). For cell k >= 2 of a frame they also carry ``link_valid`` = 1 with ``link_addr`` set to the address of cell k-2, and the buffer writes addr into the link entry of cell k-2 (the next-but-one link). Cells 0 and 1 of a frame are in its descriptor. The links of a frame's last two cells are never written or read.

Read engine <-> cell buffer
---------------------------

``rd_valid[b]`` with ``rd_req[b].row`` in cycle t gives ``rd_rsp_valid[b]`` with ``rd_rsp[b]`` {data, link} in cycle t + Cfg.bank_read_latency (2). Each bank takes one read and one write per cycle. The link returned is the cell's next-but-one link. Reads never free cells.

Releases -> cell buffer
-----------------------

Sources 0 to NumPorts-1 are the ingress ports (discards), and sources NumPorts to 2*NumPorts-1 are the egress ports (cells sent). Each source drives ``rel_valid[s][1:0]`` and ``rel[s][1:0]``. In a cycle where ``rel_ready[s]`` = 1, every valid lane is accepted. ``rel_ready`` depends on registered state only. Inside the buffer each source has a pending queue. Up to two releases per source per cycle are issued to the per-bank release units from a window of the four oldest, in any order, and each bank's release unit takes one release per cycle.

Ingress port p drives ``rel_urgent[p]`` from a flop while its record holds more than 160 cells (those of its open frame, of discarded frames not yet released and of good frames behind them), and the crossbar registers it once more. The urgent discards of a bank take it ahead of every other release, and the urgent sources take turns by source rather than by lane, one release each. Otherwise, while releases of ingress and egress sources both wait for a bank, the ingress sources take three of every four of its cycles, and each kind takes turns in round robin. An urgent grant leaves that count of four as it was. An ingress port stops writing while it records 256 cells and loses frames once its receive FIFO fills. A late egress release only delays the port's next frame.

A port's oldest waiting release is offered every cycle, and the two lanes of a source never go to one bank, so the urgent discards of k ports wait at a bank as k requests at most, and the oldest of each is taken within k cycles. The record sees a taken discard 2 cycles later and issues discards two a cycle with one cycle between frames, so an urgent port's record loses at least one cell in every k cycles from the fourth cycle after it passes 160 cells (one cell in 2 cycles for frames of one cell). A small-build port writes at most one cell in 4 cycles from full cells and 0.22 cells a cycle at 25 Gb/s, and k is at most 4, so its record stays near 160 and its 8 receive FIFO cells fit in the 95 cells below 256. A large-build port can write one cell a cycle, which only k of 1 covers.

A port is offered a given bank in one of every ``NumPorts`` cycles, so its own writes reach a bank in no more than that share of cycles, which is no more than the share of the turns of k urgent ports. A half that holds one of a port's two newest cells is offered to no other port, and a discarded frame closes at least one cycle after its last write, so a half takes a discarded cell in at most one of every three cycles, and a bank in at most two of every three. That is below the three in four that discards are given, and over a long run it leaves the egress releases of a bank at least one of every three cycles while discards are urgent there.

A release with ``rel.discard`` = 1 is an ingress discard of a frame that was never enqueued, and it frees the cell at once whatever its count. Otherwise ``copies`` = 1 frees the cell. With ``copies`` > 1 the release increments the cell's count RAM entry, with forwarding for back-to-back releases of one cell, and the cell is freed and the entry cleared when the count reaches ``copies``.

A freed cell gives ``free_valid[b]`` and ``free_row[b]`` to the allocator, for its free list of that row's parity. It also gives ``free_evt[b]`` {iport, group} to admission, which undoes the (port, group) charge.

The egress fills ``rel.queue_id`` with the frame's queue. The top turns each accepted egress lane into a queue-depth decrement for admission (``deq_fire``, ``deq_queue``).

Ingress <-> admission (krn_admission)
-------------------------------------

Each frame makes one ``adm_req_valid[p]``, at its first cell, or at its second cell when a CNP check needs bytes past the first 64. A port makes at most one request per cycle. Exactly one ``adm_rsp_valid[p]`` answers each request, in request order per port, a fixed pipeline latency later (at most 6 cycles). The ingress does not depend on the exact latency. The answer has the fields below.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``adm_rsp.admit``
     - Set when the frame is admitted
   * - ``reason``
     - krn_drop_e, DropNone when admitted
   * - ``dest``
     - Admitted destinations, the request's bit for unicast
   * - ``mark``
     - Per-destination ECN mark from the WRED decision

No cell of a frame is written before its admission answer. A dropped frame writes no cell.

``charge_valid[p]`` and ``charge[p]`` come once per cell written by ingress p, in the cycle of its cell write, with the frame's ``group``, its admitted destinations ``dest`` and its ``queue_id``.

Queue depth is charged on the receive side, not at the write. ``queue_cells[p]``, ``queue_dest[p]`` and ``queue_id[p]`` come from ``krn_ingress_qcharge``, which adds ``queue_cells[p]`` cells to depth[e][``queue_id[p]``] for every bit e of ``queue_dest[p]``. The ingress resolves a frame in the cycle after its answer. The cells of an admitted frame that entered the receive FIFO up to that cycle are charged together in it, and each later cell is charged in the cycle it enters the FIFO. A charge counts in the depth from 3 cycles later. Each egress release lane (``deq_fire[e][l]``, ``deq_queue[e][l]``) subtracts one cell. When an admitted frame is discarded at its end, ``cancel_cells[p]`` gives the cells it received, and ``charge[p].dest`` and ``charge[p].queue_id`` still name its queues in the ``cancel_valid[p]`` cycle. Admission subtracts those cells from every such queue in one step, 3 cycles later. A discarded frame's cells therefore never reach a release lane of the depth.

``desc_free[p]`` gives the free descriptors of ingress p's pool, from the queue manager. Admission holds one descriptor for every copy of an admitted frame, from its answer until the copy's enqueue (``enq_fire[p]``). When the ingress discards the frame at its end, the hold ends with ``cancel_valid[p]`` and the frame's ``cancel_copies[p]``. A lossy frame is admitted only when its requested copies fit in the free descriptors less the held ones and less ``DESC_RESERVE``, and is dropped as ``DropDesc`` otherwise. The held count reaches the check 3 cycles after an answer, so the check of a frame also takes off the requested copies of the port's frames admitted in the 3 decision cycles before its own. A lossy frame can therefore be refused while a few descriptors are still free, at most the copies that queue limits removed from those admissions. Lossless groups go XOFF when the free descriptors less the held ones fall below the port's lossless headroom. ``repl_backlog[p]`` (the copies waiting in p's replicator) feeds the replication limits only.

``qevt[p]`` (``adm_qevt_t``) comes in the cycle of ``adm_rsp_valid[p]``. It carries the frame's queue and the destinations marked, dropped by WRED and dropped with full headroom, for the per-queue counters of the CSR block.

``xoff[p][g]`` is a level that is set while lossless group g of port p is XOFF. A change reaches krn_pfc_ctrl directly. PFC control raises ``pfc_valid`` with a ``pfc_frame`` that lists the group's priorities in the new state no later than 8 cycles after the first cycle of the new level, while ``PFC_CTRL`` bit 1 is set.

Ingress -> replicator (krn_mc_repl) -> queue manager (krn_qm)
-------------------------------------------------------------

``frame_valid``, ``frame`` and ``frame_ready`` carry at most one frame end per port per cycle, with valid held until ready. They carry only frames that were admitted and passed every check. The frame has the fields below.

.. list-table::
   :header-rows: 1

   * - Field
     - Contents
   * - ``frame.desc``
     - cell0, cell1, len, prio, queue_id, group, ect, vlans (0 to 2), ip_ver (0 none, 1 IPv4, 2 IPv6), copies (popcount of frame.dest)
   * - ``frame.dest``
     - Admitted destinations
   * - ``frame.mark``
     - Per-destination marks
   * - ``frame.cells``
     - Cells of the frame

The replicator issues one enqueue per cycle, with ``enq.eport`` set to a destination and ``enq.desc`` set to frame.desc with mark = frame.mark[eport]. ``enq_ready[p]`` from the queue manager is registered and means that ingress p's descriptor pool has a free entry. ``backlog`` counts the copies not yet enqueued. Every copy in ``backlog`` is also held by admission.

The replicator takes the next frame from a queue of 16 frames in flops. In the large build the queue holds 1,024 frames, and a frame that finds a frame ahead of it in RAM or the flops full is written to a RAM of 1,024 frames, from which the flops are refilled one frame a cycle. While the RAM is empty a frame goes straight to the flops, so it enters and leaves at the times of the small build. ``frame_ready`` is low while the queue is full. Lossless frames skip the descriptor check, so the held count can pass the pool while a burst of short multicast frames waits in the queue. It is wide enough for a full queue of frames with 16 copies.

Scheduler / egress <-> queue manager
------------------------------------

``pop_valid[e]`` with ``pop_req[e].queue_id`` comes at most once per cycle per egress port, and only for a queue whose ``nonempty[e][q]`` is 1 and whose ``pop_hold[e][q]`` is 0 in that cycle. ``nonempty[e][q]`` is 1 while the queue holds a frame that no earlier pop has taken. It is counted from the lengths of the queue's sub-lists, less the pop of the previous cycle whose pick is still pending, so back-to-back pops of a queue with one frame cannot happen. An accepted enqueue shows in ``nonempty`` within 2 cycles.

``pop_hold[e][q]`` is 1 while a pop of the queue could reach a pick that passes over a sub-list whose head is not yet known. After two pops of one sub-list in a row, its next head is known only when the pool read of the first pop returns its link. The hold is set when a sub-list of the queue holds a frame and its head is not known. While a pick of the queue is pending, it is also set when a sub-list holds two frames or more and its successor is not known, because that sub-list may be the winner. The hold comes from registered state only. The scheduler decides a held queue as usual but does not pop it in that cycle, so no lower queue passes a held strict or CNP queue, and a held DWRR queue keeps its turn. ``a_pop_not_held`` in ``krn_qm`` and ``krn_sched`` and ``a_pick_heads_known`` in ``krn_qm`` check the rule.

``pop_rsp_valid[e]`` and ``pop_rsp[e]`` {iport, desc} return in pop order. They return 4 cycles after the pop when no other egress port reads the same ingress pool in that cycle, and later under pool conflicts. Consumers do not rely on a fixed latency, and the scheduler keeps at most ``window_frames`` pops of a port outstanding. The popped frame is the sub-list head with the oldest 24-bit wrap-aware arrival stamp among the queue's 16 sub-lists, with ties taken in round robin. Order within a sub-list is FIFO. The descriptor entry returns to its pool at the pool read that serves the pop, 2 cycles after the pop when no other egress port reads the same pool, and ``desc_free`` counts it from the next cycle.

Pool reads wait in a read queue of ``window_frames`` entries per egress port, and only the head of each queue asks for its pool. Each pool's arbiter starts its search at the egress port after the one it served last, and a waiting head is granted within NumPorts - 1 cycles. With at most ``window_frames`` pops outstanding, a pop therefore returns within NumPorts x ``window_frames`` + 3 cycles (259 in the large build, 67 in the small build). ``a_wait_bounded`` in ``krn_qm_rd_arb`` and ``a_pop_latency_bounded`` in ``krn_qm`` assert the two bounds. The pop bound is nearly reached when every egress port holds a full window of pops from one pool, because that pool serves one read per cycle.

``pick_len_valid[e]`` and ``pick_len[e]`` give the stream length of the frame popped in the previous cycle, exactly one cycle after every pop, from the head that the stamp pick chose. The crossing blocks keep each frame's length beside its index and stamp, and the pool's link entry carries it for a refill. The scheduler charges the shapers with it. ``a_pick_len_follows_pop`` in ``krn_sched`` checks the timing.

``pop_rsp`` goes to both the scheduler, for the DWRR byte counts, and the egress, for the window entry.

Scheduler <-> egress
--------------------

The egress holds the in-flight window (frames popped or re-served and not yet started) and the return store. ``window_free`` gives the free window slots. The scheduler counts its own decisions whose frames have not yet arrived and never overfills the window.

``ret_pending[q]`` is set while queue q has returned frames waiting. The scheduler serves such a queue with ``serve_valid`` and ``serve_queue`` instead of popping it, returned frames first and the oldest first. The egress answers each serve with ``served_valid``, ``served_len`` and ``served_queue`` when the frame re-enters the window.

Egress <-> read engine
----------------------

``rd_frame_valid``, ``rd_frame`` and ``rd_frame_ready`` hand the descriptor of each window frame from the egress to the read engine in window order. The read engine holds up to Cfg.window_frames frames per port and prefetches their cells in order into a per-port buffer of Cfg.prefetch_cells cells. Cells 0 and 1 come from the descriptor and the rest through the links returned with each cell, with up to two bank grants per port per cycle.

``beat_valid``, ``beat`` and ``beat_ready`` carry the beats of the head frame in order. Each beat has data, keep, last (frame end), cell_end (last beat of a cell) and cell_addr (the cell this beat came from).

``cell_skip`` is a level from the egress. While it is set, the next beat carries the whole front cell, with cell_end set, and with last set on the frame's last cell. The egress sets it for a drained frame, which needs only the release of each cell.

``rd_stat`` carries head_valid, head_cells and head_all. head_cells counts the cells of the head frame that are in the buffer, from the frame's first cell not yet sent. head_all is set when every remaining cell of the head frame is in the buffer.

``head_drop`` is a one-cycle pulse that returns the head frame, and it comes only before the head frame's first beat was accepted. The read engine discards the frame's buffered cells and any of its reads still in flight, and moves on to the next frame.

The start gate starts a frame only when no priority in its queue's set is paused in that cycle and enough of the frame is buffered. That is head_all for a short frame and head_cells >= Cfg.gate_cells for a long one.

PFC control (krn_pfc_ctrl) <-> ingress, egress, admission
---------------------------------------------------------

``ctrl_valid`` and ``ctrl_beat`` carry every beat of a received frame whose EtherType (bytes 12 and 13, both with ``tkeep`` set) is 0x8808, with ``last`` and ``bad`` (the bad flag of the last beat). The ingress never writes these frames to the buffer. PFC control checks the destination 01-80-C2-00-00-01, the opcode (0x0101 PFC, 0x0001 PAUSE) and the length, and drops and counts the rest.

``paused[8]`` is a level per priority to the scheduler and the start gate. No new frame of a paused priority may start later than 12 cycles after the last beat of the received PFC frame on rx.

``pfc_valid``, ``pfc_frame`` and ``pfc_ready`` carry a PFC frame request from PFC control. The egress asserts ``pfc_ready`` in the cycle in which it starts that frame between data frames, before the next data frame, and takes ``pfc_frame`` then. The egress builds the frame from these fields in order:

- destination 01-80-C2-00-00-01,
- source port_cfg.station,
- EtherType 0x8808,
- opcode 0x0101,
- class-enable vector, 16 bits big endian with the low byte equal to class_enable,
- eight 16-bit big-endian pause times for priorities 0 to 7,
- zero padding to 60 stream bytes.

Byte 0 of the stream is the most significant byte of each address.

PFC watchdog (krn_pfc_watchdog) <-> PFC control, egress, scheduler, CSR
-----------------------------------------------------------------------

One watchdog per egress port takes the raw ``paused`` levels of PFC control, the PFC receive events and ``nonempty`` of the queue manager. From the egress it takes ``queue_held`` (a returned frame waits, per queue) and ``started`` (a data frame of a priority started).

``drain[8]`` is a level per priority. The top masks ``paused`` with it for the scheduler and the start gate. The scheduler serves a draining queue despite pause and shapers. The egress drains, instead of sending, every frame of a queue whose priority set holds a draining priority.

``evt`` (``krn_wd_evt_t``, with fire, restore and storm pulses) and ``state`` (``krn_wd_state_t``, with draining and storm levels) go to the CSR block.

CSR block (krn_csr) -> every unit
---------------------------------

``port_cfg[p]`` (``krn_port_cfg_t``) holds in flops the settings in force that units read in every cycle. ``glb_cfg`` holds ``GLOBAL_RESERVE`` in force. Both change only in the cycle after a register write's command cycle, for settings that are not shadowed, or in the apply cycle of a commit, for the shadowed settings of every port and ``GLOBAL_RESERVE`` together.

The register values sit in one settings RAM per port (256 x 32 bits), which is the shadow store and the read path. A port-setting write reads its old word in t + 1, with t as defined under Register access in the interface specification. It merges, cuts and clamps the word once in its command cycle (t + 2). The merged word is written back to the RAM in that cycle, and the fields of a plain register in ``port_cfg`` load it from the same bus. A commit reads word k of every port's RAM in the same cycle and stages the shadowed words per port. It puts every staged set into force in one apply cycle, so no unit sees two sets at once.

CSR block -> admission
----------------------

``wred_queue`` and ``wred_curve[p]`` (``krn_wred_curve_t``, with min, max, mantissa and shift) give the WRED curve in force of one queue of every egress port per cycle. The queue is 0 in the first cycle after reset, then 1 to 12 and 0 in turn. ``krn_adm_wred_curve`` takes the depth of ``wred_queue`` in the same cycle, which refreshes P every 13 cycles. The curves come from a RAM of two banks, and a commit writes the spare bank and flips it in its apply cycle.

``seed_load`` pulses in the apply cycle of a commit, and ``seed[p]`` is then ``LFSR_SEED`` of port p. ``krn_adm_wred_draw`` of port p resets its state to ``krn_lfsr_reset_seed(p)`` and loads ``seed[p]`` (1 for a seed of zero) on ``seed_load``.

``krn_adm_pool`` delays ``global_reserve`` so that the pool and the buffer room take it from the same cycle as the registered reserve sums of the ports.

``shared_free`` goes back to the CSR block for ``SHARED_FREE``. It is ``pool_free`` of ``krn_adm_pool`` a cycle late, registered in ``krn_admission`` so that the net to the CSR block starts at a flop of its own and adds no load to ``pool_free``, which every port's checks read.

Events -> CSR block (krn_csr)
-----------------------------

Each port's counters sit in one counter RAM behind a pending count per counter in flops. Every cycle one pending count is folded into its RAM entry, with forwarding between back-to-back folds of one entry. Every counter is therefore folded at least once every 192 cycles, and a counter read is itself a fold.

Per-queue events arrive from ``adm_qevt``, up to one per ingress port and cycle on one queue. They also arrive from the egress events, ``tx_frame`` or ``wd_drop`` with ``queue_id`` and ``len``. The egress never raises ``tx_frame`` and ``wd_drop`` in one cycle.

Common modules
--------------

Both file lists also carry ``krn_lfsr`` and ``krn_rr_arb``, which no unit of ``krn_tm`` instantiates. ``krn_lfsr`` resets its state to 1, a ``load`` wins over a ``step`` in the same cycle, and a ``seed`` of zero loads 1. The grant of ``krn_rr_arb`` is combinational, so ``out_idx`` and ``out_data`` follow ``req`` and can change while ``out_valid`` is high and ``out_ready`` is low. Its pointer moves to the winner only when the output is accepted, and request 0 comes first after reset.
