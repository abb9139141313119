Jungfrau-SD implementation
==========================

The block is synthesized whole at the ASAP7 slow corner and timed at
360 MHz (2,778 ps) from ``syn/jsd_top.sdc``. The same SDC constrains every
unit when it is synthesized or laid out alone, with its port delays on the
unit's own ports. The tools behind each step are named in ``tools/README.rst``.

Synthesis
---------

``make synth`` reads the file list of the build (``VARIANT=mm`` by default),
keeps every macro as a black box timed by its Liberty view, and writes the
netlist and reports to ``build/synth/<variant>/jsd_top``. The units are kept
apart in this run only so that the cell report can count them. Registers keep
the polarity of the RTL, which the equivalence check needs.

``make synth-units`` synthesizes each unit alone, or only those named by
``UNIT``, into ``build/synth/<variant>/units``. We use it for the per-unit
slack and for the netlists that layout takes.

Each run leaves ``summary.rpt`` beside the reports, with cells, registers,
macros, the worst setup slack and the worst paths with their logic depth
(cells between the launching register and the endpoint). The full run also
gives the worst endpoint under each unit instance. Both targets fail when a
setup slack is negative, after writing the reports.

The slack is that of the static timing report, with ideal clocks and wires
estimated by fan-out, before any repair. The summary also gives the synthesis
tool's own estimate after layout, which adds a clock tree and buffers at the
ports and sizes for them. That estimate is the more optimistic of the two, and
we do not sign off on it.

Layout
------

The build is past 40,000 cells, so layout runs unit by unit from one config
(``syn/layout/config.mk``) and the top's SDC. ``make pnr`` synthesizes each
unit alone, or those named by ``UNIT``, unless its netlist is newer than the
RTL, the SDC and the synthesis script, and hands the netlist to the stock
OpenROAD-flow-scripts as ``SYNTH_NETLIST_FILES``. ``FLOW_HOME`` must name the
flow's folder. The config reads only the macros that the netlist instantiates,
places them by a script of its own (below), and times the design at the WC
and BC corners. A hook at the end of the flow
(``syn/layout/report_corners.tcl``) writes the setup and hold slack of each
corner and counts signal nets that have no wire. ``syn/layout/check_layout.py``
then fails the unit on any router violation, unrouted net, negative slack, or
a final clock tree that skews more than 50 ps (see the port delays below). It
reads the skew from the clock skew section of the flow's final report, less
the clock uncertainty that the report adds. A missing report, a missing
section or a line it cannot parse fails the unit as well. ``make pnr-layout``
runs the layouts and these checks without the sign-off steps that follow.

Every ASAP7 macro has its signal pins on M4 along one long side, on every
second track. The automatic placer set the register files of ``jsd_dma`` and
``jsd_rob`` side by side with channels of 2 to 5 um and against the core
edge, and the router failed there. ``syn/layout/place_macros.tcl`` now places
the macros of every unit before the automatic placer runs, which then finds
none left to place:

- The macros are taken in order of instance name, so that the tiles of one
  RAM stay together, and stacked into columns with the halo (2 um) between
  them. A column ends at least 10 um from the core edge.
- Every macro is placed R0, with its pins facing left. The core width less
  the 10 um margin is shared equally among the columns, and each column sits
  at the right end of its share, centred in height. Each pin side thus
  faces a channel of cells as wide as the share less the column, and never
  the pins of another macro.
- Rows stop 6 um to the left and right of each macro
  (``MACRO_ROWS_HALO_X``), so the router fans the pins out over a strip
  free of cells and rails.
- Each macro is snapped so that its pins lie on M4 tracks and no M3 or M5
  track crosses a pin. Both track patterns repeat every 144 nm, so every
  pin's left edge lies 120 nm past a multiple of 144 nm.

We came to this arrangement in several runs of ``jsd_dma`` and ``jsd_rob``,
each stopped or failed in detailed routing. Their violations lay almost all
on M4 at the pins of some columns and not others. Every column that failed
had an M3 or an M5 track through its pins, though some such columns routed
clean. The faults were the M4 pads of vias that the router set on or beside
the pins, which broke spacing to the macro's own M4 shapes (its pins, power
pins and obstruction).

- Columns paired back to back, the right column mirrored (MY) with its pins
  facing right, each macro placed by the placer's own snapping. ``jsd_dma``
  had 280 violations after five passes, when we stopped it, nearly all
  along the pins of its MY column, which an M5 track crossed.
- The same with the pins kept clear of M5 tracks only. ``jsd_dma`` routed
  clean, and ``jsd_rob`` still had about 560 violations along its MY column
  after five passes, when we stopped it.
- Every column R0, at first centred in its share of the core and then at
  its right end, with pins clear of M5 tracks only. ``jsd_dma`` failed along
  the columns whose pins an M3 track crossed (down to 6 violations in one
  run, which extraction then refused as a short).
- M4 or M5 closed over the strip inside each macro between its pins and its
  power pins, to keep vias off it. This made ``jsd_dma`` worse (515 and
  708 violations), and was dropped.

The script stops with an error where a macro is taller than the core allows
or the columns leave less than 10 um to the core edge.

After the layout checks ``make pnr`` runs two sign-off steps, and fails if
any unit or step fails:

- ``make pnr-equiv`` proves each unit's synthesized netlist and its routed
  netlist (the flow's final netlist) equal to the unit's RTL, with the
  macros compared at their pins. ``NETLIST=synth`` or ``NETLIST=routed``
  proves one of the two. Only a finished
  proof counts. A difference, an undecided proof or the wall-clock budget of
  3,600 s fails the unit.
- ``make pnr-netlist`` synthesizes the top of the build given by
  ``VARIANT`` with one engine and runs the ``back_to_back`` scenario on its
  netlist in the simulator, with the ASAP7 cell models and no timing,
  against the model as in RTL simulation. The mm build runs it as
  ``top_one_engine`` does, and the stream build as ``stream_back_to_back``
  does, in its own testbench top. The step then starts the netlist from x,
  with every input but the clock, the reset, the APB select and enable and
  the input valids left at x, holds reset for 8 cycles and checks that every control output is known and,
  but for PSLVERR, low in the last reset cycle, and stays known for 32
  cycles after it. The control outputs are ``o_apb_pready``,
  ``o_apb_pslverr``, ``o_irq`` and both trace valids, with the five AXI
  valids and readies that the block drives in the mm build, or
  ``o_s_axis_tready`` and ``o_m_axis_tvalid`` in the stream build. We use
  one engine because the 12-engine top is about 2.7 million cells, and the
  engine netlist is proved equal to its RTL by ``pnr-equiv``. The netlist
  keeps ``jsd_eng`` as a module with its own ports, so that the mm
  testbench's engine monitors bind to it.

Note that each macro has a single Liberty view, which the config reads for
both corners, so the macros are timed the same at WC and BC.

The port delays of the SDC count from the clock at one register of the unit
(``-reference_pin``), not from the clock pin. In the chip every input is
driven by a register of another unit on the same balanced tree, and every
output is captured by one, so the far register sees the clock about as late
as the unit's own registers do. Timing the ports from the pin with an ideal
clock instead made every input look hundreds of picoseconds early at the
macros of ``jsd_hbuf``. The values are:

.. list-table::
   :header-rows: 1

   * - Delay
     - Value
     - Reason
   * - Input, max
     - 40 % of the period
     - Logic and wire in the driving unit
   * - Input, min
     - 30 ps
     - Clock-to-output of an ASAP7 flop at the fast corner, no wire
   * - Output, max
     - 40 % of the period
     - Logic and wire in the receiving unit
   * - Output, min
     - 0 ps
     - Hold of the receiving flop, covered by the 10 ps hold uncertainty

The reference is the first register clock pin by name. It stands for the
whole tree only while the tree's skew is small, so a unit whose final tree
skews more than 50 ps (``LAYOUT_MAX_SKEW`` in the ``Makefile``) fails. The
tree is built to 40 ps (``LAYOUT_CTS_SKEW``), because routing adds to it.
Without the bound the tree of
``jsd_hbuf`` reached its macros between 213 and 518 ps. Synthesis reads the
same SDC with an ideal clock, where the reference pin changes nothing.

Results
-------

The figures come from runs on the RTL as it stood in the tree during each
run. The unit figures were taken by each unit's last ``make synth-units``
run on its final RTL. Where the unit run's cell count was not kept, the
count of the full run is given and marked.

Each unit alone (``make synth-units``, slow corner, 2,778 ps). Cell counts
marked "full run" are those of the unit's instance in the ``make synth`` run
below, because the unit run's count was not kept.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Macros
     - Worst slack (ps)
   * - ``jsd_csr``
     - 10,159 (full run)
     - 1,755
     - 1
     - +108.4
   * - ``jsd_dma``
     - 32,198
     - 7,505
     - 10
     - +195.6
   * - ``jsd_hbuf``
     - 15,055 (full run)
     - 2,244
     - 18
     - +462.8
   * - ``jsd_qrd``
     - 488,853
     - 112,847
     - 145
     - +78.5
   * - ``jsd_qhy``
     - 78,664 (full run)
     - 19,424
     - 8
     - +155.3
   * - ``jsd_disp``
     - 29,007 (full run)
     - 8,578
     - 0
     - +87.8
   * - ``jsd_eng`` (one of 12)
     - 170,883
     - 29,225
     - 21
     - -70.1
   * - ``jsd_rob``
     - 73,630 (full run)
     - 14,281
     - 12
     - +131.9
   * - ``jsd_sif`` (stream build)
     - 17,847
     - 4,663
     - 8
     - +143.0

``jsd_dma``, ``jsd_qrd``, ``jsd_disp`` and ``jsd_sif`` were not changed in
the last round and keep their earlier figures. Every unit but the engine
meets the clock alone. The engine's remaining misses are the slice compares
in S1 into the candidate radius gates of ``jsd_llr`` (-70.1 ps), the S4
compare into the enumerator's level state (-41.9 ps) and the result
buffer's beat counter (-5.8 ps). Eleven engine runs of nearly the same
logic ranged from -51.3 to -177.5 ps, because the synthesis fills the slack
of its own layout estimate with ripple-carry chains that its timing report
then rates slower (see the engine notes, section Synthesis). The ``jsd_rob``
multiply alone measured +293.9, +135.1 and +131.9 ps in three runs.

The whole mm build (``make synth``, run on the merged RTL of this round)
has 2,763,579 cells, 517,092 registers and 446 macros, with a worst slack of
-281.2 ps in ``g_engine[3]`` from ``u_pen.s2_rank_i_r`` to
``u_pen.s3_step_r`` (44 cells deep). The run did not relax its clock.
Per instance:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Registers
     - Macros
     - Worst slack (ps)
   * - ``u_csr``
     - 10,159
     - 1,755
     - 1
     - +529.8
   * - ``u_dma``
     - 32,384
     - 7,512
     - 10
     - +223.1
   * - ``u_hbuf``
     - 15,055
     - 2,244
     - 18
     - +370.7
   * - ``u_qrd``
     - 490,873
     - 112,863
     - 145
     - +105.5
   * - ``u_qhy``
     - 78,664
     - 19,424
     - 8
     - +239.2
   * - ``u_disp``
     - 29,294
     - 8,453
     - 0
     - +370.5
   * - ``g_engine[*].u_eng`` (12)
     - 2,031,774
     - 350,508
     - 252
     - -97.2 to -281.2
   * - ``u_rob``
     - 73,630
     - 14,281
     - 12
     - +9.9
   * - top level
     - 1,746
     - 52
     - 0
     - +166.9

Every instance but the engines meets the clock in the full run. The reset
input now reaches each unit and engine through a registered copy in
``jsd_top``, which removed the reset paths that failed before, and the ring's
region sizes, the Q^H products and the 1/sigma^2 multiply were split over
more stages. ``u_rob`` keeps only 9.9 ps.

The engines miss by 97 to 281 ps here, against 70 ps alone. Eight of the
twelve fail on the quadrature rank of the pair above, which the enumerator
forms in S3 from the registered in-phase rank before the zig-zag step
(``u_pen.s2_rank_i_r`` to ``u_pen.s3_step_r``, 43 to 51 cells deep). Alone
that path was not among the worst. The others fail on the slice estimate
into the candidate gates of ``jsd_llr``, on the child u sums into
``u_calc`` and on the cost into the clip level of ``jsd_llr``. The previous
full run gave -408.6 ps with 2,746,243 cells.

Layout results
--------------

Each unit was laid out alone with ``make pnr-layout UNIT=<unit> JOBS=3``,
the layout step of ``make pnr`` (``VARIANT=stream`` for ``jsd_sif``), with 3
cores each and at most two units at a time. Every layout in the table was
made on the RTL of this round and the synthesis script that reads the
ASAP7 LEF, with the config and macro placement described above. Cells are
counted after layout without fillers and taps, and macros are counted among
them. Slacks are in ps, setup and hold at each corner, and the skew is that
of the final clock tree without the clock uncertainty.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (macros)
     - Die (um²)
     - Nets routed
     - Router violations
     - WC setup / hold
     - BC setup / hold
     - Skew (ps)
     - Time (s)
     - Result
   * - ``jsd_csr``
     - 10,278 (1)
     - 21,623
     - 10,887 of 10,887
     - 0
     - 285.8 / 45.3
     - 396.8 / 23.8
     - 20.8
     - 232
     - passed
   * - ``jsd_dma``
     - 35,694 (10)
     - 39,728
     - 37,010 of 37,010
     - 0
     - 245.4 / 32.8
     - 369.3 / 7.9
     - 34.8
     - 329
     - passed
   * - ``jsd_hbuf``
     - 26,916 (18)
     - 117,174
     - 34,964 of 34,964
     - 0
     - 698.0 / 46.1
     - 1,174.6 / 5.9
     - 37.4
     - 231
     - passed
   * - ``jsd_qhy``
     - 86,416 (8)
     - 66,145
     - 95,849 of 95,849
     - 0
     - 620.6 / 23.6
     - 1,152.7 / 3.7
     - 35.5
     - 587
     - passed
   * - ``jsd_rob``
     - 87,926 (12)
     - 69,877
     - 99,306 of 99,306
     - 0
     - 710.5 / 14.9
     - 1,174.1 / 1.8
     - 26.9
     - 517
     - passed
   * - ``jsd_sif`` (stream)
     - 20,634 (6)
     - 27,396
     - 21,446 of 21,446
     - 0
     - 279.0 / 35.5
     - 388.2 / 14.1
     - 49.0
     - 91
     - passed

Every layout made with the final macro placement routed with no violation,
on every unit. ``jsd_dma`` and ``jsd_rob``, which failed in the
channels between their register files before, now have three columns each,
with 38 to 40 um (``jsd_dma``) and 60 um (``jsd_rob``) of cells in front of
each column of pins.

The times are wall-clock on a shared machine with 8 cores, whose load
average stayed between about 30 and 40 during these runs, so they compare
poorly between units.

``jsd_hbuf`` missed hold by 306.8 ps (WC) and 137.5 ps (BC) in an earlier
round, before the port delays took the reference register and the tree got
its skew bound. Its tree then reached the macros 213 to 518 ps after the
clock pin, while most registers were clocked at about 500 ps.

``jsd_sif`` passed with a tree skew of 49.0 ps, 1 ps inside the bound, which
the clock tree step does not hold with any margin. The same stream netlist
laid out with the tree built to 40 ps (``CTS_ARGS="-max_skew 40"`` given on
the command line) came out at 27.8 ps and passed as well. A run on the
stream RTL before its 64-entry y queue failed the skew check with 51.0 ps
and nothing else, the only layout of this round that the check failed.

``jsd_eng`` and ``jsd_disp`` have no layout on the final RTL of this round,
because their changes of this round had not landed in time. On the RTL before those
changes, with the same config and script, both passed with
``make pnr-layout UNIT=<unit> JOBS=3``. These figures are not results of the
final RTL:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (macros)
     - Die (um²)
     - Nets routed
     - Router violations
     - WC setup / hold
     - BC setup / hold
     - Skew (ps)
     - Time (s)
   * - ``jsd_disp``
     - 34,813 (0)
     - 12,053
     - 37,102 of 37,102
     - 0
     - 106.0 / 25.8
     - 312.8 / 16.1
     - 23.5
     - 228
   * - ``jsd_eng`` (one of 12)
     - 186,868 (21)
     - 116,786
     - 195,025 of 195,025
     - 0
     - 295.4 / 37.9
     - 396.0 / 12.2
     - 36.8
     - 585

``jsd_qrd`` is laid out by part, in its own subsection.

Equivalence and netlist test results
------------------------------------

Each unit's synthesized and routed netlists were proved against its RTL by
``make pnr-equiv UNIT=<unit>`` (``VARIANT=stream`` for ``jsd_sif``, and
``NETLIST=synth`` or ``NETLIST=routed`` where one of them was run alone), on
the same netlists as the layout table above. The checker
ran with one thread (``EQUIV_THREADS=1``), and times are wall-clock under
a load average of 20 to 40. Every proof in the table treats the x of a
default branch in the RTL as a don't-care, and pairs registers by their
function (``mode: replace``), so the RTL may start in any state.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesized netlist
     - Routed netlist
   * - ``jsd_csr``
     - proved, 22 s
     - proved, 27 s
   * - ``jsd_dma``
     - proved, 91 s
     - proved, 133 s
   * - ``jsd_hbuf``
     - proved, 29 s
     - proved, 25 s
   * - ``jsd_qhy``
     - proved, 315 s
     - proved, 162 s
   * - ``jsd_rob``
     - proved, 146 s
     - proved, 298 s
   * - ``jsd_sif`` (stream)
     - proved, 22 s
     - proved, 23 s

``jsd_eng`` and ``jsd_disp`` have no proof on the final RTL of this round
(see the layout results). On the RTL before their changes, both netlists
of ``jsd_disp`` proved (69 s synthesized, 32 s routed), and both of
``jsd_eng`` proved with two threads (438 s and 450 s, run side by side),
with no x in its RTL to relax. ``jsd_qrd`` is proved by part, in its own
subsection.

``make pnr-netlist JOBS=3`` (mm) passed with the synthesis script that reads
the LEF, on the RTL before this round's engine and dispatcher changes: the
one-engine top (855,128 cells, 194,439 registers, synthesized in 130 s) ran
``back_to_back`` in 24 s and the reset check in 9 s.
``make pnr-netlist VARIANT=stream`` passed on the stream top with the
64-entry y queue: the one-engine top (834,915 cells, 191,060 registers,
synthesized in 282 s with 3 threads) ran ``back_to_back`` in 22 s, with the
same 1,002 cycles, 34 vectors and worst latencies as the RTL, and the reset
check in 6 s, with all 7 control outputs known.

Not run
-------

- Layout of ``jsd_qrd`` (488,853 cells, 145 macros) to the end. Its run
  with the final SDC and config was stopped in detailed routing, for lack of
  time, while it still had 1,626 violations. After
  global routing it had 566,912 cells on a die of 423,632 um², and the
  flow's own worst setup and hold slacks were -462.3 ps and +4.9 ps. Its
  clock tree came out with 93.1 ps of skew, over the 50 ps bound, which the
  layout tool let pass. An earlier run was stopped in global placement so
  that the smaller units could use its share of the machine.
- Layout and equivalence of ``jsd_eng`` and ``jsd_disp`` on the final RTL
  of this round.
- Hold timing in synthesis, which the synthesis tool does not check. Hold is
  only timed in layout.
- ``make synth VARIANT=stream``.
