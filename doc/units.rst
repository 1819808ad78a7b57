Unit boundaries
===============

The units of the block meet at the request and response structs of ``rtl/common/krn_types.svh``, which the top derives from the configuration and passes to each unit as type parameters. This page gives the rules each boundary follows.


General
-------

- One clock ``clk``, one reset ``rst_n`` (already synchronized in the top, active low, asynchronous assert). ``init_done`` (AND of the allocator's, buffer's and queue manager's own ``init_done``) rises once after reset; until then the ingress holds ``rx_tready`` low and the egress holds ``tx_tvalid`` low.
- Stream byte order everywhere: byte i of a frame beat is ``tdata[8*i +: 8]`` with ``tkeep[i]``; keep is contiguous from byte 0 and only a frame's last beat may be partial. The streams carry no FCS: a wire frame of N bytes is N-4 stream bytes. ``desc.len`` and lengths are stream bytes. A cell holds 64 stream bytes, cell j of a frame holds bytes 64j..64j+63 with byte 0 at ``data[7:0]``; a frame has ceil(len/64) cells. Large build: one 512-bit beat per cell; small build: four 128-bit beats per cell.
- Receive tuser (``rx_user_t``): sof (first beat of a frame), bad (valid on the last beat), tc (traffic class, first beat), dest (destination port bitmap, first beat). Transmit tuser is the start-of-frame bit alone.
- Queues per egress port: 0..7 unicast, selected by the frame's traffic class; 8..11 multicast (a frame with two or more destination bits), queue 8 + port_cfg.tc_mc_queue[tc]; 12 the CNP queue (a unicast frame detected as CNP: UDP destination port 4791 and BTH opcode 0x81). Priority: with trust_dscp and an IPv4/IPv6 frame, dscp_prio[DSCP]; otherwise with a VLAN tag, pcp_prio[PCP of the outer tag]; otherwise default_prio. Group: prio_group[prio] (0..4; 4 is the lossy group); a group g<4 is lossless when port_cfg.lossless[g]. ECT: ECN field 01 or 10; CE: 11.
- A queue q of egress port e is blocked by PFC while any priority in port_cfg[e].queue_prios[q] is paused (an 8-bit set per queue, not a single priority). Both the scheduler and the start gate use this rule.
- Counter event structs are one-cycle pulses, one bit per count.

Ingress -> allocator (krn_cell_alloc), same cycle
-------------------------------------------------

- ``alloc_req.want`` = the ingress has an admitted, complete cell ready to write this cycle. ``alloc_rsp.grant`` and ``alloc_rsp.addr`` come back combinationally in the same cycle from registered allocator state. On grant the ingress writes that cell in that same cycle (``cell_wr_valid``=1, ``cell_wr.addr`` = granted address); without grant it keeps the cell and asks again next cycle (a refusal is a one-cycle wait, never a discard).
- ``alloc_req.done`` pulses in the cycle a frame's cell sequence ends (with or after its last cell's grant, or when the frame is discarded): the port's link-half ownership ends.
- Offer: in cycle t, port p is offered banks (p + t) mod NumBanks and (p + NumPorts + t) mod NumBanks (NumBanks = 2 x NumPorts in both builds), so no two ports share a bank in a cycle. The port takes the offered bank with more free cells among those whose free list of the needed row parity is non-empty and whose link half is not owned by another port.

Ingress -> cell buffer
----------------------

- ``cell_wr_valid[p]``, ``cell_wr[p]``: addr, data (the 64-byte cell), and for cell k >= 2 of a frame ``link_valid``=1 with ``link_addr`` = address of cell k-2: the buffer writes the link entry of cell k-2 := addr (the next-but-one link). Cells 0 and 1 of a frame are in its descriptor. The links of a frame's last two cells are never written or read.

Read engine <-> cell buffer
---------------------------

- ``rd_valid[b]`` with ``rd_req[b].row`` in cycle t gives ``rd_rsp_valid[b]`` with ``rd_rsp[b]`` {data, link} in cycle t + Cfg.bank_read_latency (2). One read and one write per bank per cycle. The link returned is the cell's next-but-one link. Reads never free cells.

Releases -> cell buffer
-----------------------

- Sources 0..NumPorts-1 are the ingress ports (discards), NumPorts..2*NumPorts-1 the egress ports (cells sent). Each source drives ``rel_valid[s][1:0]`` and ``rel[s][1:0]``; in a cycle where ``rel_ready[s]``=1 every valid lane is accepted. ``rel_ready`` depends on registered state only. Inside the buffer each source has a pending queue; up to two releases per source per cycle are issued to the per-bank release units from a window of the four oldest, in any order; each bank's release unit takes one release per cycle.
- While releases of ingress and egress sources both wait for a bank, the ingress sources take three of every four of its cycles, and each kind takes turns in round robin. An ingress port stops writing while it records 256 cells (those of its open frame and the discarded ones not yet released) and loses frames once its receive FIFO fills, whereas a late egress release only delays the port's next frame.
- A port's oldest waiting release is offered every cycle, and the two lanes of a source never go to one bank, so the discards of k ports wait at a bank as k releases at most. With k of 3 or fewer the oldest discard of each is taken within 4 cycles, and with k of 1 in three of every four. A small-build port writes at most one cell in 4 cycles, because a cell takes 4 beats, so within that bound its record holds at most the 145 cells of a discarded frame, the 8 cells of its receive FIFO and the 10 releases in its output lanes and queue (163). The discards waiting at a frame's close, its own and those of earlier frames, then leave within 4 x 163 cycles of the close, which comes at most 11 cycles after its last beat, hence the 700 cycles of the interface specification. A large-build port at three beats in four cycles beside no other port's discards keeps at most 145 + 32 + 10 = 187 cells, and they leave within 4/3 x 187 cycles of a close that comes at most 35 cycles after its last beat, hence 300 cycles.
- A port is offered a given bank in one of every ``NumPorts`` cycles, so its own writes reach a bank in no more than that share of cycles. A half that holds one of a port's two newest cells is offered to no other port, and a discarded frame closes at least one cycle after its last write, so a half takes a discarded cell in at most one of every three cycles, and a bank in at most two of every three, which is below the three in four that discards are given.
- ``rel.discard``=1 (ingress discard of a frame never enqueued): the cell is freed at once whatever its count. Otherwise ``copies``=1 frees the cell; ``copies``>1 increments the cell's count RAM entry (with forwarding for back-to-back releases of one cell) and frees the cell and clears the entry when the count reaches ``copies``.
- A freed cell gives ``free_valid[b]``/``free_row[b]`` to the allocator (its free list of that row's parity) and ``free_evt[b]`` {iport, group} to admission, which undoes the (port, group) charge.
- The egress fills ``rel.queue_id`` with the frame's queue; the top turns each accepted egress lane into a queue-depth decrement for admission (``deq_fire``, ``deq_queue``).

Ingress <-> admission (krn_admission)
-------------------------------------

- One ``adm_req_valid[p]`` per frame, at its first cell (or its second cell when a CNP check needs bytes past the first 64), at most one per port per cycle. Exactly one ``adm_rsp_valid[p]`` answers each request, in request order per port, a fixed pipeline latency later (at most 6 cycles). The ingress does not depend on the exact latency. ``adm_rsp.admit``, ``reason`` (krn_drop_e, DropNone when admitted), ``dest`` (admitted destinations; for unicast the request's bit), ``mark`` (per-destination ECN mark from the WRED decision).
- No cell of a frame is written before its admission answer. A dropped frame writes no cell.
- ``charge_valid[p]``, ``charge[p]``: one per cell written by ingress p (same cycle as its cell write), with the frame's ``group``, its admitted destinations ``dest`` and its ``queue_id``.
- Queue depth is charged per written cell: each ``charge_valid[p]`` adds one cell to depth[e][``charge[p].queue_id``] for every bit e of ``charge[p].dest``, counted from 3 cycles after the write. Each egress release lane (``deq_fire[e][l]``, ``deq_queue[e][l]``) subtracts one cell. When an admitted frame is discarded at its end, ``cancel_cells[p]`` gives the cells it wrote and ``charge[p].dest`` and ``charge[p].queue_id`` still name its queues in the ``cancel_valid[p]`` cycle, and admission subtracts those cells from every such queue in one step, 3 cycles later. A discarded frame's cells therefore never reach a release lane of the depth.
- ``desc_free[p]`` gives the free descriptors of ingress p's pool, from the queue manager. Admission holds one descriptor for every copy of an admitted frame, from its answer until the copy's enqueue (``enq_fire[p]``) or until the ingress discards the frame (``cancel_valid[p]`` with the frame's ``cancel_copies[p]``, at its end). A lossy frame is admitted only when its requested copies fit in the free descriptors less the held ones and less ``DESC_RESERVE``, and is dropped as ``DropDesc`` otherwise. The held count reaches the check 4 cycles after an answer, so the check also takes off the requested copies of the port's admissions of the last 3 cycles. A lossy frame can therefore be refused while a few descriptors are still free, at most the copies that queue limits removed from those admissions. Lossless groups go XOFF when the free descriptors less the held ones fall below the port's lossless headroom. ``repl_backlog[p]`` (copies waiting in p's replicator) feeds the replication limits only.
- ``qevt[p]`` (``adm_qevt_t``): in the cycle of ``adm_rsp_valid[p]``, the frame's queue and the destinations marked, dropped by WRED and dropped with full headroom, for the per-queue counters of the CSR block.
- ``xoff[p][g]``: level, lossless group g of port p is XOFF. A change reaches krn_pfc_ctrl directly, and PFC control requests a PFC frame within 8 cycles of the admission decision that caused it, counted end to end.

Ingress -> replicator (krn_mc_repl) -> queue manager (krn_qm)
-------------------------------------------------------------

- ``frame_valid``/``frame``/``frame_ready`` (valid held until ready), one frame end per port per cycle at most, only for frames that were admitted and passed every check. ``frame.desc`` holds cell0, cell1, len, prio, queue_id, group, ect, vlans (0..2), ip_ver (0 none, 1 IPv4, 2 IPv6), copies (popcount of frame.dest); ``frame.dest`` admitted destinations, ``frame.mark`` per-destination marks, ``frame.cells``.
- The replicator issues one enqueue per cycle: ``enq.eport`` = a destination, ``enq.desc`` = frame.desc with mark = frame.mark[eport]. ``enq_ready[p]`` from the queue manager means ingress p's descriptor pool has a free entry (registered). ``backlog`` = copies not yet enqueued. Every copy in ``backlog`` is also held by admission.

Scheduler / egress <-> queue manager
------------------------------------

- ``pop_valid[e]`` with ``pop_req[e].queue_id`` at most once per cycle per egress port, only for a queue whose ``nonempty[e][q]`` is 1 in that cycle. ``nonempty`` already accounts for every pop accepted in earlier cycles, so back-to-back pops of a queue with one frame cannot happen. An accepted enqueue shows in ``nonempty`` within 2 cycles.
- ``pop_rsp_valid[e]``/``pop_rsp[e]`` {iport, desc} returns in pop order, 4 cycles after the pop when no other egress port reads the same ingress pool in that cycle, and later under pool conflicts. Consumers do not rely on a fixed latency, and the scheduler keeps at most ``window_frames`` pops of a port outstanding. The popped frame is the sub-list head with the oldest 24-bit wrap-aware arrival stamp among the queue's 16 sub-lists (ties in round robin); order within a sub-list is FIFO. The descriptor entry returns to its pool at the pop.
- Pool reads wait in a read queue of ``window_frames`` entries per egress port, and only the head of each queue asks for its pool. Each pool's arbiter starts its search at the egress port after the one it served last, so a waiting head is granted within NumPorts - 1 cycles. With at most ``window_frames`` pops outstanding, a pop therefore returns within NumPorts x ``window_frames`` + 3 cycles (259 in the large build, 67 in the small build). ``a_wait_bounded`` in ``krn_qm_rd_arb`` and ``a_pop_latency_bounded`` in ``krn_qm`` assert the two bounds. The pop bound is nearly reached when every egress port holds a full window of pops from one pool, because that pool serves one read per cycle.
- ``pick_len_valid[e]``/``pick_len[e]`` gives the stream length of the frame popped in the previous cycle, exactly one cycle after every pop, from the head that the stamp pick chose. The crossing blocks keep each frame's length beside its index and stamp, and the pool's link entry carries it for a refill. The scheduler charges the shapers with it. ``a_pick_len_follows_pop`` in ``krn_sched`` checks the timing.
- ``pop_rsp`` goes to both the scheduler (DWRR byte counts) and the egress (window entry).

Scheduler <-> egress
--------------------

- The egress holds the in-flight window (frames popped or re-served, not yet started) and the return store. ``window_free`` = free window slots; the scheduler counts its own decisions whose frames have not yet arrived and never overfills the window.
- ``ret_pending[q]``: queue q has returned frames waiting. The scheduler serves such a queue with ``serve_valid``/``serve_queue`` instead of popping it (returned frames first, oldest first); the egress answers each serve with ``served_valid``/``served_len``/``served_queue`` when the frame re-enters the window.

Egress <-> read engine
----------------------

- ``rd_frame_valid``/``rd_frame``/``rd_frame_ready``: the egress hands each window frame's descriptor to the read engine in window order; the read engine holds up to Cfg.window_frames frames per port and prefetches their cells in order into a per-port buffer of Cfg.prefetch_cells cells (cells 0 and 1 from the descriptor, the rest through the links returned with each cell; up to two bank grants per port per cycle).
- ``beat_valid``/``beat``/``beat_ready``: beats of the head frame in order: data, keep, last (frame end), cell_end (last beat of a cell), cell_addr (the cell this beat came from).
- ``cell_skip`` (level, from the egress): while set, the next beat carries the whole front cell, with cell_end set and last set on the frame's last cell. The egress sets it for a drained frame, which needs only the release of each cell.
- ``rd_stat``: head_valid, head_cells (cells of the head frame now in the buffer, from the frame's first not-yet-sent cell), head_all (every remaining cell of the head frame is in the buffer).
- ``head_drop`` (one-cycle pulse, only before the head frame's first beat was accepted): the head frame is returned; the read engine discards its buffered cells and any of its reads still in flight, and moves on to the next frame.
- The start gate starts a frame only when no priority in its queue's set is paused in that cycle and enough is buffered (head_all for a short frame, head_cells >= Cfg.gate_cells for a long one).

PFC control (krn_pfc_ctrl) <-> ingress, egress, admission
---------------------------------------------------------

- ``ctrl_valid``/``ctrl_beat``: every beat of a received frame whose EtherType (bytes 12-13) is 0x8808, with ``last`` and ``bad`` (bad flag of the last beat). The ingress never writes these frames to the buffer. PFC control checks the destination 01-80-C2-00-00-01, the opcode (0x0101 PFC, 0x0001 PAUSE) and the length, and drops and counts the rest.
- ``paused[8]``: level, per priority, to the scheduler and the start gate. No new frame of a paused priority may start later than 12 cycles after the received PFC frame's last beat on rx.
- ``pfc_valid``/``pfc_frame``/``pfc_ready``: PFC control requests a PFC frame; the egress asserts ``pfc_ready`` in the cycle it starts that frame between data frames (before the next data frame) and takes ``pfc_frame`` then. The egress builds the frame: destination 01-80-C2-00-00-01, source port_cfg.station (byte 0 of the stream is the most significant byte of each address), EtherType 0x8808, opcode 0x0101, class-enable vector (16 bits, big endian, low byte = class_enable), eight 16-bit big-endian pause times for priorities 0..7, zero padding to 60 stream bytes.

PFC watchdog (krn_pfc_watchdog) <-> PFC control, egress, scheduler, CSR
-----------------------------------------------------------------------

- One watchdog per egress port takes the raw ``paused`` levels of PFC control, the PFC receive events, ``nonempty`` of the queue manager, and from the egress ``queue_held`` (a returned frame waits per queue) and ``started`` (a data frame of a priority started).
- ``drain[8]``: level, per priority. The top masks ``paused`` with it for the scheduler and the start gate, the scheduler serves a draining queue despite pause and shapers, and the egress drains instead of sending every frame of a queue whose priority set holds a draining priority.
- ``evt`` (``krn_wd_evt_t``: fire, restore, storm pulses) and ``state`` (``krn_wd_state_t``: draining, storm levels) go to the CSR block.

CSR block (krn_csr) -> every unit
---------------------------------

- ``port_cfg[p]`` (``krn_port_cfg_t``) holds the settings in force that units read in every cycle, in flops. ``glb_cfg`` holds ``GLOBAL_RESERVE`` in force. Both change only in the cycle after a register write's command cycle (settings that are not shadowed) or in the apply cycle of a commit (shadowed settings of every port and ``GLOBAL_RESERVE`` together).
- The register values sit in one settings RAM per port (256 x 32 bits), which is the shadow store and the read path. A port-setting write reads its old word in t + 1 (t as defined under Register access in the interface specification) and merges, cuts and clamps it once in its command cycle (t + 2). The merged word is written back to the RAM in that cycle, and the fields of a plain register in ``port_cfg`` load it from the same bus. A commit reads word k of every port's RAM in the same cycle, stages the shadowed words per port and puts every staged set into force in one apply cycle, so no unit sees two sets at once.

CSR block -> admission
----------------------

- ``wred_queue`` and ``wred_curve[p]`` (``krn_wred_curve_t``: min, max, mantissa, shift) give the WRED curve in force of one queue of every egress port per cycle, queue 0 in the first cycle after reset, then 1 to 12 and 0 in turn. ``krn_adm_wred_curve`` takes the depth of ``wred_queue`` in the same cycle, so P is refreshed every 13 cycles as before. The curves come from a RAM of two banks, and a commit writes the spare bank and flips it in its apply cycle.
- ``seed_load`` pulses in the apply cycle of a commit, and ``seed[p]`` is then ``LFSR_SEED`` of port p. ``krn_adm_wred_draw`` of port p resets its state to ``krn_lfsr_reset_seed(p)`` and loads ``seed[p]`` (1 for a seed of zero) on ``seed_load``.
- ``krn_adm_pool`` delays ``global_reserve`` so that the pool and the buffer room take it from the same cycle as the registered reserve sums of the ports.

Events -> CSR block (krn_csr)
-----------------------------

- Each port's counters sit in one counter RAM behind a pending count per counter in flops. Every cycle one pending count is folded into its RAM entry, with forwarding between back-to-back folds of one entry, so every counter is folded at least once every 192 cycles, and a counter read is itself a fold.
- Per-queue events arrive from ``adm_qevt`` (up to one per ingress port and cycle on one queue) and from the egress events (``tx_frame`` or ``wd_drop`` with ``queue_id`` and ``len``, never both in one cycle).
