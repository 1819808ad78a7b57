Timing
======

Karnal-TM runs on one core clock of 3.125 ns (320 MHz) in both builds, the
clock of the requirements. The design is mapped to ASAP7 cells by the
synthesis step of OpenROAD-flow-scripts. Every unit is timed before placement
by ``make synth``, and the units that fit this machine are laid out by
``make pnr``. A path that fails the clock is fixed in the RTL, never with a
timing exception.

Timing rules
------------

Clock and corners
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Rule
     - Before placement (``make synth``)
     - In layout (``make pnr``)
   * - Clock
     - 3.125 ns, ideal, with no latency or uncertainty
     - 3.125 ns through the clock tree that the flow builds
   * - Corners
     - Slow (SS, 0.63 V, 100 C)
     - WC and BC of the platform, with the register files' own Liberty models
   * - Checks
     - Setup
     - Setup, hold, recovery and removal
   * - Wires
     - No parasitics and no buffering of high-fanout nets
     - Parasitics of the routed design, extracted by OpenRCX
   * - RAMs over 4,096 bits
     - One black box per size (see RAM macros)
     - Register-file macros, placed with a 2 um halo
   * - Reset
     - A false path (see Exceptions)
     - Timed at every flop reset pin

Before placement, a path with a large fanout will be faster after buffering
and a long wire will be slower. Hold, recovery, removal, the fast corner,
placement, the clock tree and wire parasitics are checked only in the
layouts.

Port budgets
~~~~~~~~~~~~

A unit timed alone by ``make synth`` has no input or output delay, so its
port paths show only its own share. Every path that crosses a unit port is
timed in the assembled top, where the input of a unit sees the real arrival
from its neighbour and the output its real required time.

.. list-table::
   :header-rows: 1

   * - Design
     - Maximum input and output delay
     - Set by
   * - Unit timed alone by ``make synth``
     - 0
     - ``KRN_PORT_BUDGET`` unset, or 0 for a unit assembled from its parts
   * - Ports of the assembled ``krn_tm``, which face the MACs and the CSR host
     - 30% of the period (937.5 ps)
     - ``KRN_PORT_BUDGET=0.3`` in ``scripts/synth.sh``
   * - Unit laid out by ``make pnr``
     - 20% of the period (625 ps)
     - ``PNR_PORT_BUDGET`` in the Makefile

Every port except the clock also has a minimum input delay of 20 ps, the clock
to output of a fast neighbour flop, and a minimum output delay of -10 ps, the
hold time of the receiving flop, so the hold checks at the ports are not
empty. The reset input takes the same delays as the data inputs.

Failing checks
~~~~~~~~~~~~~~

``make synth`` fails if a tool is missing, a step fails, a report cannot be
parsed, a unit has no result, an endpoint is unconstrained or a path has
negative slack. ``make pnr`` runs ``scripts/pnr_check.py`` after the flow of
each layout. It fails on any of these:

- a missing, repeated or unparsed report line (a count that is not a whole
  number, for example), or a failed flow step
- an unrouted signal or clock net, or no routed net at all
- a violation in the detailed router's report, a router DRC count that differs
  from that report, or a net with an antenna violation
- a driven net without extracted parasitics
- a clock count other than one, a clock that is not propagated, or a period
  longer than the core clock
- a data port without exactly one minimum and one maximum delay for each edge,
  or a port delay looser than those under Port budgets (a tighter one passes)
- any constraint besides the clock, the port delays and the propagated clock
  (a false path, multicycle path, case value, derate, uncertainty or named path
  group, for example)
- a final timing whose WC corner reads other Liberty files than the SS files of
  the platform, or whose BC corner reads other files than the same ones at FF
  (as ``6_report.log`` lists them)
- negative setup, hold, recovery or removal slack at either corner, or a worst
  slack over all endpoints that differs from the worst path of the groups
- an unconstrained endpoint, or a register or macro clock pin that no clock
  reaches
- a flop reset pin without a recovery or removal check, or a layout in which no
  reset pin has these checks

The constraints are read back from the timer after the final report, so a
layout run with a longer period, a looser port budget or an added exception
fails even though the flow itself finished.

Exceptions
----------

The constraints are in ``syn/constraint.sdc``. The exceptions below are the
only ones, and there is no multicycle path.

.. list-table::
   :header-rows: 1

   * - Exception
     - Where
     - Reason
   * - ``set_false_path -from [get_ports rst_n]``
     - ``make synth`` only. ``make pnr`` sets ``KRN_LAYOUT``, which leaves it
       out.
     - The reset tree is built during placement, so an unbuffered reset net
       before placement has no meaningful delay.
   * - ``set_false_path -through`` the net ``rst_sync_n``
     - ``make synth``, assembled ``krn_tm``
     - The synchronized reset reaches every unit, for the same reason.
   * - Outputs that a unit netlist ties to a constant are set to that value
       (``set_logic_zero``, ``set_logic_one``)
     - Assembled top and assembled units (``syn/sta_top.tcl``)
     - A tied output has no arc in a timing model, so without the value its
       pin and the inputs that it drives are reported as unconstrained
       endpoints.

The tied outputs are bit 0 of ``s_axil_bresp`` and ``s_axil_rresp`` of
``krn_csr`` (both responses are OKAY or SLVERR), 21 bits of the ``frame`` and
``rel`` outputs of ``krn_ingress`` and 12 bits of the ``beat`` and ``stat``
outputs of the read engine. ``syn/model.tcl`` lists them beside the model
(``model.const``). The values are those of port 0, and another instance may
hold the other value of a bit that depends on the port number. The assembled
timing therefore stops with an error if a constant reaches a glue cell with
more than one input, where its value could hide a path.

Two settings change what a check sees without removing a path. Each input of
a RAM black box in ``make synth`` carries the delay of the buffer tree that
layout will build (see RAM macros), because the netlist before placement has
no buffers and one gate would otherwise drive the summed pins of every tile.
The layout flow repairs hold 20 ps past zero (``HOLD_SLACK_MARGIN`` in
``syn/config.mk``), because the register files need 50 ps of hold on every
input and the hold slack of a path into them falls by about 10 ps from the
repair to the routed design.

How the units are mapped
------------------------

Synthesis steps
~~~~~~~~~~~~~~~

You run ``make synth BUILD=<folder> JOBS=2``. It calls ``scripts/synth.sh``,
which writes its files under ``<folder>/synth`` in these steps:

1. The flow's canonicalize step elaborates ``krn_tm`` once with slang.
   ``syn/ram_blackbox.tcl`` replaces every RAM over 4,096 bits by a black box,
   and ``syn/ram_macro_lib.py`` writes a Liberty model of each black box.
2. For each unit, ``syn/cut.tcl`` takes the first instance of the unit out of
   that elaboration, because its struct ports are type parameters that only
   ``krn_tm`` sets.
3. The flow's Yosys step maps the unit to ASAP7 cells (``1_2_yosys.v``,
   ``synth_stat.txt``).
4. ``syn/sta.tcl`` times the unit alone (``timing.rpt``, ``timing.wns.rpt``,
   ``timing.unconstrained.rpt``) and writes its timing model
   (``model.lib``) with the setup of every input, the clock to output of every
   output and the delay of every combinational path from an input to an
   output.
5. ``syn/cut.tcl`` writes the glue of ``krn_tm`` with every unit instance as a
   black box, and the flow maps it. ``syn/sta_top.tcl`` times this netlist
   with a copy of the unit's model for each instance, so every path between
   units is timed end to end through the real neighbour.
6. ``syn/summary.py`` writes ``summary.tsv`` (one row per unit),
   ``parts.tsv`` (one row per part) and ``paths.tsv`` (the ten worst paths of
   the design).

The peak memory and run time of each mapping are kept beside it
(``peak_gb.txt`` and ``minutes.txt``, measured with ``/usr/bin/time -v``).

.. list-table::
   :header-rows: 1

   * - Option
     - Effect
   * - ``KRN_BUILD=small``
     - Takes the small build (the large build is the default)
   * - ``UNITS="krn_qm krn_sched"``
     - Runs steps 2 to 4 for these units or parts only. The assembled top
       takes the models left by earlier runs for the others.
   * - ``REUSE_ELAB=1``
     - Skips step 1
   * - ``STA_ONLY=1``
     - Times the netlists of the last run again
   * - ``ASSEMBLE=0``
     - Leaves out step 5 and writes the tables of the units of the run only
   * - ``REUSE_PARTS=1``
     - Maps only the glue of a unit timed through its parts and takes the part
       models of earlier runs
   * - ``BY_PARTS``
     - Names the units timed through their parts
   * - ``STREAMS=4``, ``SYNTH_MEMORY_GB=20``
     - Maps in background streams with a memory guard (see Streams)
   * - ``TIME_BLOCKS="krn_qm_pick krn_syn_rel_xbar"``
     - Times single blocks, each elaborated alone. A block with type
       parameters is timed through a wrapper in ``syn/blocks`` that sets the
       types of the large build.
   * - ``SYNTH_WHOLE=1``
     - Maps and times ``krn_tm`` as one netlist, for a machine with the memory
       for it

The large top is not synthesized whole, because its mapping does not fit the
memory of this machine (one ingress port alone maps to 66,475 cells). Its
units are assembled instead.

Streams
~~~~~~~

``STREAMS=4`` runs steps 2 to 4 in up to four background streams after the
one elaboration. Every stream takes the next job from one shared list until
the list is empty. A job is a unit mapped whole, a part of a unit, or the glue
of a unit timed through its parts together with its assembled timing. A glue
job waits until every part of its unit is done, and it fails without being
mapped when one of them failed. The list is ordered by the expected minutes
from the start of a job to the end of its unit, from a table in
``scripts/synth.sh``. Each mapping takes ``JOBS`` cores, so four streams with
``JOBS=2`` fill eight cores. When every stream has ended, the target fails if
a job or a stream failed or a job was left unfinished, and then assembles the
top as without streams. Each job keeps its logs, ``minutes.txt`` and
``peak_gb.txt`` in its own folder. The minutes of the ``krn_tm`` row in
``summary.tsv`` add up those of the units, so they are not the wall time of
the run.

``SYNTH_MEMORY_GB=20`` starts a job only while the expected peaks of the jobs
running in the other streams and of its own job add up to at most 20 GB, and
while ``MemAvailable`` in ``/proc/meminfo`` is at least the job's expected
peak plus 4 GB. Otherwise the stream waits with no time limit, tries again
every 15 seconds and reports every five minutes that it waits. A job whose
peak is larger than the budget still starts when no other job of the run is
running. The reserve is 4 GB, because a mapping that has just started has
not yet taken its memory and the kernel killed mappings when about 1 GB was
left. The largest expected peak is that of the assembled
timing of ``krn_read_engine`` (5.47 GB), which therefore starts only with at
least 9.5 GB free.

Units timed through their parts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four units of the large build do not map whole on this machine, so they are
timed through their parts at full size (``BY_PARTS``, empty in the small
build).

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

Each part is taken through steps 2 to 4 on its own. ``syn/cut.tcl`` cuts the
first instance of the part out of the elaborated ``krn_tm``, so every type
parameter is that of the build. ``syn/cut.tcl`` then cuts the unit with every
part instance as a black box, the flow maps this glue, and
``syn/sta_top.tcl`` times it with a copy of the part's model for each
instance. Every path between parts, and between a part and the unit's own
flops and RAMs, is timed end to end, and ``timing.units.tsv`` lists the worst
path through each part instance. The assembled unit writes its own model,
which the assembled top takes like that of any other unit. A missing part
model fails the unit, and no model of the unit is written then. ``UNITS`` can
name a part, which is then mapped and timed alone.

One model stands for every instance of a part, just as the model of port 0
stands for every instance of a per-port unit in the assembled top. The
instances differ only in their port or bank number. The paths inside a part
are those of the part timed alone, because its model shows only its pins. The
data RAM, the two link halves and the registered link output of each bank in
``krn_cell_buffer`` are not in a part, so they are timed in the glue of the
unit.

To find the worst path through each instance, ``syn/sta_top.tcl`` starts from
the pin of least slack, because one search through every pin of a large model
at once took over an hour. The model of ``krn_read_xbar`` alone is 690 MB,
because every bit of a lane response has an arc from the same bit of every
bank response (558,624 of its 657,344 arcs), and the model of the read engine
is 104 MB. The timing of the assembled read engine holds 5.47 GB from the
moment it has read the models, so you should run it (``make synth
UNITS=krn_read_engine REUSE_ELAB=1 REUSE_PARTS=1 STA_ONLY=1 ASSEMBLE=0
JOBS=2``) only with at least 8 GB free.

RAM macros
~~~~~~~~~~

The flow refuses memories over 4,096 bits. With ``KRN_RAM_MACROS`` defined,
which ``syn/config.mk`` does for ``make pnr``, every ``krn_ram_1r1w`` instance
over 4,096 bits is built from the platform's 1R1W register files
(``fakeregfile_32x46``, ``fakeregfile_64x64`` and ``fakeregfile_128x64``),
tiled in depth and width. The wrapper takes the shape with the least total
macro area for its size. Words of at most half the macro width share a macro
line (2, 4 or more lanes, a power of two) and are written through the macro's
bit mask, so a narrow, deep RAM does not waste most of each macro. A
registered row and lane select the read data. Every size over 4,096 bits has a
tiling. Instances of 4,096 bits or less are built from flops as the RTL
describes them. The platform's ``fakeram`` macros are not used, because they
have one port and cannot take a read and a write in the same cycle.

The register files' Liberty models give these figures, the same for every
corner, so the WC and BC slack of a layout is not a corner figure at the macro
pins.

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
area of its tiling. An input of a tiling drives the same pin of every tile in
its row or column, up to 256 in the large build. Each input of a black box
therefore shows the load of one BUFx4 and adds to its setup time 63 ps per
level of a buffer tree of fan-out four (BUFx4 driving four tile pins at the
slow corner), four levels for 256 tiles. The tree is an estimate with no
wire, not a built tree. The row and lane multiplexers after the tiles are not
in the clock to output of a black box, while a layout times them.

Paths shaped for timing
~~~~~~~~~~~~~~~~~~~~~~~

These structures were chosen to meet the clock. None of them changes a cycle
unless it says so.

- The stamp pick of ``krn_qm`` compares every pair within each set of four
  candidates and then every pair among the four set picks, so two compares
  and a key mux sit in the cycle. Each compare places the round-robin rank of
  a candidate below its stamp in one wrap-aware compare, so a tie needs no
  separate equality compare. The small build has four candidates, a single
  set, so its pick is one level of compares. The order of stamps more than
  half the stamp range apart is given in the interface specification (Where
  requests meet).
- The stamp counter of ``krn_qm`` has one copy per ingress port. Every copy
  counts from the same reset, so they are equal in every cycle, and each
  drives only the 16 crossing blocks and the pool of its own port (17 unit
  pins) instead of 272. A keep attribute guards the copies against a merge of
  equal flops, and an assertion checks that they agree.
- ``krn_qm`` chooses the index, refill and length of each head by the queue
  while the pick runs, so only a 16-way choice by the winner follows the pick.
- ``krn_sched`` registers the length of a popped frame (``pick_len``) before
  its shapers charge it, so no path runs from the stamp pick of ``krn_qm``
  into a bucket level. Each bucket keeps its level less the wire overhead, so
  the registered length meets one subtraction on its way to the open test. In
  the cycle of the charge the open test uses the level after the charge, so a
  bucket still starts a frame every second cycle and its open decisions are
  those of the charge a cycle earlier (Interface specification, Shapers).
- The writer of ``krn_ingress`` registers ``alloc_req.done``, so the grant of
  a cycle reaches no request. Its model has no arc from ``alloc_rsp`` to
  ``alloc_req``. Ownership of a link half ends a cycle later, so another port
  can take that half one cycle later.
- The link halves of ``krn_cell_buffer`` are addressed straight from the read
  request and their output is registered, so the link leaves a flop instead of
  a RAM with 218 ps clock to output. The read latency is unchanged.
- The urgent flag of each ingress port crosses from ``krn_ingress`` to
  ``krn_cell_buffer`` between two flops, so the bank arbiters see it as
  registered state and the record level reaches no arbiter in the cycle.
- The release queues of ``krn_cell_buffer`` form their state for each of the
  four grant outcomes ahead of the late bank grants, and the grants only pick
  one.

The count read-modify-write of the release units was read and not changed.
Its path runs from the count RAM, with 218 ps clock to output, through the
forwarding mux, a 5-bit increment and compare to the RAM write data. It lies
within the worst slack of ``krn_cell_buffer`` in the small build and has not
been timed at the large size.

Results before placement
------------------------

Cells and area are those of Yosys (``synth_stat.txt``). The area leaves out
the RAM black boxes, which count as one cell each. The slack of a unit alone
is that of its worst register-to-register path, and levels count the cells
between the launching and the capturing element, buffers included. A row
taken before a later change of its unit names that change, from the table
below.

.. list-table::
   :header-rows: 1

   * - Change
     - Unit
     - Effect
   * - Ingress share
     - ``krn_rel_xbar`` in ``krn_cell_buffer``
     - Ingress discards take three of every four cycles in which both kinds of
       release wait for a bank's release unit, with a second round robin
       beside the first.
   * - First-beat group map
     - ``krn_ingress_rx`` in ``krn_ingress``
     - Each frame takes its group map and lossless bits as they were at its
       first beat, from two registers beside the beat (56 flops per port).
   * - Delayed PFC map
     - ``krn_pfc_ctrl``
     - The group map and ``LOSSLESS`` are registered for ``krn_pfc_tx``
       (28 flops per port), so a commit reaches the PFC frames in step with
       the XOFF state.
   * - Head choice by the queue
     - ``krn_qm``
     - See Paths shaped for timing.
   * - Registered charge
     - ``krn_sched``
     - See Paths shaped for timing.
   * - Reserve and class changes
     - ``krn_adm_group`` and ``krn_adm_pool`` in ``krn_admission``
     - A lowered minimum reserve is freed ahead of the shared use, reserve and
       headroom uses stay out of the shared pool, and a frame takes its
       lossless class with its group at the first beat.
   * - Single write merge
     - ``krn_csr_settings`` in ``krn_csr``
     - A port-setting write is merged once in the settings block, and the
       plain settings in force load the merged word.
   * - Urgent discards
     - ``krn_rel_xbar`` in ``krn_cell_buffer``, ``krn_ingress_writer`` in
       ``krn_ingress``
     - The discards of a port whose record holds more than 160 cells take a
       bank ahead of every other release, with a third round robin by
       source. The flag leaves a flop in the writer and is registered again
       in the crossbar (one flop per port in each). Only the single-unit
       runs below were taken after it.
   * - Pop hold
     - ``krn_qm_xblock`` and the egress pop pipeline in ``krn_qm``,
       ``krn_sched``
     - Each crossing block gives two fill flags per queue from its count.
       The queue manager takes ``nonempty`` from them and adds ``pop_hold``,
       an OR over the ingress ports of each queue, which the scheduler
       takes into its pop mux beside the pause. No run below was taken
       after it.
   * - Group clamp
     - ``krn_csr_settings`` in ``krn_csr``
     - The group code of each ``PRIO_GROUP`` nibble is clamped on all four
       written bits before the word is cut to its register bits. No run
       below was taken after it.
   * - Control-frame keep check
     - ``krn_ingress_rx`` in ``krn_ingress``
     - The control-frame flag also takes ``tkeep`` of byte 13. No run below
       was taken after it.

.. list-table::
   :header-rows: 1

   * - Run
     - Make target
     - Wall time
     - Largest process
   * - Small build, every unit and the assembled top
     - ``make synth KRN_BUILD=small STREAMS=4 JOBS=2``
     - 13.2 minutes (0.3 elaboration, 12.5 streams, 0.2 top)
     - 0.87 GB (mapping of ``krn_qm``)
   * - Large build, every unit and part and the assembled top
     - ``make synth STREAMS=4 JOBS=2 SYNTH_MEMORY_GB=18``
     - 58 minutes (5.0 elaboration, 51.0 streams, 1.7 top)
     - 5.74 GB

Both runs were made on one commit. The RTL after it differs in the urgent
discards, the lent bank pairs of ``krn_cell_alloc``, ``SHARED_FREE``, the
replication RAM of ``krn_mc_repl`` in the large build, the pop hold, the group
clamp and the control-frame keep check. The units below
were then synthesized and timed alone in the large build (``UNITS="krn_cell_alloc
krn_ingress krn_cell_buffer" make synth STREAMS=1 JOBS=1``) on the commit with
the first three changes. That run reports the assembled top as failed, because
the other units were not mapped, and its unit figures stand.

===================  =======  ==========  ======================  ==============  =========
Unit                 Cells    Area (um2)  Worst slack alone (ps)  Run time (min)  Peak (GB)
===================  =======  ==========  ======================  ==============  =========
``krn_cell_alloc``   96,612   11,294.6    1,372.2                 17.1            0.76
``krn_ingress``      79,297   11,066.3    1,991.3                 1.9             0.28
``krn_cell_buffer``  455,014  51,627.5    1,638.5                 48.2            1.41
===================  =======  ==========  ======================  ==============  =========

Within ``krn_cell_buffer``, ``krn_rel_xbar`` has 186,643 cells and a worst
slack of +1,638.5 ps alone.

In the small run the mapping of ``krn_qm`` (11.5 minutes) held up the streams.

Small build
~~~~~~~~~~~

The figures are those of ``make synth KRN_BUILD=small STREAMS=4 JOBS=2``, and the
run times those of each mapping with four units mapped at a time.

====================  =======  ==========  ======================  ===========================  ==============
Unit                  Cells    Area (um2)  Worst slack alone (ps)  Worst slack in the top (ps)  Run time (min)
====================  =======  ==========  ======================  ===========================  ==============
``krn_csr``           112,967  15,882.4    1,946.3                 1,390.1                      3.6
``krn_pfc_ctrl``      4,716    721.0       2,424.9                 1,857.0                      0.1
``krn_pfc_watchdog``  5,284    738.1       1,969.5                 1,764.9                      0.2
``krn_cell_alloc``    11,950   1,574.8     1,973.5                 1,308.3                      0.4
``krn_admission``     97,398   12,602.1    1,399.6                 1,245.8                      5.0
``krn_mc_repl``       6,334    872.3       2,607.5                 2,021.6                      0.1
``krn_sched``         18,586   2,497.2     1,541.4                 1,109.4                      0.8
``krn_ingress``       49,164   6,924.2     2,078.6                 1,245.8                      0.7
``krn_egress``        56,280   7,546.1     1,872.7                 1,163.0                      1.6
``krn_read_engine``   149,893  16,562.6    1,951.2                 1,315.3                      3.0
``krn_qm``            204,909  27,456.8    1,487.7                 1,109.4                      11.5
``krn_cell_buffer``   34,549   4,345.6     2,039.3                 1,308.3                      1.3
====================  =======  ==========  ======================  ===========================  ==============

Every unit meets the clock alone with at least 1.39 ns to spare. The
assembled top has 1,173,204 cells and 155,626.1 um2, RAM macros apart, and
its worst path has 1,109.4 ps of slack, from ``nonempty`` of ``krn_qm`` into
``krn_sched``. The shaper charge ends at the length register of
``krn_sched`` and is no longer among the worst paths.

``krn_csr`` has 112,967 cells, 67% of the 169,464 it had before its port
settings moved into RAMs, so the aim of half is missed (see the known issues).
Its four settings RAMs (256 x 32, one ``fakeregfile_128x64`` each, 275.2 um2)
and its curve RAM (32 x 244, six ``fakeregfile_32x46``, 494.5 um2) are black
boxes, so 1,595.3 um2 of register files come on top of its area. The
``krn_qm`` row keeps all 96 copy flops of the stamp counter.

Large build
~~~~~~~~~~~

The figures are those of one run of ``make synth STREAMS=4 JOBS=2
SYNTH_MEMORY_GB=18`` on the current RTL, every unit and part mapped after one
elaboration and the top assembled from their models.

The assembled top has 8,963,852 cells and 1,145,465.0 um2, RAM macros apart,
counting every instance of a per-port unit or a part. Every unit and part
meets the clock alone, and so does every path between units. The worst path
of the top is the one inside ``krn_qm`` (+168.0 ps, see below). The worst path
between units is the shaper charge, from the stamp pick of ``krn_qm`` through
``pick_len`` into the length register of ``krn_sched`` (+819.8 ps).
``pick_len`` reaches the pin 2,275.2 ps after the clock. Every other path
between units has at least 1,143.5 ps, from the allocator's grant through
``krn_ingress`` to the cell writes of ``krn_cell_buffer``.

The table gives each unit alone and the worst path through any of its
instances in the assembled top. A unit timed through its parts counts each
part once for every instance and adds its glue, and its run time adds those
of its glue and its assembled timing.

====================  =========  ==========  ======================  ===========================  ==============  =========
Unit                  Cells      Area (um2)  Worst slack alone (ps)  Worst slack in the top (ps)  Run time (min)  Peak (GB)
====================  =========  ==========  ======================  ===========================  ==============  =========
``krn_csr``           496,052    69,226.1    1,768.3                 1,454.3                      31.1            3.75
``krn_pfc_ctrl``      4,744      725.4       2,359.4                 1,840.2                      0.3             0.17
``krn_pfc_watchdog``  5,284      738.1       1,969.5                 1,847.9                      0.5             0.17
``krn_cell_alloc``    80,235     9,610.8     1,573.6                 1,143.5                      8.5             0.75
``krn_admission``     927,226    112,025.8   1,094.7                 1,166.2                      8.8             0.32
``krn_mc_repl``       9,317      1,281.8     2,492.5                 1,774.1                      0.3             0.17
``krn_sched``         18,586     2,497.2     1,541.4                 819.8                        1.1             0.23
``krn_ingress``       79,784     11,092.8    2,018.2                 1,143.5                      1.4             0.29
``krn_egress``        31,620     3,998.5     1,861.5                 1,261.2                      0.7             0.21
``krn_read_engine``   1,355,643  138,785.8   1,070.7                 1,290.9                      29.1            2.89
``krn_qm``            3,267,397  439,782.2   168.0                   819.8                        12.5            1.67
``krn_cell_buffer``   447,629    50,671.5    1,643.8                 1,143.5                      39.8            1.42
====================  =========  ==========  ======================  ===========================  ==============  =========

The parts below were mapped and timed alone, and the slack in the unit is
that of the worst path through any instance of the part in the assembled
unit. A part that a path crosses counts as one level.

======================  ===================  =========  =========  ==========  ======================  ============================  ======  =================
Part                    Unit                 Instances  Cells      Area (um2)  Worst slack alone (ps)  Worst slack in the unit (ps)  Levels  Mapping (min, GB)
======================  ===================  =========  =========  ==========  ======================  ============================  ======  =================
``krn_adm_decide``      ``krn_admission``    1          20,615     2,597.0     1,094.7                 1,147.6                       40      1.6, 0.21
``krn_adm_wred_draw``   ``krn_admission``    16         8,350      917.3       2,056.9                 1,360.6                       20      1.1, 0.17
``krn_adm_group``       ``krn_admission``    16         13,349     1,631.1     1,445.0                 1,296.2                       33      1.4, 0.20
``krn_adm_queue``       ``krn_admission``    16         30,421     3,694.5     1,672.4                 1,110.7                       28      2.8, 0.32
``krn_adm_wred_curve``  ``krn_admission``    16         4,097      523.0       1,867.6                 1,952.1                       24      0.5, 0.17
``krn_adm_pool``        ``krn_admission``    1          2,813      411.1       2,013.3                 1,529.9                       21      0.4, 0.17
``krn_read_port``       ``krn_read_engine``  16         22,064     2,832.9     2,028.3                 1,070.7                       20      0.8, 0.19
``krn_read_xbar``       ``krn_read_engine``  1          1,002,619  93,459.7    2,209.9                 1,070.7                       17      28.1, 2.89
``krn_qm_xblock``       ``krn_qm``           256        10,858     1,530.4     2,536.0                 168.0                         9       0.9, 0.18
``krn_qm_pick``         ``krn_qm``           16         3,534      392.3       1,866.4                 168.0                         23      0.8, 0.17
``krn_qm_pool``         ``krn_qm``           16         683        99.3        2,546.1                 168.0                         5       0.4, 0.17
``krn_qm_rd_arb``       ``krn_qm``           16         449        48.6        2,394.3                 1,356.7                       14      0.2, 0.17
``krn_rel_unit``        ``krn_cell_buffer``  32         218        43.5        2,410.5                 1,667.4                       8       0.2, 0.17
``krn_rel_xbar``        ``krn_cell_buffer``  1          179,258    21,078.8    1,643.8                 1,667.4                       26      28.7, 1.14
======================  ===================  =========  =========  ==========  ======================  ============================  ======  =================

The longest jobs were the glue of ``krn_cell_buffer`` (39.8 minutes with its
assembled timing) and the mappings of ``krn_csr``, ``krn_rel_xbar`` and
``krn_read_xbar``. ``krn_csr`` has 496,052 cells, 67% of the 740,126 it had
before its settings RAMs (aim half, missed). The 256 crossing blocks of
``krn_qm`` are 2,779,648 cells and the read crossbar 1,002,619. The glue of
``krn_qm`` (413,093 cells, the unit less its parts, with the muxes that gather
the heads of the picked queue from the 16 ingress ports and the read queues)
and of ``krn_cell_buffer`` (261,395 cells, with the write steering of 16
ports into 32 banks) are larger than most units.

The worst path inside a unit is that of ``krn_qm`` (+168.0 ps), which leaves
``pick_queue``, the registered queue of a pop of each egress port. That
register also selects the heads gathered from the crossing blocks for the
pick (up to about 5,700 loads per bit in the large build through the mapped
buffers). This is a small margin before placement. One copy of
``pick_queue`` per ingress port would split its load without changing the
cycle behaviour, and it has not been made.

The worst path of the assembled read engine leaves the request address of a
read port, becomes a grant in the bank arbitration of ``krn_read_xbar`` and
ends in the read port behind the grant. The worst path between parts of
``krn_admission`` runs from the registered charge destination, which one
inverter drives into all 16 ``krn_adm_queue`` instances (467 ps), to the
receive-side charge of a queue, which needs 1,470 ps behind its pin
(+1,110.7 ps). The worst path of that unit is the one of ``krn_adm_decide``
alone.

Layout
------

Running a layout
~~~~~~~~~~~~~~~~

``make pnr BUILD=<folder>`` lays out every wrapper of ``syn/pnr_units.txt``,
each in the build listed there, and fails if any of them fails its check or a
module of ``krn_tm`` is in no layout (see below). ``make pnr UNIT=<module>
BUILD=<folder>`` lays out one unit. The Makefile takes ``UNIT`` from the
command line only, so a ``UNIT`` set in your shell does not turn plain ``make
pnr`` into a single layout. The layout uses the stock flow of
OpenROAD-flow-scripts (``syn/config.mk``, ``syn/constraint.sdc``,
``PNR_CORES`` cores, by default as many as ``JOBS``, the number of processors) and is then checked by ``scripts/pnr_check.py``.
It takes the build listed for the unit, the small build for a wrapper that
is not listed, or the build that ``PNR_BUILD`` names.
The flow synthesizes with slang and without abc, places the register-file
macros with a 2 um halo, times the WC and BC corners and extracts the
parasitics of the routed design with OpenRCX. ``syn/pnr_report.tcl`` runs
after the final report and writes ``krn_layout.rpt`` with the cell count and
area without fillers and tap cells, the routed and unrouted signal and clock
nets, the worst setup, hold, recovery and removal slack of each corner, the
worst slack over all endpoints, the number of flop set and reset pins with and
without a recovery and removal check, the unconstrained endpoints, the
register and macro clock pins that no clock reaches, the nets without parasitics, and the clocks, port
delays and other constraints as the timer holds them. It also writes these
constraints to ``krn_layout.sdc`` beside the report. OpenSTA puts the recovery
and removal checks in a path group of their own (``asynchronous``), apart from
the group of the clock, so the worst path of each group gives both kinds of
slack. A ``group_path`` would mix them, which is why the check fails on a named
path group. The DRC count is that of the detailed router
(``5_route_drc.rpt``), compared with the router's own count in
``5_2_route.json``. The check prints these figures and fails as given under
Failing checks.

``PNR_BUILD=reduced`` takes the sizes of ``KrnCfgReduced``. ``make pnr-synth
UNIT=<module>`` runs only the flow's synthesis of the same unit and prints its
cell count, register-file macros and peak memory, and it fails when the flow
failed or was killed. ``scripts/pnr_units.sh``
runs the layouts listed in ``syn/pnr_units.txt`` one after another and
collects the rows of that run in ``<folder>/pnr/summary.tsv``. It ends with
a PASS or FAIL line and exits non-zero when any layout failed.
``UNITS="..."`` picks some of them, and ``SYNTH_ONLY=1`` runs ``make
pnr-synth`` instead (``<folder>/pnr-synth/summary.tsv``). Both are options of
the script, and plain ``make pnr`` always runs the whole list. When it runs the
whole list, the script first checks with slang that every module of ``krn_tm``
is in at least one layout and stops with an error if one is not, also when
the module is a unit laid out in parts whose own logic is in no layout. It
also stops when the file list that slang gives for ``krn_tm`` does not name
``krn_tm`` itself, because an unreadable list would leave nothing to check.
``CHECK_ONLY=1`` stops after this check.

Sizes
~~~~~

On this machine a layout of 25,371 cells took 52 minutes and 15.2 GB, and
one of 59,583 cells took 95 minutes and 21.8 GB (Finished layouts), so the
small build is laid out unit by unit. The larger
units are laid out at the sizes of ``KrnCfgReduced`` (2 ports, 4 banks of 256
rows, 256 descriptors per port, a window of 8 frames), and a unit that is
still over about 60,000 cells at these sizes is laid out in parts.
``krn_tm`` itself is not laid out.

``krn_cell_buffer``, ``krn_qm`` and ``krn_csr`` are too large to lay out
whole at the reduced sizes, so they are laid out in parts. Their whole
wrappers are kept for a machine with more memory.

.. list-table::
   :header-rows: 1

   * - Whole wrapper
     - Make target
     - Synthesized cells (macros)
     - Taken before
   * - ``krn_pnr_cell_buffer``
     - ``make pnr-synth UNIT=krn_pnr_cell_buffer PNR_BUILD=reduced``
     - 97,240 (64)
     - The ingress share
   * - ``krn_pnr_qm``
     - ``make pnr-synth UNIT=krn_pnr_qm PNR_BUILD=reduced``
     - 67,349 (8)
     - The head choice by the queue
   * - ``krn_pnr_csr``
     - ``make pnr-synth UNIT=krn_pnr_csr PNR_BUILD=reduced``
     - 97,163 (12)
     - The single write merge

The logic of their own top modules goes into a layout of the whole unit at a
smaller size. That is the write steering, read registers, data RAMs and link
halves of the cell buffer, the egress pop pipeline of the queue manager, and
the AXI4-Lite channels, global settings, interrupt and read path of the CSR
block. Each of these wrappers takes its own configuration, derived from
``KrnCfgReduced`` whatever ``PNR_BUILD`` is, and these configurations are not
builds of the block.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Configuration
     - Fields changed from ``KrnCfgReduced``
   * - ``krn_pnr_cell_buffer_min``
     - ``KrnCfgLayoutCellBuffer``
     - 16 rows per bank, 64 cells
   * - ``krn_pnr_qm_min``
     - ``KrnCfgLayoutQm``
     - 128 descriptors per port, 12-bit stamps, a window of 2 frames
   * - ``krn_pnr_csr_min``
     - ``KrnCfgLayoutCsr``
     - 1 port, 2 banks, 512 cells

The cell buffer keeps two ports and four banks, and 16 rows is the fewest
whose data RAMs (8,192 bits each) are still built from register files. The
queue manager keeps two ports so that each pop picks between two ingress
ports, and 128 descriptors with 12-bit stamps are the fewest that keep the
descriptor and link RAMs of each pool over 4,096 bits. A link RAM in flops
takes more cells than the bits it saves in the crossing blocks. These blocks
keep all 13 queues, because the queue count is fixed in ``krn_pkg``. The CSR
block takes one port, because the settings, counter slots and watermarks of a
port have sizes fixed in the packages and its size follows the port count
almost alone.

Wrappers
~~~~~~~~

A unit with struct ports is laid out through a wrapper in ``syn/blocks``,
because its settings port alone has more bits than the die has pin sites. The
wrapper packs the ports of its unit into one input and one output struct and
passes both to ``krn_pnr_frame``. The frame shifts the inputs in from one pin
(``load_in``), captures every output bit in a flop of its own while
``load_in`` is high, and shifts the captured bits out to one pin
(``load_out``) otherwise. No output is folded into an XOR, because a fold
cancels two outputs that are the same signal and synthesis then removes both
capture flops. The wrapper's flops add to the cell count, and the unit's own
port paths are timed only to and from these flops. The stamp pick part takes
its reset through ``krn_reset_sync``, as every unit does in ``krn_tm``, so
that the synchronizer is laid out too.

Layouts
~~~~~~~

The layouts are listed in the order of ``syn/pnr_units.txt``, which runs
roughly from the smallest to the largest. ``make pnr UNIT=<wrapper>`` lays
out the build that the list gives, and the three wrappers at the smaller sizes
take their own configuration. The synthesized cells are those of the flow's
synthesis and include the wrapper's flops and the register-file macros. They
come from the layout run where the layout column says passed, and from an
earlier ``make pnr-synth`` otherwise. A synthesis of one unit takes under
400 MB. In the layout column, passed means that the layout passed every
check of the current ``scripts/pnr_check.py`` and ``syn/pnr_report.tcl``,
and earlier checks means that it passed the checks that these scripts made
when it was run (see Finished layouts).

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Build
     - Synthesized cells (macros)
     - Layout
     - Unit or part
   * - ``krn_pnr_qm_pick``
     - reduced
     - 177
     - passed
     - ``krn_qm_pick`` and ``krn_qm_rd_arb`` (part of ``krn_qm``) with ``krn_reset_sync``
   * - ``krn_pnr_rel_unit``
     - reduced
     - 3,435
     - passed
     - ``krn_rel_unit`` (part of ``krn_cell_buffer``)
   * - ``krn_pnr_pfc_watchdog``
     - small
     - 6,235
     - earlier checks
     - ``krn_pfc_watchdog``
   * - ``krn_pnr_mc_repl``
     - small
     - 6,632
     - earlier checks
     - ``krn_mc_repl``
   * - ``krn_pnr_pfc_ctrl``
     - small
     - 6,909
     - earlier checks
     - ``krn_pfc_ctrl``
   * - ``krn_pnr_rel_xbar``
     - reduced
     - 9,371
     - earlier checks
     - ``krn_rel_xbar`` (part of ``krn_cell_buffer``)
   * - ``krn_pnr_qm_xblock``
     - reduced
     - 11,108
     - earlier checks
     - ``krn_qm_xblock`` (part of ``krn_qm``)
   * - ``krn_pnr_qm_pool``
     - reduced
     - 12,362 (4)
     - earlier checks
     - ``krn_qm_pool`` (part of ``krn_qm``)
   * - ``krn_pnr_csr_peaks``
     - reduced
     - 14,832
     - earlier checks
     - ``krn_csr_peaks`` (part of ``krn_csr``)
   * - ``krn_pnr_cell_alloc``
     - small
     - 17,025 (32)
     - earlier checks
     - ``krn_cell_alloc``
   * - ``krn_pnr_sched``
     - small
     - 19,503
     - not run in this build
     - ``krn_sched``
   * - ``krn_pnr_cell_buffer_min``
     - reduced
     - 20,156 (48)
     - passed
     - ``krn_cell_buffer`` with its release crossbar and units at ``KrnCfgLayoutCellBuffer``
   * - ``krn_pnr_csr_counters``
     - reduced
     - 24,162 (10)
     - earlier checks
     - ``krn_csr_counters`` with ``krn_csr_count_bank`` (part of ``krn_csr``)
   * - ``krn_pnr_qm_min``
     - reduced
     - 43,012 (4)
     - earlier checks
     - ``krn_qm`` with its pools, crossing blocks and stamp picks at ``KrnCfgLayoutQm``
   * - ``krn_pnr_egress``
     - reduced
     - 44,606 (9)
     - earlier checks
     - ``krn_egress`` with ``krn_egress_gate``, ``krn_egress_pfc`` and ``krn_egress_lead``
   * - ``krn_pnr_ingress``
     - reduced
     - 46,490 (12)
     - passed
     - ``krn_ingress``
   * - ``krn_pnr_admission``
     - reduced
     - 50,435
     - passed
     - ``krn_admission``
   * - ``krn_pnr_csr_min``
     - reduced
     - 45,813 (6)
     - passed
     - ``krn_csr`` with its settings, counters and watermarks at ``KrnCfgLayoutCsr``
   * - ``krn_pnr_read_engine``
     - reduced
     - 54,043 (48)
     - passed
     - ``krn_read_engine``
   * - ``krn_pnr_csr_settings``
     - reduced
     - 57,464 (2)
     - not run
     - ``krn_csr_settings`` (part of ``krn_csr``)

The synthesized cells of ``krn_pnr_mc_repl`` were taken before the
replication queue change, those of ``krn_pnr_qm_xblock`` and
``krn_pnr_qm_min`` before the pop hold, and those of ``krn_pnr_csr_settings``
before the group clamp of ``PRIO_GROUP``. ``krn_csr_settings`` has no smaller
part and keeps 57,464 cells at the reduced sizes, while its one-port form is
inside ``krn_pnr_csr_min``. Its 4,229 output bits (the settings in force of
both ports, their WRED curves and seeds, and the read data) take as many
capture flops and multiplexers in the wrapper.

The layout of ``krn_pnr_cell_buffer_min`` may use the hold buffers of the
library (``HB1xp67`` to ``HB4xp67``), which the platform leaves out with the
other weak cells, and no other layout uses them. Its 48 ``fakeregfile_32x46``
data RAMs have 2,048 write-data inputs, each driven through one steering gate
from a flop, and every input needs 50 ps of hold. With ``BUFx2`` alone, the
hold repair of clock-tree synthesis stopped at its buffer limit (RSZ-0060)
after 5,192 buffers with -20.4 ps left, also at 30% utilization. With the hold
buffers it closed hold with 1,991 buffers. The wrapper is laid out at 30%
utilization, because at 40% one clock buffer found no legal site among the
register files (DPL-0036).

Finished layouts
~~~~~~~~~~~~~~~~

Every layout below times recovery and removal at every flop reset pin, and
none has an unrouted net or a router DRC violation. The figures are those
printed by ``make pnr UNIT=<wrapper>``, and the peak is that of the largest
process, measured by running the target under ``/usr/bin/time -v`` (the
target does not record it). The cell count includes the wrapper's flops and
the register-file macros and excludes the tap cells and the fillers. The
routed nets include the clock nets. The layouts of the first table were made
on the current RTL with 8 cores, one at a time, with at most a report of
another layout beside them, and passed every check of the current scripts.

.. list-table::
   :header-rows: 1

   * - Layout
     - Cells
     - Area (um2)
     - Routed nets
     - Setup WC, BC (ps)
     - Hold WC, BC (ps)
     - Recovery WC, BC (ps)
     - Removal WC, BC (ps)
     - Reset pins
     - Run time (min)
     - Peak (GB)
   * - ``krn_qm_pick`` and ``krn_qm_rd_arb``
     - 210
     - 37.2
     - 206
     - 2,273.5, 2,397.3
     - 47.2, 31.0
     - 2,449.9, 2,469.6
     - 44.0, 24.1
     - 4
     - 3.6
     - 1.3
   * - ``krn_rel_unit``
     - 3,102
     - 447.6
     - 3,078
     - 2,132.2, 2,371.0
     - 66.9, 33.7
     - 2,426.6, 2,464.7
     - 64.4, 35.7
     - 4
     - 9.1
     - 4.5
   * - ``krn_cell_buffer`` at ``KrnCfgLayoutCellBuffer``, 48 ``fakeregfile_32x46``
     - 25,371
     - 8,601.4
     - 27,145
     - 1,333.3, 1,972.3
     - 60.6, 26.4
     - 1,850.3, 2,242.4
     - 366.5, 136.1
     - 84
     - 51.5
     - 15.2
   * - ``krn_ingress``, 12 ``fakeregfile_32x46``
     - 46,101
     - 8,710.0
     - 46,047
     - 1,554.3, 2,064.3
     - 53.6, 4.3
     - 1,786.4, 2,187.5
     - 277.4, 105.6
     - 394
     - 62.4
     - 18.1
   * - ``krn_admission``
     - 53,477
     - 8,118.9
     - 53,014
     - 1,345.6, 2,102.5
     - 53.0, 21.1
     - 1,476.9, 2,007.3
     - 276.2, 119.6
     - 4,083
     - 67.4
     - 19.0
   * - ``krn_csr`` at ``KrnCfgLayoutCsr``, 6 register files
     - 49,086
     - 8,146.3
     - 48,862
     - 1,288.4, 1,973.0
     - 60.8, 25.9
     - 1,225.3, 1,923.5
     - 252.2, 100.6
     - 4,258
     - 59.3
     - 17.4
   * - ``krn_read_engine``, 48 ``fakeregfile_32x46``
     - 59,583
     - 12,371.3
     - 61,241
     - 1,339.6, 2,095.5
     - 49.2, 19.7
     - 1,593.6, 2,081.1
     - 327.2, 132.8
     - 482
     - 94.7
     - 21.8

The report step of ``krn_pnr_rel_unit`` and ``krn_pnr_cell_buffer_min``
stopped with a fault of the timer when it first asked a pin that belongs to
no macro for its clock property. The report script was mended and the report
step alone was run again on the same routed designs
(``make -f $(FLOW_HOME)/Makefile ... do-6_report``). Their figures and
checks are those of that second report, and their flow status is that of the
first run, whose every other step passed.

The layouts of the second table passed the checks that the scripts made when
they were run, and have not been run since. ``krn_mc_repl`` and
``krn_qm_min`` were made on the current RTL, ``krn_mc_repl`` on 3 cores in one
batch with two smaller layouts. They were checked with the constraint
read-back, the counts of unconstrained endpoints and clock pins, the
parasitics and antenna checks, the DRC comparison and the worst endpoint
slack. ``krn_mc_repl`` passed all of these. The report of ``krn_qm_min``
counted the write-clock inputs of its four register files as unconstrained
endpoints, which the current report counts as clock pins, and it passed every
other check. Neither was checked for the Liberty files of each corner. The
other layouts were checked before all of these checks, and their routed nets
leave out the clock nets. Tests ran beside most of them, and ``krn_egress``
ran on 6 cores. Of these, ``krn_qm_xblock``, ``krn_sched`` and ``krn_egress``
were made after the last change of their RTL, while the others may predate
later changes of their own RTL or of the packages that they import.
``krn_sched`` was laid out in the reduced build, which the list no longer
names for it.

.. list-table::
   :header-rows: 1

   * - Layout
     - Cells
     - Area (um2)
     - Routed nets
     - Setup WC, BC (ps)
     - Hold WC, BC (ps)
     - Recovery WC, BC (ps)
     - Removal WC, BC (ps)
     - Reset pins
     - Run time (min)
     - Peak (GB)
   * - ``krn_mc_repl``
     - 6,340
     - 962.1
     - 6,278
     - 2,075.2, 2,324.0
     - 61.8, 30.9
     - 2,371.1, 2,449.0
     - 95.0, 45.2
     - 36
     - 23.2
     - 4.0 or less
   * - ``krn_qm`` at ``KrnCfgLayoutQm``, 4 ``fakeregfile_128x64``
     - 43,569
     - 7,260.0
     - 42,917
     - 1,066.2, 2,134.0
     - 65.9, 30.1
     - 1,533.3, 2,066.2
     - 293.0, 119.5
     - 663
     - 80.8
     - 16.3
   * - ``krn_pfc_watchdog``
     - 6,818
     - 1,152.9
     - 6,651
     - 1,860.8, 2,368.2
     - 56.2, 24.2
     - 2,097.6, 2,318.9
     - 78.9, 39.9
     - 656
     - 6.4
     - 4.4
   * - ``krn_pfc_ctrl``
     - 7,455
     - 1,589.1
     - 7,165
     - 1,987.2, 2,307.3
     - 57.1, 27.2
     - 2,006.4, 2,282.6
     - 99.4, 46.9
     - 570
     - 10.9
     - 5.0
   * - ``krn_rel_xbar``
     - 8,763
     - 1,167.5
     - 8,649
     - 1,607.2, 2,267.4
     - 71.6, 33.1
     - 2,346.1, 2,438.8
     - 99.0, 47.4
     - 54
     - 17.0
     - 5.2
   * - ``krn_qm_xblock``
     - 10,837
     - 1,704.5
     - 10,591
     - 1,730.0, 2,150.0
     - 74.3, 37.3
     - 2,202.6, 2,377.3
     - 115.4, 51.7
     - 143
     - 23.7
     - 6.1
   * - ``krn_qm_pool``, 4 ``fakeregfile_128x64``
     - 12,358
     - 2,930.0
     - 12,303
     - 1,908.3, 2,225.2
     - 65.2, 7.7
     - 2,129.2, 2,343.3
     - 156.1, 62.8
     - 51
     - 12.8
     - 6.7
   * - ``krn_csr_peaks``
     - 15,284
     - 2,355.5
     - 14,985
     - 1,740.4, 2,173.4
     - 64.8, 29.3
     - 1,943.8, 2,241.2
     - 139.6, 60.7
     - 880
     - 27.2
     - 6.8
   * - ``krn_sched``, reduced build
     - 20,881
     - 3,046.7
     - 20,523
     - 1,124.8, 2,218.0
     - 55.2, 21.9
     - 1,654.3, 2,106.6
     - 154.8, 72.3
     - 1,957
     - 29.3
     - 8.7
   * - ``krn_cell_alloc``, 32 ``fakeregfile_128x64``
     - 20,799
     - 11,364.6
     - 21,821
     - 1,177.3, 2,225.7
     - 59.9, 23.4
     - 1,830.2, 2,213.7
     - 220.9, 85.4
     - 919
     - 25.4
     - 11.5
   * - ``krn_csr_counters``, 10 ``fakeregfile_32x46``
     - 27,207
     - 4,529.5
     - 27,215
     - 1,682.5, 2,291.6
     - 57.5, 25.2
     - 1,594.7, 2,105.3
     - 216.5, 86.1
     - 3,076
     - 27.2
     - 10.7
   * - ``krn_egress``, 9 register files
     - 43,505
     - 7,913.0
     - 42,810
     - 897.3, 2,062.3
     - 57.4, 26.2
     - 1,584.7, 2,078.5
     - 348.9, 136.8
     - 424
     - 100.8
     - 16.2

Layout of one RAM
~~~~~~~~~~~~~~~~~

A trial layout of one 2048 x 11 RAM alone under ``KRN_RAM_MACROS`` (four
``fakeregfile_128x64``, 370 cells after synthesis) stopped in clock-tree
synthesis at the buffer limit (RSZ-0060) after 215 hold buffers, with -34.5 ps
of hold on a macro ``wen_in``. Its ports may change 20 ps after the clock and
the register files need 50 ps of hold, while inside a unit the macro inputs
come from flops and close with the 20 ps hold margin (with the hold buffers of
the library in ``krn_pnr_cell_buffer_min``, see Layouts). The trial ran
through a wrapper that is not kept, so no make target repeats it.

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
``KRN_RAM_MACROS`` into ``<folder>/gate/synth``. ``SYNTH_HIERARCHICAL=1``
keeps every module of ``krn_tm``. You then run ``make gate BUILD=<folder>``.
It calls ``scripts/gate.sh``, which fails when the netlist or its cell report
is missing or of another build, and runs two checks on the netlist with the
macro models of ``dv/macros``:

1. The X check. Icarus Verilog runs ``dv/gate/tb_xcheck.v`` with the ASAP7
   cell models of the platform (the RVT files and ``empty.v``) unchanged, so
   every flop starts at X. Reset is held for 20 cycles and released, the
   inputs stay idle for 300 cycles, the ``ID`` register is read, and 200
   cycles follow. In every cycle after reset, ``rx_tready``, ``tx_tvalid``,
   ``tx_tlast``, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``,
   ``s_axil_arready``, ``s_axil_rvalid`` and ``irq`` must be 0 or 1, and the
   read must return the ``ID`` value of the interface specification with an
   OKAY response.
2. The traffic test. Verilator builds the top-level testbench around the
   netlist (``dv/gate/tb_gate.sv``) and runs ``cases`` on seed 1 with random
   initial values, followed by the pcap check. The test sends the frames of
   every traffic class and the PFC and PAUSE frames of the case file through
   both ports, and every frame passes every unit. ``GATE_TEST`` picks another
   test.

Verilator cannot read the sequential UDP tables of the ASAP7 models, so the
traffic test takes its flops from ``dv/gate/asap7_seq.v`` and the
combinational cells from the PDK's files with the UDP tables removed. Neither
check runs with delays. Before the build, ``scripts/gate_cells.py`` spreads
the instances of each cell type over 128 copies of its model, because
Verilator 5.052 walks every instance of a module for each of its instances
while it decides what to inline. On this netlist (up to about 100,000
instances of one type) that pass alone would take most of an hour. With the
copies, Verilator writes its C++ in about 12 minutes and the compile takes 4
minutes more.

The transmit stage holds ``tx_tlast`` and the start-of-frame bit of
``tx_tuser`` low while ``tx_tvalid`` is low, because it drives them from a
FIFO store without reset and the X check would otherwise see them unknown.

The netlist below was taken before the ingress share and every later change
of the RTL, among them the delayed PFC map, the head choice by the queue, the
registered charge, the reserve and class changes, the urgent discards, the
lent bank pairs, ``SHARED_FREE``, the replication queue change, the pop hold,
the group clamp of ``PRIO_GROUP``, the control-frame keep check and the
current ``ID`` value, so its ``ID`` read returned 0x4B524E01. ``make gate`` ran both checks on it alone on the machine. The
reduced-build RTL runs are from before the receive-side queue charge.

.. list-table::
   :header-rows: 1

   * - Result
     - Figure
     - Make target
   * - Netlist of ``krn_tm``, reduced build, register-file macros, hierarchy kept
     - 627,404 cells (174 macro instances, 77 cell types), 16 minutes, 1.30 GB
     - ``make gate-synth SYNTH_HIERARCHICAL=1``
   * - Flattened netlist, taken before the single write merge and the
       first-beat group map
     - 584,009 cells
     - ``make gate-synth``
   * - X check, Icarus Verilog from X
     - pass, every control output known in all 507 cycles after reset, ``ID``
       read back (288 s with the compile)
     - ``make gate``
   * - ``cases`` on the netlist, Verilator, seed 1
     - pass, 18 frames matched, every check of the testbench passed, 0 pcap
       problems, built in 988 s at 11.9 GB, run in 10 s (about 310 cycles a
       second)
     - ``make gate``
   * - ``cases`` and ``smoke`` on the RTL of the reduced build
     - pass, 18 and 20 frames matched, 0 pcap problems
     - ``make top-reduced-cases``, ``make top-reduced-smoke``

Not run
-------

The figures above do not cover these.

* One model stands for every instance of a part or of a per-port unit, the
  first (port 0 or bank 0). The other instances differ only in their port or
  bank number, and their own netlists were not timed.
* ``make synth`` checks the slow corner and setup only.
* The layouts marked not run or earlier checks under Layouts, the
  small-build layout of ``krn_sched``, and any layout of ``krn_tm``.
