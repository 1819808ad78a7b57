Timing
======

Every unit is synthesized on its own with the synthesis step of
OpenROAD-flow-scripts for ASAP7 and then timed at the slow corner (SS, 0.63 V,
100 C) by OpenSTA against the one core clock of 3.125 ns (320 MHz). The target
is the clock of the requirements, and no path may fail it.

Running it
----------

You run ``make synth BUILD=<folder> JOBS=2``. It calls ``scripts/synth.sh``,
which takes each unit through these steps and writes its files under
``<folder>/synth/<unit>``:

1. The flow's canonicalize step elaborates the whole of ``krn_tm`` with slang.
   ``syn/ram_blackbox.tcl`` then keeps the first instance of the unit as the
   top, because the struct ports of a unit are type parameters that only
   ``krn_tm`` sets.
2. The flow's Yosys step maps the unit to ASAP7 cells (``1_2_yosys.v``,
   ``synth_stat.txt``).
3. ``syn/ram_macro_lib.py`` writes a Liberty model of every RAM black box.
4. ``sta`` reads the netlist, the cells of the slow corner, the RAM models and
   ``syn/constraint.sdc`` and writes ``timing.rpt`` (worst path of each
   group), ``timing.end.rpt`` and ``timing.wns.rpt``.
5. ``syn/summary.py`` turns the reports into one row of ``summary.tsv``.

``UNITS="krn_qm krn_sched"`` limits the run to some units.
``KRN_BUILD=small`` takes the small build. ``STA_ONLY=1`` times the netlists
of the last run again without synthesizing them. The target fails if a tool is
missing, a step fails or a report cannot be parsed.

Constraints
-----------

The clock is ideal, with no latency or uncertainty. Every data input has an
input delay of 30% of the period and every output an output delay of 30%,
because the other side of a unit port is a register or some logic in another
unit. The reset input is not timed, because the reset tree is not buffered
before placement. The netlist is timed before placement, so there are no wire
parasitics and no buffering of high-fanout nets. A path with a large fanout
will be faster after repair, and any long wire will be slower.

RAM black boxes
---------------

Memories over 4,096 bits are refused by the flow, and no ASAP7 macro of the
platform has the sizes or the read and write ports of ``krn_ram_1r1w``. Every
``krn_ram_1r1w`` instance over 4,096 bits is therefore replaced by a black box
named ``krn_ram_macro_<depth>x<width>``. Smaller instances are built from flops
as the RTL describes them. The black box has the pins of the wrapper and one
clock, with these assumed figures.

.. list-table::
   :header-rows: 1

   * - Arc
     - Value
   * - Clock to read data
     - 400 ps
   * - Setup of enables, addresses and write data
     - 100 ps
   * - Hold
     - 20 ps
   * - Read data transition
     - 40 ps

No memory compiler exists for ASAP7. The platform's own fake RAM models give
218 ps and 50 ps for every size at a typical point, so the figures above are
about twice that, to allow for the slow corner and for banks of up to 4096 x
512 bits. A path into a black box ends at its pins with the setup above, and a
path out of it starts at its clock. Both figures must be replaced by those of
the real macro before sign-off.

Results
-------

The figures below were measured by ``make synth BUILD=build/synth JOBS=2``
with the units named in ``UNITS``, run two at a time on a shared machine. Cells
and area are those of Yosys (``synth_stat.txt``) and exclude the RAM black
boxes. The worst slack is that of all path groups, and the register column
gives the worst path between two registers alone. Levels count the cells
between the launching and the capturing element, buffers included. Run time is
the wall-clock time of the two flow steps, which varied by a factor of five
with the load of the machine.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Cells
     - Area (um2)
     - RAM black boxes
     - Worst slack (ps)
     - Levels
     - Register slack (ps)
     - Register levels
     - Run time (min)
   * - ``krn_ingress``
     - large
     - 66,162
     - 9,318.5
     - 1 (32 x 513)
     - 857.3
     - 9
     - 2,014.7
     - 21
     - 19.2
   * - ``krn_cell_alloc``
     - large
     - 77,925
     - 9,355.1
     - 64 (2048 x 11)
     - 770.9
     - 30
     - 1,569.5
     - 30
     - 22.2
   * - ``krn_mc_repl``
     - large
     - 9,317
     - 1,281.8
     - 0
     - 1,653.5
     - 9
     - 2,492.5
     - 11
     - 8.4
   * - ``krn_sched``
     - large
     - 6,831
     - 850.7
     - 0
     - 387.3
     - 20
     - 1,982.3
     - 21
     - 2.5
   * - ``krn_pfc_ctrl``
     - large
     - 3,431
     - 516.6
     - 0
     - 1,175.6
     - 2
     - 2,499.0
     - 10
     - 7.8

Every unit that was timed meets 3.125 ns at the slow corner before placement,
so no path fails and no timing exception is set. These figures were taken with
an earlier form of ``syn/constraint.sdc`` that also gave ``rst_n`` an input
delay. Reset paths fall in their own path group, so the worst data paths above
do not depend on it, but the units have not been timed again with the present
file. The worst paths are these.

.. list-table::
   :header-rows: 1

   * - Unit
     - Path
     - Start
     - End
     - Logic
   * - ``krn_sched``
     - input to output
     - ``window_free``
     - ``pop_valid``
     - The ``room`` compare with ``in_flight``, eligibility, the strict and DWRR picks and ``ret_pending[pick]`` in one cycle.
   * - ``krn_cell_alloc``
     - register to output
     - ``offset``
     - ``alloc_rsp.addr``
     - The bank sum with the rotating offset, the ``list_count`` and ``bank_free`` compares, ``pick`` and the head select.
   * - ``krn_ingress``
     - input to output
     - ``alloc_rsp.grant``
     - ``alloc_req``
     - The writer's ``granted`` and ``consume`` terms reach the next request in the same cycle.
   * - ``krn_pfc_ctrl``
     - input to output
     - ``port_cfg``
     - ``pfc_frame``
     - Two cells from a configuration field to the frame output.
   * - ``krn_mc_repl``
     - register to output
     - ``pending``
     - ``enq``
     - The pick of the lowest pending destination and the ``cur_mark`` select.

Not run
-------

These parts were not run, and the figures above do not cover them.

* ``krn_csr`` has no result. Its large build was stopped after about 20
  minutes, still in the coarse passes of Yosys, and its small build after 42
  minutes with ABC still mapping.
* ``krn_tm`` was not synthesized as a whole. One port of the ingress alone has
  66,000 cells, so the whole large build is far past what the flow takes in one
  run here.
* ``krn_admission`` (large build) and ``krn_qm`` (small build) were still in
  Yosys when the run was stopped, and ``krn_cell_buffer``, ``krn_egress`` and
  ``krn_read_engine`` were never started. None of them has a result, and the
  large build of the last four was not tried.
* Only the first instance of a unit that has one instance per port (port 0)
  is timed. The other instances differ only in their port number.
* Only the slow corner and setup were checked. Hold, the fast corner,
  placement, clock tree, wire parasitics and the flow's own floorplan timing
  report were not run, because the black boxes have no LEF view.
* A path that crosses from one unit into another is timed only as far as the
  30% port budget of each side. A combinational path through a unit (an input
  that reaches an output in the same cycle) will add to the path of the unit
  on each side when they are joined.
