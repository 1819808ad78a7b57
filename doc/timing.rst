Timing
======

The design is synthesized with the synthesis step of OpenROAD-flow-scripts for
ASAP7 and timed at the slow corner (SS, 0.63 V, 100 C) by OpenSTA against the
one core clock of 3.125 ns (320 MHz). The target is the clock of the
requirements, and no path may fail it. Failing paths are fixed in the RTL.

Running it
----------

You run ``make synth BUILD=<folder> JOBS=2``. It calls ``scripts/synth.sh``,
which writes its files under ``<folder>/synth`` in these steps:

1. The flow's canonicalize step elaborates ``krn_tm`` once with slang.
   ``syn/ram_blackbox.tcl`` replaces every RAM over 4,096 bits by a black box,
   and ``syn/ram_macro_lib.py`` writes a Liberty model of each black box.
2. For each unit, ``syn/cut.tcl`` takes the first instance of the unit out of
   that elaboration. A unit is cut out of the top because its struct ports
   are type parameters that only ``krn_tm`` sets.
3. The flow's Yosys step maps the unit to ASAP7 cells (``1_2_yosys.v``,
   ``synth_stat.txt``).
4. ``syn/sta.tcl`` times the unit alone (``timing.rpt``, ``timing.wns.rpt``,
   ``timing.unconstrained.rpt``) and writes its timing model with
   ``write_timing_model`` (``model.lib``). The model holds the setup of every
   input, the clock-to-output delay of every output and the delay of every
   combinational path from an input to an output. The outputs that the
   netlist ties to a constant are listed beside it (``model.const``).
5. ``syn/cut.tcl`` also writes the glue of ``krn_tm`` with every unit instance
   as a black box, and the flow maps it. ``syn/sta_top.tcl`` then times this
   netlist with a copy of the unit's model for each instance, so every path
   between units is timed end to end through the real neighbour. The listed
   constant outputs are set to their values on every instance.
6. ``syn/summary.py`` writes ``summary.tsv`` (one row per unit),
   ``parts.tsv`` (one row per part, see below) and ``paths.tsv`` (the ten
   worst paths of the design).

The peak memory of each mapping is measured with ``/usr/bin/time -v`` and kept
beside its run time (``peak_gb.txt`` and ``minutes.txt``).

``UNITS="krn_qm krn_sched"`` limits steps 2 to 4 to some units, and the
assembled top then takes the models left by earlier runs. ``REUSE_ELAB=1``
skips step 1, ``STA_ONLY=1`` times the netlists of the last run again,
``ASSEMBLE=0`` leaves out step 5 and writes the tables of the units of the
run only, and ``KRN_BUILD=small`` takes the small build. ``SYNTH_WHOLE=1``
maps and times ``krn_tm`` as one netlist instead, for a machine with the
memory for it.

``TIME_BLOCKS="krn_qm_pick krn_syn_rel_xbar"`` times single blocks instead,
each elaborated alone. A block with type parameters is timed through a
wrapper in ``syn/blocks`` that sets the types of the large build.

The target fails if a tool is missing, a step fails, a report cannot be
parsed, a unit has no result, an endpoint is unconstrained or a path has
negative slack.

Mapping in streams
~~~~~~~~~~~~~~~~~~

``STREAMS=4`` runs steps 2 to 4 in up to four background streams after the
one elaboration. The RAM models and ``build.txt`` are written before the
streams start, and every stream then takes the next job from one shared list
until the list is empty. A job is a unit mapped whole, a part of a unit timed
through its parts, or the glue of such a unit with its assembled timing. A
glue job waits until every part of its unit is done, and it fails without
being mapped when one of them failed. The list is ordered by the expected
minutes from the start of a job to the end of its unit, so a part ranks with
the glue that waits for it. The expected minutes and peak memory of each job
are a table in ``scripts/synth.sh`` taken from the run times below. In the
large build the parts of ``krn_admission`` start first, because its assembled
timing takes about 98 minutes, followed by the release and read crossbars,
``krn_csr`` and the glue of ``krn_cell_buffer``, ``krn_read_engine`` and
``krn_qm``. By that table, four streams should map the large build in about
105 minutes instead of about five hours. The large build has not been run
with streams.

Each job keeps its logs, ``minutes.txt`` and ``peak_gb.txt`` in its own
folder. When every stream has ended, the target fails if a job or a stream
failed or a job was left unfinished, and then assembles the top and writes
the summary as without streams. Each mapping takes ``JOBS`` cores, so four
streams with ``JOBS=2`` fill eight cores, and a unit takes longer than it
would alone. The minutes of the ``krn_tm`` row in ``summary.tsv`` add up those
of the units, so they are not the wall time of a run with streams. The
default is one stream, which maps the units one after another.

``SYNTH_MEMORY_GB=20`` adds a memory guard. A stream then starts a job only
while the expected peaks of the jobs running in the other streams and of its
own job add up to at most 20 GB, and while ``MemAvailable`` in
``/proc/meminfo`` is at least the job's expected peak plus 4 GB. Otherwise it
waits, tries again every 15 seconds and reports every five minutes that it
waits. A job whose peak is larger than the budget still starts when no other
job of the run is running. The reserve is 4 GB because a mapping that has
just started has not yet taken its memory, so ``MemAvailable`` overstates
what is left, and because the kernel killed mappings when the machine was
down to about 1 GB. The largest expected peak is that of the assembled
timing of ``krn_read_engine`` (5.47 GB), which therefore starts only with at
least 9.5 GB free. A stream waits for as long as the memory is missing, with
no time limit.

``make synth KRN_BUILD=small STREAMS=4 JOBS=2`` took 19.5 minutes on the
shared machine: 0.2 minutes of elaboration, 19.0 minutes in the streams and
0.3 minutes for the glue and timing of the assembled top. The mapping of
``krn_qm`` (17.9 minutes) holds up the streams, and the other eleven units
were done in the other three streams 12 minutes after the streams started.
The unit minutes of the run add up to 43.0, and those of an earlier run to
64.6, which is about the time the units take one after another. The
processes of the run took at most 3.36 GB together (their resident memory
summed from ``ps`` every 5 seconds), and the largest was the mapping of
``krn_qm`` at 0.81 GB. Every row
of ``summary.tsv`` has exactly the cells, area, slack and worst path of an
earlier run of the same RTL in separate ``make synth`` calls, except
``krn_csr``, whose RTL changed in between (113,325 cells against 120,427),
and the ``krn_tm`` total, which is lower by the same 7,102 cells (1,154,420
cells, worst slack 822.2 ps in both).

Units timed through their parts
-------------------------------

Four units of the large build do not map whole on this machine, so they are
timed through their parts at full size. The parts of each unit are:

.. list-table::
   :header-rows: 1

   * - Unit
     - Part
     - Instances
   * - ``krn_qm``
     - ``krn_qm_xblock`` (crossing block)
     - 256
   * -
     - ``krn_qm_pick`` (stamp pick of one egress port)
     - 16
   * -
     - ``krn_qm_pool`` (descriptor pool of one ingress port)
     - 16
   * -
     - ``krn_qm_rd_arb`` (pool read arbiter)
     - 16
   * - ``krn_read_engine``
     - ``krn_read_port``
     - 16
   * -
     - ``krn_read_xbar`` (bank-to-port crossbar)
     - 1
   * - ``krn_cell_buffer``
     - ``krn_rel_unit`` (release unit of one bank)
     - 32
   * -
     - ``krn_rel_xbar`` (release crossbar with its 32 ``krn_rel_queue``)
     - 1
   * - ``krn_admission``
     - ``krn_adm_decide``, ``krn_adm_pool``
     - 1 each
   * -
     - ``krn_adm_group``, ``krn_adm_queue``, ``krn_adm_wred_curve``,
       ``krn_adm_wred_draw``
     - 16 each

For such a unit, ``scripts/synth.sh`` first takes each part through steps 2 to
4 on its own. ``syn/cut.tcl`` cuts the first instance of the part out of the
elaborated ``krn_tm``, so every type parameter is that of the build, and the
part is mapped, timed alone and given a timing model. The parts are mapped one
after another, or side by side with ``STREAMS``. ``syn/cut.tcl`` then cuts the unit with every part instance as
a black box, the flow maps this glue, and ``syn/sta_top.tcl`` times it with a
copy of the part's model for each instance, as it does for the top. Every path
between parts, and between a part and the unit's own flops and RAMs, is then
timed end to end, and ``timing.units.tsv`` lists the worst path through each
part instance. The assembled unit writes its own timing model as the
unit's ``model.lib``, which the assembled top takes like that of any other
unit.

One model stands for every instance of a part, just as the model of port 0
stands for every port in the assembled top. The instances differ only in
their port or bank number. The paths inside a part are those of the part
timed alone, because its model shows only its pins. The RAMs of a bank in
``krn_cell_buffer`` (the data RAM and the two link halves, all black boxes)
and the registered link output beside them are not in a part, so they are
timed in the glue of the unit.

The units above are timed through their parts by default in the large build
(``BY_PARTS``, empty in the small build). ``UNITS`` can name a part, which is
then mapped and timed alone, and ``REUSE_PARTS=1`` maps only the glue of a
unit and takes the models that earlier runs left for its parts. A missing
part model fails the unit, and no model of the unit is written then.

Constraints
-----------

The clock is ideal, with no latency or uncertainty. A unit timed alone has no
input or output delay, so its port paths show only its own share. Every path
that crosses a unit port is timed in the assembled top, where the input of a
unit sees the real arrival from its neighbour and the output its real
required time. The ports of ``krn_tm`` face the MACs and the CSR host and take
30% of the period on each side (``KRN_PORT_BUDGET``).

Every port except the clock has a maximum and a minimum input or output delay.
The maximum is the port budget above (20% of the period for a unit laid out by
``make pnr``, ``PNR_PORT_BUDGET``). The minimum input delay is 20 ps, the
clock to output of a fast neighbour flop, and the minimum output delay is
-10 ps, the hold time of the receiving flop, so the hold checks at the ports
are not empty.

The reset input has the same input delays as the data inputs. In ``make
synth`` it is a false path, and so is the synchronized reset net of an
assembled ``krn_tm``, because the reset tree is built during placement and an
unbuffered reset net before placement has no meaningful delay. These are the
only timing exceptions. ``make pnr`` sets ``KRN_LAYOUT``, which leaves them
out, so in a layout the recovery and removal checks of every flop with an
asynchronous reset are timed from the reset input of the unit at both corners.
``syn/pnr_report.tcl`` writes the worst recovery and removal slack of each
corner and counts the reset pins that have no such check, and
``scripts/pnr_check.py`` fails on a negative slack, a missing line or an
unchecked reset pin. The setup and hold figures of a layout leave out the
recovery and removal checks, which are given apart.

The netlist is timed before placement, so there are no wire parasitics and no
buffering of high-fanout nets. A path with a large fanout will be faster after
repair, and any long wire will be slower.

RAM macros
----------

The flow refuses memories over 4,096 bits. With ``KRN_RAM_MACROS`` defined,
which ``syn/config.mk`` does for ``make pnr``, every ``krn_ram_1r1w`` instance
over 4,096 bits is built from the platform's 1R1W register files
(``fakeregfile_32x46``, ``fakeregfile_64x64`` and ``fakeregfile_128x64``),
tiled in depth and width. The wrapper takes the shape with the least total
macro area for its size. Words of at most half the macro width share a macro
line (2, 4 or more lanes, a power of two) and are written through the macro's
bit mask, so a narrow, deep RAM does not waste most of each macro. A registered
row and lane select the read data. Instances of 4,096 bits or less are built
from flops as the RTL describes them.

Every size over 4,096 bits has a tiling, so no size is left without a macro.
The platform's ``fakeram`` macros are not used, because they have one port and
cannot take a read and a write in the same cycle.

The register files' Liberty models give these figures, the same for every
corner.

.. list-table::
   :header-rows: 1

   * - Arc
     - Value
   * - Clock to read data
     - 218 ps
   * - Setup of enables, addresses, write data and mask
     - 50 ps
   * - Hold
     - 50 ps
   * - Read data transition
     - 9 ps at 5 fF to 227 ps at 500 fF

The Liberty models do not say what a read returns when the same word is
written on the same edge, or what the read data does while the read enable is
low. The wrapper relies on old data and on a held output, and the simulation
models in ``dv/macros`` behave so. This must be confirmed for a real register
file before sign-off.

``make synth`` keeps one black box per RAM size (``syn/ram_blackbox.tcl``),
named ``krn_ram_macro_<depth>x<width>``, with the pins of the wrapper and one
clock. ``syn/ram_macro_lib.py`` gives each black box the figures above and the
area of its tiling. An input of a tiling drives the same pin of every tile
in its row or column, up to 256 in the large build, and the netlist before
placement has no buffers, so one gate would see the summed load. Each input
of a black box therefore shows the load of one BUFx4 and adds to its setup
time the buffer tree that layout builds, 63 ps per level of fan-out four
(BUFx4 driving four tile pins at the slow corner), four levels for 256
tiles. The row and lane multiplexers after the tiles are not in
its clock-to-output figure, while a layout from ``make pnr`` times them.

Whole top
---------

``SYNTH_WHOLE=1`` was tried on the large build of ``krn_tm`` with a 60-minute
limit. The elaboration took 6.8 minutes and 1.41 GB. The mapping was stopped
after two minutes, at about 1 GB and still in the first coarse passes, when the
machine (23 GB, shared with other jobs) had 1.06 GB left. In the same minutes
the read engine alone reached 3.49 GB and was killed by the kernel. One
ingress port alone maps to 66,475 cells, so the whole top is well over a
million cells, and its mapping needs far more memory than this machine has
free. The whole top was therefore not synthesized, and the flow above times
the units and assembles them instead.

Results
-------

The figures below were measured by ``make synth KRN_BUILD=small`` on the
current RTL, on one elaboration of ``krn_tm`` (0.2 minutes), with the units
mapped in four streams of ``UNITS=... REUSE_ELAB=1 ASSEMBLE=0`` and then one
run that maps the glue and assembles the top, 25.4 minutes in all and 0.82 GB
at the largest process (the mapping of ``krn_qm``). ``krn_csr`` was mapped
again after its single write merge and the top was timed again with
``STA_ONLY=1``. The ingress row predates the two registers that carry the
priority map of each port beside the beat (56 flops per port). The large
build has a section of its own below. Cells and area are those of Yosys
(``synth_stat.txt``). The area leaves out the RAM black boxes, which count as
one cell each. The slack is that of the worst register-to-register path of
the unit timed alone, and levels count the cells between the launching and
the capturing element, buffers included. The run time is that of the mapping.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Worst slack (ps)
     - Levels
     - Worst path
     - Run time (min)
   * - ``krn_admission``
     - 89,090
     - 11,539.5
     - 1,405.9
     - 36
     - ``g_port[0].u_group.reserve_sum`` to ``u_pool.reserve_total``
     - 13.0
   * - ``krn_cell_alloc``
     - 11,950
     - 1,574.8
     - 1,973.5
     - 23
     - ``offset`` to ``u_list.ahead_count``
     - 0.7
   * - ``krn_cell_buffer``
     - 34,297
     - 4,283.4
     - 1,989.1
     - 22
     - ``u_queue.pick_rel`` to ``u_queue.count`` (release crossbar)
     - 1.9
   * - ``krn_csr``
     - 113,325
     - 15,909.3
     - 2,008.9
     - 17
     - ``u_bank.add_slot`` to ``u_bank.u_counts`` (counter RAM, black box)
     - 4.0
   * - ``krn_egress``
     - 56,198
     - 7,563.3
     - 1,927.2
     - 24
     - ``u_window.head_ptr`` to ``u_ret_store.head_slot``
     - 2.5
   * - ``krn_ingress``
     - 49,574
     - 6,923.5
     - 2,169.5
     - 21
     - ``u_rx.cells`` to ``u_qcharge.held``
     - 1.4
   * - ``krn_mc_repl``
     - 6,334
     - 872.3
     - 2,607.5
     - 10
     - ``u_frames.rd_ptr`` to ``pending``
     - 0.2
   * - ``krn_pfc_ctrl``
     - 4,545
     - 696.4
     - 2,416.4
     - 12
     - ``u_rx.timer`` to ``u_rx.timer``
     - 0.2
   * - ``krn_pfc_watchdog``
     - 5,284
     - 738.1
     - 1,969.5
     - 17
     - ``timer`` to ``timer``
     - 0.3
   * - ``krn_qm``
     - 206,637
     - 27,530.1
     - 1,493.5
     - 25
     - ``pick_queue`` to ``u_pool.u_link_ram`` (black box)
     - 23.2
   * - ``krn_read_engine``
     - 149,467
     - 16,520.2
     - 1,976.4
     - 23
     - ``u_port.head_idx`` to ``u_port.ring_count``
     - 9.0
   * - ``krn_sched``
     - 15,458
     - 2,159.4
     - 1,836.9
     - 23
     - ``u_port_shaper.available`` to ``deficit``
     - 1.0

Every unit meets the clock alone with at least 1.40 ns to spare in the small
build. The assembled top (the glue of ``krn_tm`` and 30 unit instances) has
1,154,420 cells and 153,175.5 um2, RAM macros apart, and its worst path has
822.2 ps of slack.

``krn_csr`` has 113,325 cells with its single write merge, 120,427 before it
(same run, same elaboration) and 169,464 before its port settings moved into
RAMs. Its four settings RAMs (256 x 32, one ``fakeregfile_128x64`` each,
275.2 um2) and its curve RAM (32 x 244, six ``fakeregfile_32x46``, 494.5 um2)
are black boxes, so 1,595.3 um2 of register files come on top of the area in
the row. The path of the merge, from the RAM output through the byte blend
and the clamps into the settings in force of four ports, is not among its
worst paths.

The ten worst paths of the assembled top are all the shaper charge, from the
stamp pick of ``krn_qm`` through the length of the chosen head (``pick_len``,
1,351 ps after the clock) into the bucket levels of ``krn_sched`` (952 ps
behind the pin), 822.2 to 849.2 ps of slack on every port. The worst path
through each other unit is below.

.. list-table::
   :header-rows: 1

   * - Slack (ps)
     - From
     - To
   * - 1,118.4
     - ``u_qm/nonempty``
     - ``g_port[0].u_egress/serve_queue``
   * - 1,262.9
     - ``g_port[0].u_ingress/charge``
     - ``u_admission/charge``
   * - 1,324.7
     - ``g_port[3].u_ingress/alloc_req``
     - ``u_cell_buffer/cell_wr_valid`` (through ``krn_cell_alloc``)
   * - 1,367.6
     - ``u_csr/port_cfg``
     - ``u_admission/port_cfg``
   * - 1,383.3
     - ``u_read_engine/stat``
     - ``g_port[0].u_egress/rd_stat``
   * - 1,715.9
     - ``u_read_engine/stat``
     - ``g_port[0].u_pfc_watchdog/started``
   * - 1,877.7
     - ``g_port[0].u_pfc_ctrl/paused``
     - ``g_port[0].u_egress/serve_valid``
   * - 2,112.6
     - ``g_port[0].u_mc_repl/enq``
     - ``u_qm/enq``

``cell_skip``, from the drain decision at the start gate of ``krn_egress``
through the last-beat select of the read engine and back, is not among
these, so it has at least 1,383.3 ps of slack.

Some unit outputs are tied to a constant in the unit netlist: bit 0 of
``s_axil_bresp`` and ``s_axil_rresp`` of ``krn_csr`` (both responses are OKAY
or SLVERR), 21 bits of the ``frame`` and ``rel`` outputs of ``krn_ingress``
and 12 bits of the ``beat`` and ``stat`` outputs of the read engine. A tied
output has no arc in a timing model, so ``syn/sta.tcl`` lists these outputs
(``model.const``) and ``syn/sta_top.tcl`` sets the same values on the unit
pins of the assembled top. Without them, these pins and the inputs that they
drive are reported as unconstrained endpoints. The values are those of port
0, and another instance may hold the other value of a bit that depends on
the port number, so the assembled timing stops with an error if a constant
reaches any glue cell with more than one input, where its value could hide a
path.

The pick of ``krn_qm`` was first a tournament of four levels, each a 24-bit
wrap-aware subtract and a mux, and then compared every pair of candidates at
once. It now compares every pair within each set of four candidates, and then
every pair among the four set picks, so two compares and a key mux sit in the
cycle. Each compare places the round-robin rank of a candidate below its stamp
in one wrap-aware compare, so a tie needs no separate equality compare. Each
form was timed alone with the sizes of the large build
(``make synth TIME_BLOCKS="krn_qm_pick"``). The figures of the tournament and
of the pairwise form come from earlier runs of the same target on the earlier
RTL.

.. list-table::
   :header-rows: 1

   * - Pick
     - Cells
     - Area (um2)
     - Worst slack (ps)
     - Levels
   * - Tournament (earlier RTL)
     - 5,965
     - 646.0
     - 484.6
     - 52
   * - Pairwise compares (earlier RTL)
     - 11,543
     - 1,329.0
     - 2,254.6
     - 17
   * - Sets of four
     - 3,534
     - 392.3
     - 1,866.4
     - 23

Alone, the worst path of the tournament (from the tie pointer back to itself)
took 2.6 ns. That left 0.5 ns for the queue mux in front of it and the index
mux and crossing-block update behind it in ``krn_qm``. The pairwise form took
about 0.87 ns, and the sets of four take about 1.26 ns at less than a third
of the pairwise area. The small build has four candidates, a single set, so
its pick is one level of compares.

Stamps more than half the stamp range apart have no order. The pick then takes
the set pick that beats the other set picks, or the lowest valid candidate
when none does, so a pop always finds a head. The pairwise form took the
lowest valid candidate whenever no candidate beat all others, so the two forms
can differ here. Two stamps exactly half the range apart are each older than
the other, and the pick takes the one later in round-robin order where the
pairwise form took the lower index. The pop latency bound is unchanged.

The writer of ``krn_ingress`` drove ``alloc_req.done`` from the close of
the frame, which depends on the grant of the same cycle. ``done`` is now
registered, so the grant reaches no request, and the timing model of
``krn_ingress`` written by this flow has no arc from ``alloc_rsp`` to
``alloc_req``. Its remaining arcs from ``alloc_rsp`` go to ``cell_wr``,
``cell_wr_valid``, ``charge_valid`` and ``cancel_valid``. Ownership of a link
half now ends a cycle later, so another port can take that half one cycle
later than before.

The read engine requests the next cell of a chain in the cycle its link
returns. The link halves of ``krn_cell_buffer`` are now addressed straight
from the read request and their output is registered, so the link leaves a
flop instead of a RAM with 400 ps clock to output. The read latency is
unchanged. The path from the link through the bank arbiters now ends at the
link RAM address, with its 100 ps setup, instead of at the request register.

The release queues of ``krn_cell_buffer`` close the gaps left by granted
releases. The grants come from the bank arbiters late in the cycle, so the
queue state is now formed for each of the four grant outcomes ahead of them,
and the grants only pick one. The count read-modify-write of the release
units was read and not changed. Its path runs from the count RAM through the
forwarding mux, a 5-bit increment and compare to the RAM write data, about a
third of the cycle with the 400 ps RAM output. It lies within the worst
slack of ``krn_cell_buffer`` in the small build (1,989.1 ps) and has not been
timed at the large size.

Large build
-----------

``make synth STREAMS=4 JOBS=2 SYNTH_MEMORY_GB=18`` mapped every unit and
part of the large build on one elaboration and assembled the top, alone on
the machine apart from unit tests and small-build top-level tests. The run
took 98 minutes (4.8 minutes of elaboration), and its largest process was
the assembled timing of ``krn_read_engine`` at 5.47 GB. The longest jobs
were the mapping of ``krn_rel_xbar`` (49.4 minutes), ``krn_csr`` (47.5) and
``krn_read_xbar`` (43.2) in three streams while the fourth took the other
units and parts. A second run, ``make synth UNITS="krn_qm krn_admission
krn_sched krn_pfc_ctrl" STREAMS=4``, mapped the units that had changed since
on the current RTL and assembled the top again with the models of the first
run for the others (30 minutes, 2.54 GB at the largest process). The tables
give the figures of the second run, so ``krn_cell_buffer`` and
``krn_rel_xbar`` predate the ingress share of the release units (see below).

The assembled top has 8,928,814 cells and 1,141,574.8 um2, RAM macros apart,
counting every instance of a per-port unit or a part. Every unit and part
meets the clock alone, and every path between units meets it except the
shaper charge. The ten worst paths of the top are all that charge, from the
stamp pick of ``krn_qm`` through ``pick_len`` into the bucket levels of the
shapers in ``krn_sched``, and fail by 45.6 to 90.5 ps. In the first run
``pick_len`` reached the pin of ``krn_sched`` 2,254.5 ps after the clock and
needed 950.6 ps behind it (-80.1 ps). The RTL then took the wire overhead off
the bucket level before the length arrives, leaving one subtraction after
it, and chose the index, refill and length of each head by the queue while
the pick runs, so that only a 16-way choice by the winner follows the pick.
Neither changes a cycle. In the second run the length needed 925.4 ps behind
the pin but arrived at 2,290.1 ps, so the charge failed by 90.5 ps. Both
units are mapped alone, and with its own paths far from the clock each maps
its side of the charge for area (the subtraction in ``krn_sched`` is a
ripple of 22 gates), so the gain of the RTL was lost in the mapping. The
miss is listed in the known issues with the figure of the first run. Every
other path between units has at least 1,143.5 ps, and the worst path inside
a unit is that of ``krn_qm`` (+168.0 ps, +144.8 ps before the head choice
moved ahead of the winner).

The table gives each unit alone and the worst path through any of its
instances in the assembled top. A unit timed through its parts counts each
part once for every instance and adds its glue, and its run time adds those
of its parts, its glue and its assembled timing.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Worst slack alone (ps)
     - Worst slack in the top (ps)
     - Run time (min)
     - Peak (GB)
   * - ``krn_csr``
     - 494,249
     - 69,064.9
     - 1,759.2
     - 1,454.3
     - 47.5
     - 3.83
   * - ``krn_pfc_ctrl``
     - 4,744
     - 725.4
     - 2,359.4
     - 1,910.7
     - 0.4
     - 0.17
   * - ``krn_pfc_watchdog``
     - 5,284
     - 738.1
     - 1,969.5
     - 1,826.7
     - 0.6
     - 0.17
   * - ``krn_cell_alloc``
     - 80,235
     - 9,610.8
     - 1,573.6
     - 1,143.5
     - 17.9
     - 0.78
   * - ``krn_admission``
     - 927,226
     - 112,025.8
     - 1,094.7
     - 1,166.2
     - 6.8
     - 0.31
   * - ``krn_mc_repl``
     - 9,317
     - 1,281.8
     - 2,492.5
     - 1,774.1
     - 0.6
     - 0.17
   * - ``krn_sched``
     - 16,607
     - 2,278.0
     - 1,901.8
     - -90.5
     - 1.1
     - 0.23
   * - ``krn_ingress``
     - 79,784
     - 11,092.8
     - 2,018.2
     - 1,143.5
     - 5.4
     - 0.28
   * - ``krn_egress``
     - 32,301
     - 4,065.0
     - 1,897.7
     - 1,229.8
     - 1.8
     - 0.22
   * - ``krn_read_engine``
     - 1,343,385
     - 137,651.9
     - 996.2
     - 1,240.9
     - 45.7
     - 2.95
   * - ``krn_qm``
     - 3,267,397
     - 439,782.2
     - 168.0
     - -90.5
     - 12.3
     - 1.70
   * - ``krn_cell_buffer``
     - 447,420
     - 50,519.6
     - 1,534.8
     - 1,143.5
     - 73.0
     - 1.37

The parts below were mapped and timed alone, and the slack in the unit is
that of the worst path through any instance of the part in the assembled
unit. A part that a path crosses counts as one level.

.. list-table::
   :header-rows: 1

   * - Part
     - Unit
     - Instances
     - Cells
     - Area (um2)
     - Worst slack alone (ps)
     - Worst slack in the unit (ps)
     - Levels
     - Mapping (min, GB)
   * - ``krn_adm_decide``
     - ``krn_admission``
     - 1
     - 20,615
     - 2,597.0
     - 1,094.7
     - 1,147.6
     - 40
     - 1.2, 0.21
   * - ``krn_adm_wred_draw``
     - ``krn_admission``
     - 16
     - 8,350
     - 917.3
     - 2,056.9
     - 1,360.6
     - 20
     - 0.8, 0.17
   * - ``krn_adm_group``
     - ``krn_admission``
     - 16
     - 13,349
     - 1,631.1
     - 1,445.0
     - 1,296.2
     - 33
     - 1.1, 0.21
   * - ``krn_adm_queue``
     - ``krn_admission``
     - 16
     - 30,421
     - 3,694.5
     - 1,672.4
     - 1,110.7
     - 28
     - 2.5, 0.31
   * - ``krn_adm_wred_curve``
     - ``krn_admission``
     - 16
     - 4,097
     - 523.0
     - 1,867.6
     - 1,952.1
     - 24
     - 0.4, 0.17
   * - ``krn_adm_pool``
     - ``krn_admission``
     - 1
     - 2,813
     - 411.1
     - 2,013.3
     - 1,529.9
     - 21
     - 0.4, 0.17
   * - ``krn_read_port``
     - ``krn_read_engine``
     - 16
     - 21,291
     - 2,762.5
     - 1,999.3
     - 996.2
     - 20
     - 1.9, 0.19
   * - ``krn_read_xbar``
     - ``krn_read_engine``
     - 1
     - 1,002,729
     - 93,451.7
     - 2,190.5
     - 996.2
     - 16
     - 43.2, 2.95
   * - ``krn_qm_xblock``
     - ``krn_qm``
     - 256
     - 10,858
     - 1,530.4
     - 2,536.0
     - 168.0
     - 9
     - 0.6, 0.17
   * - ``krn_qm_pick``
     - ``krn_qm``
     - 16
     - 3,534
     - 392.3
     - 1,866.4
     - 168.0
     - 23
     - 0.4, 0.17
   * - ``krn_qm_pool``
     - ``krn_qm``
     - 16
     - 683
     - 99.3
     - 2,546.1
     - 168.0
     - 5
     - 0.2, 0.17
   * - ``krn_qm_rd_arb``
     - ``krn_qm``
     - 16
     - 449
     - 48.6
     - 2,394.3
     - 1,356.7
     - 14
     - 0.2, 0.17
   * - ``krn_rel_unit``
     - ``krn_cell_buffer``
     - 32
     - 218
     - 43.5
     - 2,410.5
     - 1,575.7
     - 8
     - 0.5, 0.17
   * - ``krn_rel_xbar``
     - ``krn_cell_buffer``
     - 1
     - 179,049
     - 20,926.8
     - 1,534.8
     - 1,575.7
     - 29
     - 49.4, 1.05


Before the black boxes took the buffer tree at their inputs (see RAM
macros), ``krn_cell_buffer`` failed by 6,712.4 ps. Every failing path ended
at a pin of a bank's data RAM, a tiling of 256 register files, and the last
gate before it took more than 8 ns to drive the summed pins of the 256 tiles
with no buffer. With the buffer tree, every path of the unit meets the clock.

Before the split, the assembled ``krn_qm`` failed by 46,479.6 ps. One
inverter drove the stamp counter ``now`` into the enqueue stamp of all 256
crossing blocks and the link stamp of the 16 pools (272 unit pins) besides
the counter's own increment, and its stage took 38.8 ns. The copies now
count from the same reset, so they are equal in every cycle, and each drives
only the 16 crossing blocks and the pool of its own port (17 unit pins). A
keep attribute on each copy guards them against a merge of equal flops (the
flow's synthesis keeps them apart without it too, because each copy takes its
own increment), and an assertion checks that they agree. The paths into the pool RAM pins, which failed by
1,715.3 ps (from the registered queue of a pop through the pick to a pool's
link address) and by 8,194.9 ps (from an egress read queue through the pool
read arbiter to a pool's read address) while the black boxes carried the
summed tile pins, now meet the clock with the buffer tree.

In the first run the worst path of ``krn_qm`` left ``pick_queue``, the
registered queue of a pop of each egress port, which also selects the heads
gathered from the crossing blocks for the pick (up to about 5,700 loads per
bit in the large build through the mapped buffers), and ended at a pool's link
RAM address 27 levels later (+144.8 ps). With the index, refill and length of
each head chosen by the queue while the pick runs, the worst path through the
parts of ``krn_qm`` has +168.0 ps before placement, which is still a small
margin. One copy of ``pick_queue`` per ingress port would split its load
without changing the cycle behaviour, and it has not been made.

In the small build, ``make synth KRN_BUILD=small UNITS=krn_qm ASSEMBLE=0``
keeps all 96 copy flops, and ``krn_qm`` maps to 206,637 cells (27,530.1 um2)
with a worst slack of 1,493.5 ps, against 199,425 cells (27,217.1 um2) and
1,509.0 ps on the RTL before the split.

The assembled read engine meets the clock. Its worst path leaves the request
address of a read port, becomes a grant in the bank arbitration of
``krn_read_xbar`` and ends in the read port behind the grant.
The model of ``krn_read_xbar`` alone is 690 MB, because every bit of a lane
response has an arc from the same bit of every bank response (558,624 of its
657,344 arcs), and the timing of the read engine holds 5.47 GB from the
moment it has read the models. The model of the read engine is 104 MB. A
first run of this timing was killed by the kernel for memory after 66.7
minutes, when the machine ran out of it, while it searched for the worst
path through each instance through all pins of the instance at once.
``syn/sta_top.tcl`` now starts that search from the pin of least slack,
which takes about a minute. You should run the timing of the read engine
(``make synth UNITS=krn_read_engine REUSE_ELAB=1 REUSE_PARTS=1 STA_ONLY=1
ASSEMBLE=0 JOBS=2``) when at least 8 GB are free.

The release crossbar of this run predates the ingress share of each bank's
release unit, which gives ingress discards three of every four cycles in
which both kinds of release wait and adds a second round robin beside the
first. ``krn_rel_xbar`` and ``krn_cell_buffer`` have not been mapped since.

The assembled ``krn_admission`` meets the clock. Its worst path between
parts runs from the registered charge destination, which one inverter drives
into all 16 ``krn_adm_queue`` instances (467 ps), to the receive-side charge
of a queue, which needs 1,470 ps behind its pin (+1,110.7 ps). The worst path
of the unit is the one of ``krn_adm_decide`` alone. The decision and the WRED
draw have fewer cells than in the earlier runs through the wrappers of
``syn/blocks`` (25,021 and 12,961), which added shift and capture flops and
took the RTL of that time.

Of the 8,888,692 cells of the large build, the 256 crossing blocks of
``krn_qm`` are 2,783,744 and the read crossbar 1,002,729. The glue netlists of
``krn_qm`` (433,127 cells, with the muxes that gather the heads of the picked
queue from the 16 ingress ports and the read queues) and of
``krn_cell_buffer`` (261,395 cells, with the write steering of 16 ports into
32 banks) are larger than most units.

Gate-level
----------

The netlist of the whole ``krn_tm`` is simulated in the reduced build
(``KrnCfgReduced``, define ``KRN_BUILD_REDUCED``), because the small and
large builds are too large to map and simulate whole on this machine. The
reduced build has 2 ports of 128 bits, 4 banks of 256 rows (1,024 cells), 256
descriptors per port, a window of 8 frames and 16 prefetch cells. Every other
size is that of the small build. It has no file list of its own. ``make``
writes the small list with the reduced define to ``<folder>/reduced.f``, and
``syn/config.mk`` reads the small list for it. ``make top-reduced-<test>``
runs a top-level test on its RTL.

You write the netlist with ``make gate-synth BUILD=<folder> JOBS=2``, which
runs the flow's synthesis of ``krn_tm`` in the reduced build with
``KRN_RAM_MACROS``, so every RAM over 4,096 bits is the register-file tiling
of the platform's macros described above, into ``<folder>/gate/synth``. You
then run ``make gate BUILD=<folder>``. It calls ``scripts/gate.sh``, which
fails when the netlist or its cell report is missing or of another build, and
runs two checks on the netlist with the macro models of ``dv/macros``:

1. The X check. Icarus Verilog runs ``dv/gate/tb_xcheck.v`` with the ASAP7
   cell models of the platform (the RVT files and ``empty.v``) unchanged, so
   every flop starts at X. Reset is held for 20 cycles and released, the
   inputs stay idle for 300 cycles, the ``ID`` register is read, and 200
   cycles follow. In every cycle after reset, ``rx_tready``, ``tx_tvalid``,
   ``tx_tlast``, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``,
   ``s_axil_arready``, ``s_axil_rvalid`` and ``irq`` must be 0 or 1, and the
   read must return 0x4B524E01 with an OKAY response.
2. The traffic test. Verilator builds the top-level testbench around the
   netlist (``dv/gate/tb_gate.sv``) and runs ``cases`` on seed 1 with random
   initial values, followed by the pcap check. The test sends the frames of
   every traffic class and the PFC and PAUSE frames of the case file through
   both ports, and every frame passes every unit. ``GATE_TEST`` picks another
   test.

Verilator cannot read the sequential UDP tables of the ASAP7 models, so the
traffic test takes its flops from ``dv/gate/asap7_seq.v`` and the
combinational cells from the PDK's files with the UDP tables removed. Neither
check runs with delays. The register-file models hold their read data while
the read enable is low and return old data on a read of the address written
in the same edge, which the Liberty files do not state.

The first netlist, written with RAM black boxes, left ``tx_tlast`` unknown
after reset, because the transmit stage drove it from a FIFO store that has
no reset. ``tx_tlast`` and the start-of-frame bit of ``tx_tuser`` are now held
low while ``tx_tvalid`` is low.

The netlist below was written by ``make gate-synth SYNTH_HIERARCHICAL=1`` on
the current RTL, which keeps every module of ``krn_tm`` and so has more cells
than the flattened netlist of the default target (584,009 on the RTL before
the single write merge of ``krn_csr``). ``make gate`` then ran both checks on
it, alone on the machine. The two reduced-build RTL runs are from before the
receive-side queue charge.

.. list-table::
   :header-rows: 1

   * - Result
     - Figure
     - Make target
   * - Netlist of ``krn_tm``, reduced build, register-file macros, hierarchy kept
     - 627,404 cells (174 macro instances, 77 cell types), 16 minutes, 1.30 GB
     - ``make gate-synth SYNTH_HIERARCHICAL=1``
   * - X check, Icarus Verilog from X
     - pass, every control output known in all 507 cycles after reset, ``ID``
       reads 0x4B524E01 (288 s with the compile)
     - ``make gate``
   * - ``cases`` on the netlist, Verilator, seed 1
     - pass, 18 frames matched, every check of the testbench passed, 0 pcap
       problems; built in 988 s at 11.9 GB, run in 10 s (about 310 cycles a
       second)
     - ``make gate``
   * - ``cases`` and ``smoke`` on the RTL of the reduced build
     - pass, 18 and 20 frames matched, 0 pcap problems
     - ``make top-reduced-cases``, ``make top-reduced-smoke``

Before the build, ``scripts/gate_cells.py`` renames the cell type of every
instance so that each type is spread over 128 copies of its model. Verilator
5.052 walks every instance of a module for each of its instances while it
decides what to inline, which is quadratic in the instances of one cell type.
On this netlist (up to about 100,000 instances of one type) that pass alone
would take most of an hour, and the earlier builds were stopped inside it at
5.6 GB, before any C++ was written. With the copies, Verilator wrote its C++
in about 12 minutes and the compile took 4 minutes more.

Not run
-------

These parts were not run, and the figures above do not cover them.

* Of the large build, ``krn_cell_buffer`` and its release crossbar were not
  mapped again after the ingress share of the release units.
* The small build was not mapped again after the changes of this round to
  ``krn_qm``, ``krn_sched``, ``krn_admission``, ``krn_pfc_ctrl`` and
  ``krn_rel_xbar``.
* One model stands for every instance of a part or of a per-port unit, the
  first (port 0 or bank 0). The other instances differ only in their port or
  bank number, and their own netlists were not timed.
* The small-build row of ``krn_ingress``, and so the assembled small top,
  predate the first-beat group map of ``krn_ingress_rx``.
* Only the first instance of a unit that has one instance per port (port 0)
  is timed, and its model stands for every instance in the assembled top.
  The other instances differ only in their port number.
* ``make synth`` checks the slow corner and setup only. Hold, recovery and
  removal, the fast corner, placement, clock tree and wire parasitics are
  checked only in the layouts below.

Layout
------

``make pnr UNIT=<module>`` lays out one unit with the stock flow of
OpenROAD-flow-scripts and checks its reports with ``scripts/pnr_check.py``
(see the README for the units and sizes). The flow synthesizes with slang and
without abc, places the register-file macros with a 2 um halo, times the WC
and BC corners with the platform's Liberty files and the register files' own,
and extracts the parasitics of the routed design with OpenRCX.
``syn/pnr_report.tcl`` runs after the final
report and writes the cell count and area without fillers and tap cells, the
routed and unrouted signal nets, the worst setup, hold, recovery and removal
slack of each corner, and the number of flop set and reset pins with and
without a recovery and removal check (``krn_layout.rpt``). The DRC count is
that of the detailed router (``5_route_drc.rpt``).

The figures below are those printed by ``make pnr``. The first four runs
used 4 cores on a machine shared with other jobs and were made while the
reset was a false path in layout. The run of ``krn_pfc_ctrl`` with
``PNR_CORES=2`` times the reset, and so do the runs of the parts at the
reduced sizes and the second run of ``krn_pfc_watchdog``, which used 8 cores
with no other large job on the machine, through the current wrappers of
``krn_pnr_frame``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Cells
     - Area (um2)
     - Routed nets
     - DRC
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Run time (min)
   * - ``krn_pfc_ctrl`` (``make pnr UNIT=krn_pnr_pfc_ctrl``), reset untimed
     - small
     - 8,355
     - 1,910.0
     - 7,990
     - 0
     - 2,194.2
     - 51.7
     - 2,339.5
     - 26.9
     - 37.5
   * - ``krn_pfc_watchdog`` (``make pnr UNIT=krn_pnr_pfc_watchdog``)
     - small
     - 6,835
     - 1,141.4
     - 6,670
     - 0
     - 1,778.5
     - 56.7
     - 2,367.1
     - 28.0
     - 11.3
   * - ``krn_mc_repl`` (``make pnr UNIT=krn_pnr_mc_repl``)
     - small
     - 6,227
     - 951.2
     - 6,089
     - 0
     - 2,164.0
     - 62.7
     - 2,364.6
     - 27.2
     - 8.6
   * - ``krn_cell_alloc`` (``make pnr UNIT=krn_pnr_cell_alloc``), 32 ``fakeregfile_128x64``
     - small
     - 18,723
     - 11,176.2
     - 19,734
     - 0
     - 1,168.3
     - 64.1
     - 2,224.5
     - 3.7
     - 25.2
   * - ``krn_pfc_ctrl`` (``make pnr UNIT=krn_pnr_pfc_ctrl PNR_CORES=2``), reset timed
     - small
     - 8,368
     - 1,908.0
     - 8,007
     - 0
     - 2,191.5
     - 51.5
     - 2,338.9
     - 22.9
     - 99.8
   * - ``krn_pfc_watchdog`` (``make pnr UNIT=krn_pnr_pfc_watchdog PNR_CORES=8``), reset timed
     - small
     - 6,818
     - 1,152.9
     - 6,651
     - 0
     - 1,860.8
     - 56.2
     - 2,368.2
     - 24.2
     - 6.4
   * - ``krn_qm_pick`` and ``krn_qm_rd_arb`` (``make pnr UNIT=krn_pnr_qm_pick PNR_BUILD=reduced``)
     - reduced
     - 208
     - 37.0
     - 194
     - 0
     - 2,273.5
     - 21.5
     - 2,397.4
     - 20.9
     - 2.1
   * - ``krn_rel_unit`` (``make pnr UNIT=krn_pnr_rel_unit PNR_BUILD=reduced``)
     - reduced
     - 3,098
     - 447.3
     - 3,038
     - 0
     - 2,123.0
     - 19.2
     - 2,370.9
     - 11.0
     - 4.5
   * - ``krn_rel_xbar`` (``make pnr UNIT=krn_pnr_rel_xbar PNR_BUILD=reduced``)
     - reduced
     - 8,721
     - 1,156.7
     - 8,609
     - 0
     - 1,549.9
     - 54.6
     - 2,303.3
     - 19.3
     - 11.6
   * - ``krn_qm_pool`` (``make pnr UNIT=krn_pnr_qm_pool PNR_BUILD=reduced``), 4 ``fakeregfile_128x64``
     - reduced
     - 12,358
     - 2,930.0
     - 12,303
     - 0
     - 1,908.3
     - 65.2
     - 2,225.2
     - 7.7
     - 12.8
   * - ``krn_mc_repl`` (``make pnr UNIT=krn_pnr_mc_repl PNR_CORES=8``), reset timed
     - small
     - 6,297
     - 954.1
     - 6,162
     - 0
     - 2,186.3
     - 66.7
     - 2,366.7
     - 33.5
     - 8.9
   * - ``krn_qm_xblock`` (``make pnr UNIT=krn_pnr_qm_xblock PNR_BUILD=reduced``)
     - reduced
     - 10,660
     - 1,685.5
     - 10,418
     - 0
     - 1,867.9
     - 73.9
     - 2,209.7
     - 35.7
     - 13.1
   * - ``krn_csr_peaks`` (``make pnr UNIT=krn_pnr_csr_peaks PNR_BUILD=reduced``)
     - reduced
     - 15,284
     - 2,355.5
     - 14,985
     - 0
     - 1,740.4
     - 64.8
     - 2,173.4
     - 29.3
     - 27.2

The recovery and removal slack of the runs with the reset timed is given
below. Every flop reset pin of these units has both checks.

.. list-table::
   :header-rows: 1

   * - Unit
     - Recovery WC (ps)
     - Removal WC (ps)
     - Recovery BC (ps)
     - Removal BC (ps)
     - Reset pins
   * - ``krn_pfc_ctrl`` (``make pnr UNIT=krn_pnr_pfc_ctrl PNR_CORES=2``)
     - 1,648.9
     - 67.9
     - 2,116.5
     - 33.1
     - 542
   * - ``krn_pfc_watchdog``
     - 2,097.6
     - 78.9
     - 2,318.9
     - 39.9
     - 656
   * - ``krn_qm_pick`` and ``krn_qm_rd_arb``
     - 2,473.2
     - 21.5
     - 2,481.1
     - 23.1
     - 4
   * - ``krn_rel_unit``
     - 2,473.3
     - 19.0
     - 2,488.0
     - 12.7
     - 4
   * - ``krn_rel_xbar``
     - 2,364.3
     - 80.3
     - 2,449.1
     - 31.4
     - 44
   * - ``krn_qm_pool``
     - 2,129.2
     - 156.1
     - 2,343.3
     - 62.8
     - 51
   * - ``krn_mc_repl``
     - 2,386.5
     - 84.2
     - 2,456.9
     - 40.8
     - 31
   * - ``krn_qm_xblock``
     - 2,175.9
     - 96.1
     - 2,369.3
     - 42.4
     - 143
   * - ``krn_csr_peaks``
     - 1,943.8
     - 139.6
     - 2,241.2
     - 60.7
     - 880

Right after clock-tree synthesis the worst removal slack was -183.2 ps at WC,
because the reset input may change 20 ps after the edge while the clock
reaches the flops through its tree. The hold repair of the same step, which
inserted 19 buffers, brought it to +3.2 ps (``4_1_cts.log``). The run took
99.8 minutes with 2 cores on the shared machine, 75 of them in detailed
routing, and its largest process peaked at 5.26 GB (``/usr/bin/time -v``).

The four runs of the reduced parts took 2.1 to 12.8 minutes each. As
``/usr/bin/time -v`` reports them, the largest process peaked at 6.7 GB in
the run of ``krn_qm_pool`` and at 10.5 GB in that of ``krn_rel_xbar``, and
at 6.6 GB over the first batch of ``krn_qm_pick``, ``krn_rel_unit`` and the
first run of ``krn_qm_pool``. The first run of ``krn_qm_pool``, with no
hold margin in the repair, ended at -9.2 ps of hold at BC on a write data
pin of a register file, although the hold repair after global routing had
reached +0.017 ps, so the flow now repairs hold 20 ps past zero
(``HOLD_SLACK_MARGIN``). The runs of ``krn_qm_pick``, ``krn_rel_unit`` and
``krn_rel_xbar`` were made before that setting. The second run of
``krn_pfc_watchdog``, with the setting, took 6.4 minutes and peaked at 4.4 GB. The layouts of
``krn_mc_repl`` with the reset timed and of ``krn_qm_xblock`` took 8.9 and
13.1 minutes and peaked at 4.6 and 6.1 GB, and that of ``krn_csr_peaks``
took 27.2 minutes and peaked at 6.8 GB, one at a time with no other large
job on the machine.

The cell count includes the wrapper's shift and capture flops and excludes
the tap cells and the fillers. Of these units ``krn_cell_alloc`` has RAMs over
4,096 bits, its free lists, which are placed as 32 register-file macros, and
``krn_qm_pool`` its descriptor and link RAMs, placed as four.
Its hold slack at the fast corner is the smallest of these layouts (+3.7 ps).
The run time depends on the load of the machine, which was shared with long
synthesis runs. The layout of ``krn_sched`` was started twice and has no
figure: the first run was stopped with the queue of layouts it belonged to, and
the kernel killed the second for memory in detailed routing, after 12.8
minutes, when the machine was shared with a test run. A trial layout of one 2048 x 11 RAM alone
under ``KRN_RAM_MACROS`` (four ``fakeregfile_128x64``, 370 cells after
synthesis) stopped in clock-tree synthesis on the hold repair of the macro
inputs (see the known issues). The layouts of the other units have wrappers
and are listed in the README, and none of them has been run.

