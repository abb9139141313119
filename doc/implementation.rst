Jungfrau-SD implementation
==========================

The block is synthesized whole at the ASAP7 slow corner and timed at
360 MHz (2,778 ps) from ``syn/jsd_top.sdc``. The same SDC constrains every
unit when it is synthesized or laid out alone, with its port delays on the
unit's own ports. The tools behind each step are named in the tools notes
("Tools", section Steps, in ``tools/``).

Synthesis
---------

``make synth`` synthesizes the whole of each shipped build, the mm build
first and then the stream build, or only the build named by ``VARIANT``.
Each run reads the file list of its build, keeps every macro as a black box
timed by its Liberty view, and writes the netlist and reports to
``build/synth/<variant>/jsd_top``. The units are kept apart in this run only
so that the cell report can count them. Registers keep the polarity of the
RTL, which the equivalence check needs. A build that fails does not stop the
next one. Each build leaves its outcome in one line (``result`` beside its
reports), and the run of both prints the two lines at its end. Until both
builds became the default, ``make synth`` took the mm build only, so the runs
of ``make synth`` named below are runs of the mm build.

``make synth-units`` synthesizes each unit alone, or only those named by
``UNIT``, into ``build/synth/<variant>/units``. We use it for the per-unit
slack and for the netlists that layout takes.

Each run leaves ``summary.rpt`` beside the reports, with cells, registers,
macros, the worst setup slack and the worst paths with their logic depth
(cells between the launching register and the endpoint). The full run also
gives the worst endpoint under each unit instance. Both targets fail when a
setup slack is negative or missing, after writing the reports.

Synthesis reads the platform's technology LEF, its RVT cell LEF, the LEF of
every macro and the wire RC figures that layout uses. The synthesis builds the
netlist against its own estimate of the layout (wire loads from a rough
placement, a clock tree, buffers at the ports and on wide nets), and these
files set the wires of that estimate. Runs made before the LEF was read took
a default wire, so their netlists and slacks do not compare with later runs.

The slack of the summary, which both targets check, is that of the static
timing report. It takes the clock as ideal, times the netlist before any
repair, and gives each net a wire that grows with its fan-out and with the
area of the whole netlist. The LEF does not change it. The summary also gives
the slack of the synthesis estimate, which is close to zero in most runs,
because the synthesis spends time to spare on area. Neither is the layout's
figure, and section "Synthesis and layout timing" compares the three.

The synthesis builds the paths between registers for a clock 10% faster
than the SDC's (``SYNTH_DERATE`` in the tools' make include, 0.10). Its
estimate leaves little slack on any path, and the report of the full build
gives every net more wire than the estimate does, so without that margin
the full mm build missed by 175.4 ps in the report and the stream build by
151.3 ps, both on paths that met in the estimate. The derate changes only
what the netlist is built for. The report, the slack that ``make synth``
and ``make synth-units`` check and every layout still time at the 2,778 ps
of the SDC, with the same uncertainty and port delays.

Layout
------

The build is past 40,000 cells, so layout runs unit by unit from one config
(``syn/layout/config.mk``) and the top's SDC. ``make pnr`` takes the mm build
and then the stream build, or only the build named by ``VARIANT``. In each
build it synthesizes each unit alone (the QR by part, see "Sorted QR layout by
part"), or those named by ``UNIT``, unless its netlist is newer than the RTL,
the SDC, the synthesis script and settings and the ``Makefile``, and hands the
netlist to the stock OpenROAD-flow-scripts as ``SYNTH_NETLIST_FILES``.
``FLOW_HOME`` must name the flow's folder. Each unit takes the parameters that
``jsd_top`` gives it in the build. The twelve engines differ only by
``ENGINE_ID``, which sets the engine number that each one compares on the load
bus, so the engine is laid out and proved once, with its default of 0. Earlier
layouts of the units are removed before the run starts, so that no later step
can take one of them for a layout of this run. The config reads only the
macros that the netlist instantiates, places them by a script of its own
(below), and times the design at the WC and BC corners.

A hook at the end of the flow (``syn/layout/report_corners.tcl``) writes the
setup and hold slack of each corner, the cells and the die, the signal nets
that have no wire, and the period of every clock. It runs the timer's own
checks for inputs without a delay, outputs without a delay and unconstrained
endpoints, each into a report of its own, and counts both the ports or pins
that each report names and all its lines. It also writes the constraints as
the layout holds them and the list of its ports. ``syn/layout/check_layout.py``
then fails the unit on:

- any router violation or unrouted net
- negative setup or hold slack at WC or BC, or a worst slack of a period or
  more, which means that no path was timed
- a clock that the SDC does not create, a clock of the SDC that the layout
  lacks, or a clock timed at a period other than the SDC's (2,778 ps for
  ``i_clk``)
- any finding of the three checks, and any port that lacks a min or a max
  delay, rise or fall, on a clock of the SDC in the constraints that the
  layout holds
- a final clock tree that skews more than 50 ps (see the port delays below)

It reads the skew from the clock skew section of the flow's final report,
less the clock uncertainty that the report adds. A missing report, a missing
section, a line given twice or a line it cannot parse fails the unit as well.
The port delays are read twice, from the checks and from the constraints,
because not every version of the timer's check finds a port that has only one
of its two delays (see "Tools", section Notes, in ``tools/``). A unit whose
synthesis fails is counted as failed, and the run goes on with the next.
``make pnr-layout`` runs the layouts and these checks without the sign-off
steps that follow.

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
  proves one of the two. Only a finished proof counts. A difference, an
  undecided proof or the wall-clock budget of 3,600 s fails the unit.
- ``make pnr-netlist`` synthesizes the top of the build given by
  ``VARIANT`` with one engine and runs the ``back_to_back`` scenario on its
  netlist in the simulator, with the ASAP7 cell models and no timing,
  against the model as in RTL simulation. The mm build runs it as
  ``top_one_engine`` does, and the stream build as ``stream_back_to_back``
  does, in its own testbench top. The step then starts the netlist from x,
  with every input but the clock, the reset, the APB select and enable and
  the input valids left at x, holds reset for 8 cycles and checks that
  every control output is known and, but for PSLVERR, low in the last
  reset cycle, and stays known for 32 cycles after it. The control outputs
  are ``o_apb_pready``, ``o_apb_pslverr``, ``o_irq`` and both trace
  valids, with the five AXI valids and readies that the block drives in
  the mm build, or ``o_s_axis_tready`` and ``o_m_axis_tvalid`` in the
  stream build. We use one engine because the 12-engine top is about 2.7
  million cells, and the engine netlist is proved equal to its RTL by
  ``pnr-equiv``. The netlist keeps ``jsd_eng`` as a module with its own
  ports, so that the mm testbench's engine monitors bind to it. Where the
  netlist cannot be synthesized, both runs count as failed.

Each build's run ends with a summary of every unit, QR part and step, one line
each, which is also kept in ``build/pnr/<variant>/summary.txt``. The run of
both builds prints the two summaries again at its end. A unit of ``UNIT`` that
a build lacks (``jsd_dma`` or ``jsd_sif``) fails a run of that build alone,
and is left out of that build in a run of both. Until both builds became the
default, ``make pnr`` took the mm build only, so the runs of ``make pnr``
named below without ``VARIANT`` are runs of the mm build.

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
tree is built to 40 ps (``LAYOUT_CTS_SKEW``), because routing adds to it,
and the engine's to 30 ps (``LAYOUT_CTS_SKEW_UNITS``), whose tree came out
at 55.0 ps when built to 40 ps with the look-ahead in it.
Without the bound the tree of
``jsd_hbuf`` reached its macros between 213 and 518 ps. Synthesis reads the
same SDC with an ideal clock, where the reference pin changes nothing.

Full builds
-----------

Plain ``make synth`` on the current RTL, from a clean checkout on eight
cores, meets the clock in both builds, with no path missing. The mm build
took 8.5 minutes and the stream build 10 minutes, one after the other,
while ``make pnr`` ran on the same machine.

.. list-table::
   :header-rows: 1

   * - Figure
     - mm build
     - stream build
   * - Cells
     - 2,901,533
     - 2,887,910
   * - Registers
     - 557,510
     - 554,123
   * - Worst setup slack at 2,778 ps
     - +92.8 ps
     - +68.7 ps
   * - Slack by the synthesis estimate (built for the derated clock)
     - -14.8 ps
     - -15.3 ps
   * - Worst path
     - ``g_engine[7]``, S2 probe state into the enumerator's S3 steps
       (``u_pen.s2_level_probe_r`` to ``u_pen.s3_step_r``)
     - ``g_engine[0]``, S4 cost into the clip level of ``jsd_llr``
       (``u_calc.s4_cost_r`` to ``u_llr.s5_clip_level_r``)

The worst slack under each instance, in ps:

.. list-table::
   :header-rows: 1

   * - Instance
     - mm build
     - stream build
   * - ``g_engine[*].u_eng`` (12)
     - +92.8 to +252.0
     - +68.7 to +201.2
   * - ``u_qrd``
     - +149.4
     - +110.1
   * - ``u_dma`` or ``u_sif``
     - +125.1
     - +561.3
   * - ``u_qhy``
     - +289.4
     - +151.2
   * - ``u_rob``
     - +248.3
     - +238.4
   * - ``u_csr``
     - +560.2
     - +540.5
   * - ``u_hbuf``
     - +625.3
     - +614.0
   * - ``u_disp``
     - +691.1
     - +760.7
   * - top level
     - +264.2
     - +297.7

The worst paths of the engines are the enumerator's S3 steps from the
probe state, the clip level of ``jsd_llr``, the estimate product of the
slice and, in the mm build, the residuals and the pair above. These
builds differ from the runs of the section Release 1.1 and later in five
changes, each described in its unit document: the carry-save norm sums of
the QR ("Sorted QR (jsd_qrd)", section Norm sums), the registered job heads of the mm
mover and the admission's bound from flops ("Jungfrau-SD microarchitecture",
sections Bound step and Timing details), the child u of the engine in
carry-save form, the S4 turn registers picked from registered next turns,
and the next-pair levels of the enumerator formed in S4 ("Search engine (jsd_eng)",
sections Child u in carry-save form, Turn registers from the S4 compares
and Split of the next-pair levels). The synthesis is also built for a
derated clock (section Synthesis).

Plain ``make pnr`` on the same RTL, from a clean checkout on eight cores,
passed in both builds in 117 minutes (7,030 s), the mm build first.
Every unit and QR part routed every net with no router violation, met
setup and hold at WC and BC with the checks of section Layout, and kept its
clock tree within 50 ps. Every synthesized and routed netlist was proved
equal to its RTL, and the netlist test and the reset from x of each
build's one-engine top passed. The run wrote about 57 GB under ``build``.
An earlier call on the same RTL passed the mm build and failed in the
stream build when the disk filled, and was run again.

The least hold slack is +0.7 ps at BC (``jsd_hbuf``), the least setup
slack at WC +197.3 ps (QR step 0) and the largest skew 39.3 ps (QR top).
The units and QR parts that both builds share came out with the same
figures in both. Slacks in ps:

==============  ======  =========  ==================  ==================  =========
part            build   cells      WC setup / hold     BC setup / hold     skew (ps)
==============  ======  =========  ==================  ==================  =========
``jsd_csr``     mm      10,070     +324.8 / +54.8      +417.1 / +23.6      26.7
``jsd_csr``     stream  8,325      +314.3 / +60.7      +413.3 / +23.5      17.5
``jsd_dma``     mm      37,660     +300.3 / +33.3      +397.2 / +14.7      29.1
``jsd_sif``     stream  21,028     +349.2 / +36.3      +423.0 / +17.7      22.4
``jsd_disp``    mm      34,462     +211.0 / +18.2      +362.7 / +17.7      18.5
``jsd_disp``    stream  34,254     +245.7 / +13.6      +377.0 / +13.0      16.6
``jsd_hbuf``    both    44,533     +759.4 / +24.5      +1,198.8 / +0.7     27.7
``jsd_qhy``     both    87,580     +604.8 / +27.5      +1,159.1 / +5.9     30.7
``jsd_eng``     both    198,960    +327.7 / +36.1      +417.4 / +12.8      32.3
``jsd_rob``     both    86,235     +674.3 / +9.9       +1,161.6 / +5.6     27.6
QR loader       both    35,415     +278.8 / +35.1      +396.6 / +13.2      21.8
QR step 0       both    158,862    +197.3 / +42.5      +939.1 / +4.4       29.8
QR step 1       both    119,958    +243.6 / +25.9      +957.2 / +3.5       29.0
QR step 2       both    95,638     +248.0 / +40.2      +964.2 / +6.6       26.3
QR step 3       both    45,851     +280.8 / +61.7      +964.5 / +12.5      21.8
QR top          both    79,982     +363.5 / +38.0      +433.5 / +7.3       39.3
==============  ======  =========  ==================  ==================  =========

Results
-------

Every figure below was taken with synthesis reading the LEF, on the RTL as it
stood in the tree during each run. Figures from before the LEF was read are
not comparable and are left out.

Each unit alone, slow corner, 2,778 ps, on the release RTL, from the unit
syntheses that ``make pnr`` and ``make pnr VARIANT=stream`` ran before
each layout (the same run as ``make synth-units``), and for the QR from
``make synth-units UNIT=jsd_qrd SYNTH_THREADS=2``. ``make pnr``
synthesizes the QR with its parts kept instead (section "Sorted QR layout
by part").

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Macros
     - Worst slack (ps)
   * - ``jsd_csr``
     - 9,652
     - 1,755
     - 1
     - +74.4
   * - ``jsd_csr`` (stream)
     - 7,829
     - 1,518
     - 1
     - +168.5
   * - ``jsd_dma``
     - 32,138
     - 7,505
     - 10
     - +139.5
   * - ``jsd_hbuf``
     - 23,913
     - 6,077
     - 18
     - +480.4
   * - ``jsd_qrd``
     - 493,583
     - 113,427
     - 145
     - -109.2
   * - ``jsd_qhy``
     - 78,174
     - 19,440
     - 8
     - +109.8
   * - ``jsd_disp``
     - 29,939
     - 8,706
     - 0
     - -33.6
   * - ``jsd_disp`` (stream)
     - 30,605
     - 8,866
     - 0
     - -213.7
   * - ``jsd_eng`` (one of 12)
     - 168,641
     - 29,407
     - 21
     - +65.9
   * - ``jsd_rob``
     - 74,780
     - 14,350
     - 12
     - +112.2
   * - ``jsd_sif`` (stream build)
     - 17,908
     - 4,667
     - 6
     - +223.7

Every unit but ``jsd_disp`` and ``jsd_qrd`` meets the clock alone.
``jsd_disp`` misses on the path from its ``i_rel_tag`` input through the
admission's cost lookup into ``u_adm.backlog_r`` (2 endpoints in the mm
build, 5 in the stream build, whose wider backlog charges every end marker
of a run). ``jsd_qrd`` misses at 3 endpoints in one CORDIC column of step 0
(``g_step[0].u_step.g_layer[2].u_layer.col_r[16][139]`` to
``col_r[17][139]``, 35 cells deep), where the previous unit run gave
+58.0 ps. Its parts, synthesized with the loader and steps kept, came out
cell for cell as in the previous layout runs, and every part meets the
clock in layout, as ``jsd_disp`` does (section Layout results). The engine
and the units other than ``jsd_csr``, ``jsd_disp`` and ``jsd_qrd`` came out
as in the previous run, cell for cell.

The engine's worst path alone runs from the read of its R macros into the
child u sums of S3 (+65.9 ps, 33 cells deep).

``jsd_hbuf`` now registers the QR result before it writes the slot macros,
which adds one cycle to the write and 3,835 registers. Before, the result's
end-of-job bit (``i_qout[4832]``) reached the enable and address of all 18
macros and ``ready_r`` through one AND3 with 36 loads, which the synthesis
report timed unbuffered at -41.6 ps (+462.8 ps in the run without LEF, whose
netlist drove that net from a stronger AND2 cell). Layout buffered that net,
and each of the 326 endpoints that missed in synthesis kept +821.7 ps or more
after the clock tree (section "Synthesis and layout timing").

The whole mm build (``make synth SYNTH_THREADS=2`` on the release RTL)
has 2,768,830 cells, 523,650 registers and 446 macros, with a worst slack
of -160.6 ps in ``g_engine[1]`` from ``s2_ctx_r[0]`` to
``u_pen.sel_rank_i_r[0]``, at 74 endpoints. The run did not relax its
clock. Per instance:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Registers
     - Macros
     - Worst slack (ps)
   * - ``u_csr``
     - 10,109
     - 1,755
     - 1
     - +462.0
   * - ``u_dma``
     - 32,689
     - 7,511
     - 10
     - -54.0
   * - ``u_hbuf``
     - 23,030
     - 6,076
     - 18
     - +174.0
   * - ``u_qrd``
     - 492,041
     - 113,427
     - 145
     - +103.6
   * - ``u_qhy``
     - 76,745
     - 19,423
     - 8
     - +233.4
   * - ``u_disp``
     - 29,378
     - 8,459
     - 0
     - +560.8
   * - ``g_engine[*].u_eng`` (12)
     - 2,026,891
     - 352,668
     - 252
     - -160.6 to +51.5
   * - ``u_rob``
     - 76,517
     - 14,279
     - 12
     - +10.1
   * - top level
     - 1,430
     - 52
     - 0
     - +178.9

Six of the twelve engines and ``u_dma`` miss. By path:

.. list-table::
   :header-rows: 1

   * - Path
     - Endpoints
     - Worst (ps)
   * - S2 context and level into the enumerator's rank select
       (``s2_ctx_r`` and ``s2_up_level_r`` to ``u_pen.sel_rank_i_r``)
     - 5
     - -160.6
   * - S4 parent into the clip level of ``jsd_llr`` (``s4_parent_r`` to
       ``u_llr.s5_clip_level_r``)
     - 24
     - -138.6
   * - Child u sums from the read of the R macros (``u_load.u_r`` macro
       read clock to ``u_calc.s3_child_u_r``)
     - 5
     - -91.8
   * - Job read of ``jsd_dma`` into the y packer (``job_rd_r`` to
       ``u_ypack.buf_r``)
     - 17
     - -54.0
   * - S4 cost into the enumerator's level state (``u_calc.s4_cost_r`` to
       ``u_pen.level_r``)
     - 23
     - -8.9

Against the previous full run (-213.4 ps at 832 endpoints), the
child u no longer starts at the R RAM wrapper's read row register, which
the wrapper now leaves out with one macro row, and ``u_qrd`` meets the
clock. Which engines miss changes from run to run (engine 1 here, engine
10 before), as the estimate's wire of each net depends on the area of the
whole netlist. ``u_dma`` meets the clock in its layout of the same
release (+247.7 ps at WC) and met it alone in the last ``make
synth-units`` run (+139.5 ps). Runs of nearly the same logic have differed by about 120 ps
(section "Synthesis and layout timing").

The stream build (``make synth VARIANT=stream SYNTH_THREADS=2`` on the
release RTL) has 2,756,850 cells, 520,485 registers and 442 macros, with a
worst slack of -91.3 ps in ``u_disp`` from ``head_vrec_r[503]`` to
``u_adm.bound3_r[14]``, at 324 endpoints. Per instance:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Registers
     - Macros
     - Worst slack (ps)
   * - ``u_csr``
     - 7,602
     - 1,278
     - 1
     - +539.5
   * - ``u_sif``
     - 17,958
     - 4,667
     - 6
     - +71.8
   * - ``u_hbuf``
     - 23,094
     - 6,076
     - 18
     - +503.0
   * - ``u_qrd``
     - 492,097
     - 113,427
     - 145
     - +36.3
   * - ``u_qhy``
     - 78,788
     - 19,423
     - 8
     - +199.0
   * - ``u_disp``
     - 30,085
     - 8,614
     - 0
     - -91.3
   * - ``g_engine[*].u_eng`` (12)
     - 2,031,839
     - 352,668
     - 252
     - -90.1 to +71.0
   * - ``u_rob``
     - 74,961
     - 14,280
     - 12
     - +57.2
   * - top level
     - 426
     - 52
     - 0
     - +157.5

Nine engines miss, on the paths of the mm build: the S4 parent into the
enumerator's level state (254 endpoints, 250 of them in one engine, -68.0
ps), the S4 cost into the clip level of ``jsd_llr`` (23, -90.1 ps), the
child u sums from the read of the R macros (12, -90.0 ps) and the S2
context into the rank select (3, -65.4 ps). ``u_disp`` misses at five
endpoints on the release bound of its admission, from the head's record
into ``u_adm.bound3_r``, a path that the wider charge of end markers
lengthened. It meets in layout (+151.1 ps at WC, ``make pnr
VARIANT=stream``). ``u_sif``, which missed by 119.7 ps in the previous
full run, now meets.

Layout results
--------------

Every unit was laid out by ``make pnr JOBS=3`` on the release RTL, in one
call for each build (``VARIANT=stream`` for the stream build), run side by
side with the config and macro placement described above. Each call
synthesized and laid out every unit and QR part, proved every netlist and
ran the netlist tests, and both passed. Every unit of the table has changed
since and was laid out again, ``jsd_csr``, ``jsd_dma`` and ``jsd_qhy`` on
the 1.1 RTL (section Release 1.1) and the others on the current RTL
(section Layout after release 1.1). A unit is synthesized alone with
the parameters that ``jsd_top`` gives it in the build, which differ from
the defaults only for the dispatcher of the stream build (``OUT_BYTES`` =
8, the byte width of its output beat). The units shared by the two builds
came out cell for cell the same in both, except ``jsd_csr`` and
``jsd_disp``, which have rows of their own. The engines differ only by
``ENGINE_ID``, and the one laid out has its default. Cells are counted
after layout without fillers and taps, and macros are counted among them.
Slacks are in ps, setup and hold at each corner, and the skew is that of
the final clock tree without the clock uncertainty. Times are those of the
mm call, or of the stream call for the stream rows, at a load average of
15 to 60 on 8 cores, while the continuous integration run and both full
syntheses shared the machine.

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
     - 10,256 (1)
     - 21,628
     - 10,864 of 10,864
     - 0
     - +251.2 / +53.5
     - +383.2 / +25.7
     - 29.0
     - 239
     - passed
   * - ``jsd_csr`` (stream)
     - 8,416 (1)
     - 20,391
     - 8,769 of 8,769
     - 0
     - +270.3 / +50.7
     - +388.2 / +19.1
     - 19.5
     - 230
     - passed
   * - ``jsd_disp``
     - 34,325 (0)
     - 12,061
     - 36,625 of 36,625
     - 0
     - +127.0 / +33.1
     - +324.4 / +20.6
     - 19.0
     - 132
     - passed
   * - ``jsd_disp`` (stream)
     - 35,522 (0)
     - 12,319
     - 37,837 of 37,837
     - 0
     - +151.1 / +26.9
     - +334.6 / +15.8
     - 22.8
     - 139
     - passed
   * - ``jsd_dma``
     - 35,947 (10)
     - 39,728
     - 37,263 of 37,263
     - 0
     - +247.7 / +38.6
     - +371.3 / +16.2
     - 26.7
     - 291
     - passed
   * - ``jsd_eng``
     - 185,682 (21)
     - 117,410
     - 193,843 of 193,843
     - 0
     - +315.8 / +38.3
     - +410.8 / +13.2
     - 32.6
     - 774
     - passed
   * - ``jsd_hbuf``
     - 43,972 (18)
     - 123,956
     - 52,020 of 52,020
     - 0
     - +713.7 / +31.1
     - +1176.0 / +0.9
     - 27.9
     - 517
     - passed
   * - ``jsd_qhy``
     - 87,004 (8)
     - 66,145
     - 96,437 of 96,437
     - 0
     - +625.7 / +30.3
     - +1152.8 / +9.2
     - 30.0
     - 344
     - passed
   * - ``jsd_rob``
     - 87,926 (12)
     - 69,877
     - 99,306 of 99,306
     - 0
     - +710.5 / +14.9
     - +1174.1 / +1.8
     - 26.9
     - 283
     - passed
   * - ``jsd_sif`` (stream)
     - 20,944 (6)
     - 27,396
     - 21,756 of 21,756
     - 0
     - +279.6 / +37.7
     - +387.5 / +14.0
     - 36.6
     - 178
     - passed

Every layout made with the final macro placement routed with no violation,
on every unit. ``jsd_dma`` and ``jsd_rob``, which failed in the channels
between their register files before, now have three columns each, with 38
to 40 um (``jsd_dma``) and 60 um (``jsd_rob``) of cells in front of each
column of pins.

``jsd_hbuf`` failed hold at BC by 1.1 ps on the RTL before it registered
the QR result. Those paths ran from the ``i_qout`` input ports, through the
port buffers, straight into the data pins of the R store macros, whose hold
time is 50 ps. Hold repair inserted 4,918 buffers after the clock tree and
1,987 after global routing, and the paths still ended short after detailed
routing and extraction. A second try with a hold margin of 25 ps in place
of 10 ps ended at -1.8 ps. With the result register of the final RTL the
ports no longer reach the macros, and the layout in the table passes with
the config's 10 ps, although its hold slack at BC is only 0.9 ps.

``jsd_dma`` failed hold at BC by 0.2 ps in the same way with 10 ps, on the
``i_axi_rdata`` ports into its read buffer macros, and passed with the
margin of 25 ps that the config gives it with its reason.

With the tree built to 50 ps, ``jsd_sif`` came out at 49.0 ps, and at
51.0 ps on the stream RTL before its 64-entry y queue, which the skew check
failed. Built to 40 ps the same netlist came out at 27.8 ps, so every
layout in the table was made with the tree built to 40 ps.

The hold slack at BC stays small in ``jsd_hbuf`` (0.9 ps) and ``jsd_rob``
(1.8 ps), as in the earlier runs.

Sorted QR layout by part
~~~~~~~~~~~~~~~~~~~~~~~~

``jsd_qrd`` is laid out by part. ``make qrd-synth`` synthesizes it once
with ``jsd_qrd_load`` and ``jsd_qrd_step`` kept as modules with the ports
of their text and cuts the loader and the four steps (P = 0 to 3) out of
that netlist. ``syn/qrd_top_cut.py`` then cuts the rest of the unit (tags,
row stores and output, 59,427 cells and 80 macros) out as a sixth part,
``jsd_qrd_top``. Its ports are the unit's own ports that its cells use and
every bit that links it to the loader or a step, 2,496 inputs from their
outputs (the rows and reciprocals of the steps and the loader's exponents)
and 13 outputs to their inputs. A bit that links kept parts only to each
other, or a kept part to a port of the unit, stays out of the cut.
``make qrd-pnr`` (``PART=...`` for some) lays out each of the six alone
from the common config and SDC, so the ports of the cut take the SDC's
port delays as every unit does, and checks it with ``check_layout.py`` as
``make pnr`` does. We chose parts because the whole unit, at 566,912 cells
after global routing, had not finished in its earlier run, while a step of
148,814 cells took 13 minutes. The flow cannot take the unit's top with the
steps inside as modules that have no layout view, which is why the top is
cut rather than laid out around them.

The first try used the config as it was then. Step 0 ended detailed
routing with 548 violations, all on M4, V4 and M5 at the pin edges of its
``fakeregfile_128x64`` macros, 120 of them shorts, so extraction refused
the layout. After global routing its worst setup slack was -186.8 ps, on
the path from ``i_next_free_cols`` through the choice of the next matrix to
``o_reserve_cols``, which had only the 20% of the period that the SDC
leaves between an input and an output. That path was moved behind a
register in the RTL (see "Sorted QR (jsd_qrd)", section "Stage timing"),
and every part was laid out again with a 6 um macro halo given on the
command line (``QRD_LAYOUT_ARGS='MACRO_PLACE_HALO="6 6"'``), as in the
``jsd_rob`` trial. The loader passed, and every step failed in detailed
routing (step 0 with 1,296 violations, step 1 with 756, step 2 with 339
and step 3 with 322), on M4 at the pin edges of some of its
``fakeregfile_128x64`` macros, while setup and hold were met after global
routing.

The parts were then laid out a third time with the config's own macro
placement (``syn/layout/place_macros.tcl``, columns off the core edge with
the pins clear of M3 and M5 tracks) and its 2 um halo, with no setting of
our own, and each passed. In the ``make pnr`` calls of the previous
release candidate, step 2 then failed hold at BC by 0.9 ps, on the paths
from its ``i_col_data`` ports through the port buffers into the data pins
of a column buffer macro, whose hold time is 50 ps. This is the case of
``jsd_dma``, so the config repairs the steps with the same 25 ps hold
margin. The table gives the parts as laid out by the ``make pnr`` call of
the mm build on the release RTL, with its times. The stream call laid out
the same netlists to the same figures. Every part has been laid out again
since: step 0 with the early CORDIC directions in "Sorted QR (jsd_qrd)",
section Layout and proof by part, and the other five in section Layout
after release 1.1.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells (macros)
     - Die (um²)
     - Nets routed
     - Router violations
     - WC setup / hold
     - BC setup / hold
     - Clock skew (ps)
     - Time (s)
     - Result
   * - ``jsd_qrd_load``
     - 35,225 (0)
     - 12,939
     - 36,911 of 36,911
     - 0
     - +254.7 / +28.6
     - +414.6 / +12.8
     - 24.4
     - 342
     - passed
   * - step 0
     - 160,953 (29)
     - 129,514
     - 192,986 of 192,986
     - 0
     - +184.1 / +41.9
     - +934.5 / +5.0
     - 29.5
     - 1,487
     - passed
   * - step 1
     - 121,463 (22)
     - 101,106
     - 145,061 of 145,061
     - 0
     - +239.2 / +37.5
     - +943.6 / +2.0
     - 33.2
     - 820
     - passed
   * - step 2
     - 96,175 (9)
     - 77,760
     - 110,922 of 110,922
     - 0
     - +276.7 / +32.9
     - +967.6 / +2.8
     - 27.7
     - 243
     - passed
   * - step 3
     - 46,050 (5)
     - 43,796
     - 52,435 of 52,435
     - 0
     - +342.7 / +54.2
     - +981.8 / +12.4
     - 26.5
     - 141
     - passed
   * - top (``jsd_qrd_top``)
     - 80,704 (80)
     - 122,868
     - 87,791 of 87,791
     - 0
     - +380.0 / +29.1
     - +444.4 / +2.1
     - 26.0
     - 302
     - passed

The loader and the top are not repaired with the larger margin. With the
10 ps margin of the earlier calls step 2 had 89,646 cells and -0.9 ps of
hold slack at BC, and steps 0, 1 and 3 passed with +1.6, +0.7 and +4.8 ps.
The hold margins at BC of the steps and the top stay small (2.0 to 12.4
ps).

Step 3 first came out with 53.8 ps of skew, over the 50 ps bound, with the
clock tree built to that bound. Its worst pair was a register at 227.8 ps
against the write clock pin of a buffer macro at 166.9 ps. With the tree
built to 40 ps, as the config now builds every unit, the same netlist came
out at 26.4 ps (``make qrd-pnr PART=step3``). The other parts were laid out
with the tree built to 50 ps and stayed within the bound.

To read the unit's own paths we also ran the whole unit, from its flat
netlist of ``make synth-units UNIT=jsd_qrd``, to global routing (the flow's
``grt`` target, 17 minutes with 3 cores), with the SDC and the config as it
was before its macro placement script. It had 575,620 instances (145
macros) on a die of 424,781 um², and met setup by 176.7 ps (``i_rst_n`` to
``o_qout_valid``, and 316.9 ps between registers, in the loader's norm sum)
and hold by 10.2 ps at WC, against -462.3 ps in the earlier run. Between
the two runs the RTL got its border registers and the synthesis began to
read the LEFs, and we have not measured which of the two closed the gap.
The whole unit was not taken further. Its clock tree spanned 44.5 ps
between the two pins of its worst pair, which the flow's ``setup skew``
line gives as 89.6 ps because it adds the 50 ps setup uncertainty, less the
reconvergence pessimism. The 93.1 ps of the earlier run may have been read
from that line too, which we have not checked.

Synthesis and layout timing
---------------------------

Synthesis and layout disagreed by several hundred picoseconds, in both
directions. In earlier runs the engine missed by 183.8 ps in synthesis and met
by 242.8 ps when routed, and the QR met by 78.5 ps in synthesis and missed by
462.3 ps after global routing. We traced the gap on four units under the LEF
settings above. Each was synthesized with ``make synth-units`` and its netlist
laid out by the stock flow with the committed config, as ``make pnr`` runs it,
on 2 cores: ``jsd_csr`` to the end and the other three to global routing.
``jsd_eng`` and ``jsd_hbuf`` were measured on their RTL before the last
engine rework and the channel store's result register. The layout figures are
the flow's own worst slack in each stage report (WC corner). Single endpoints
were timed by hand with the flow's timer on each stage's database, with the
flow's settings. Up to placement the layout takes the clock as ideal, and from
placement on it times wires by its placement estimate.

Both timers read the same Liberty views and agree when wires are left out.
On the engine's netlist before the LEF change, the synthesis report with
every wire load taken out and the layout's timer before the floorplan both
give +331.4 ps. Every difference below comes from wires, from the buffers
and sizes that layout adds, and from the clock tree.

Reading the LEF and the RC figures changed these figures of the estimate,
and no other. They are the same in every unit and in the full run.

.. list-table::
   :header-rows: 1

   * - Figure
     - Without LEF
     - With LEF and RC
   * - Wire capacitance (fF/um)
     - 0.160
     - 0.173
   * - Wire resistance (kohm/um)
     - 0.057
     - 0.032
   * - Wire load per sink (fF)
     - 0.177
     - 0.192
   * - Wire load per um of rough placement (fF)
     - 0.149
     - 0.162

The runs without LEF were made with the previous synthesis script on the same
RTL. ``jsd_csr`` went from +108.4 to +104.8 ps, ``jsd_eng`` from -70.1 to
-10.7 ps, ``jsd_hbuf`` from +462.8 to -41.6 ps and ``jsd_qrd`` from +78.5 to
+9.0 ps. Worst setup slack of each stage, in ps:

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesis
     - Synthesis estimate
     - Floorplan
     - Placement
     - Clock tree
     - Global routing
     - Routed
   * - ``jsd_csr``
     - +104.8
     - +8.2
     - +227.6
     - +202.6
     - +239.9
     - +251.7
     - +264.4
   * - ``jsd_eng``
     - -10.7
     - +0.1
     - +347.8
     - +118.9
     - +157.0
     - +230.1
     - not run
   * - ``jsd_hbuf``
     - -41.6
     - +659.8
     - +266.1
     - +558.5
     - +623.8
     - +640.7
     - not run
   * - ``jsd_qrd``
     - +9.0
     - +1.0
     - +443.2
     - -343.7
     - -15.9
     - +116.3
     - not run

The floorplan figure of ``jsd_qrd`` follows the flow's first timing repair,
which sized up the drivers of its widest nets. Before it, with these nets as
synthesis left them, the layout's timer gave -2,419.3 ps. The other units
needed no repair there.

The same endpoints in both timers, in ps:

.. list-table::
   :header-rows: 1

   * - Unit
     - Endpoint (start)
     - Synthesis
     - Floorplan
     - Placement
     - Clock tree
   * - ``jsd_csr``
     - ``o_irq`` (``i_rst_n``)
     - +104.8
     - +227.6
     - +282.4
     - +287.8
   * - ``jsd_csr``
     - ``count_r[162]`` (``i_perf_visit[0]``)
     - +149.5
     - +311.8
     - +202.6
     - +241.9
   * - ``jsd_eng``
     - ``u_llr.s2_cand_gate_r[17]`` (``u_slice.s1_diag_r[2]``)
     - -10.7
     - +380.0
     - +445.5
     - +346.9
   * - ``jsd_eng``
     - ``u_pen.level_r[2413]`` (``u_calc.o_s4_cost[24]``)
     - -7.7
     - +486.6
     - +501.4
     - +543.6
   * - ``jsd_eng``
     - ``u_calc.o_s3_child_u[29]`` (``s2_u_neg_r[12]``)
     - +9.1
     - +431.6
     - +247.6
     - +191.1
   * - ``jsd_eng``
     - ``o_res_valid`` (``i_rst_n``)
     - +353.8
     - +400.0
     - +118.9
     - +157.0
   * - ``jsd_hbuf``
     - ``ready_r[49]`` (``i_qout[4832]``)
     - -41.6
     - +309.5
     - +1,058.6
     - +1,078.2
   * - ``jsd_hbuf``
     - ``u_stage.room_r``
     - +506.7
     - +696.3
     - +558.5
     - +623.8
   * - ``jsd_qrd``
     - ``exponent_r[0][0]`` (``u_load.place_first_r``)
     - +9.0
     - +985.8
     - +498.9
     - +493.7
   * - ``jsd_qrd``
     - ``o_qout[1135]`` (``out_tag_r[1]``)
     - +641.7
     - +888.8
     - -343.7
     - +595.6
   * - ``jsd_qrd``
     - ``o_qout_valid`` (``i_rst_n``)
     - +436.1
     - +449.9
     - -142.5
     - -15.9

What we read from these runs:

- The synthesis report is pessimistic by 100 to 550 ps on the paths that it
  rates worst inside a unit. Its wire grows with a net's fan-out and with the
  area of the whole netlist, while the adder chains and compares that it rates
  worst are placed close together. The 63 endpoints of the engine that miss in
  synthesis (the slice compares into the candidate gates of ``jsd_llr``, the
  cost into the enumerator's level state) keep +282.7 to +543.6 ps after the
  clock tree.
- It is optimistic where layout spreads logic or pins over a large die. The
  QR's die is 651 um a side because of its 145 macros, and its 4,845-bit
  output bus leaves from a select on ``out_tag_r``. After placement 64
  endpoints miss, all output ports (63 bits of ``o_qout`` and
  ``o_qout_valid``), down to -343.7 ps, where synthesis gives every bit of
  ``o_qout`` +388.5 ps or more. Every register and macro endpoint of the QR
  keeps +347.8 ps or more. The repair in the clock tree step (1,277 buffers,
  5,698 cells resized) takes every bit of ``o_qout`` back above +292 ps, and
  after global routing the QR has no negative endpoint (+116.3 ps, on
  ``o_qout_valid`` from the reset input). The earlier -462.3 ps was on the
  netlist made without LEF, which we did not lay out again. The engine's
  path from the reset input to ``o_res_valid`` also loses 235 ps against
  synthesis once it is placed.
- Where synthesis leaves a wide net to layout, its report times that net
  unbuffered. In ``jsd_hbuf`` an AND3 drives 36 pins, mostly macro
  addresses, which the report rates at -41.6 ps and layout, once it has
  buffered the net, at +1,058.6 ps. The estimate counts the buffers and gives
  +659.8 ps.
- The estimate keeps almost no slack in most units, because the synthesis
  spends what is left on area, so it does not rank paths either.

On the RTL before the engine rework, the engines' worst slacks were -131.0 to
-309.8 ps in the first full run and -10.7 ps alone, although the logic is the
same. The netlists built in the full run are not slower: without wires its
twelve engines time at +297.4 to +398.4 ps, and the engine alone at +347.8 ps.
The loss is the report's wire, which follows the area of the whole netlist
(476,616 um² in the full run, 25,120 um² for one engine). We read the engine's
netlist of the run without LEF back as written and timed it without a new
synthesis. The slice compares into the candidate gates gave -71.8 ps alone,
-157.1 ps as one of four copies in one netlist and -176.3 ps as one of sixteen
(402,214 um², close to the full run). The full run's estimate uses the same
figures as the unit's, the reach of inputs across the die (0.9) included, and
only its clock tree is deeper (321 ps against 240 ps). Its latest paths lie in
the engines' result buffers, with 0.8 to 5.0 ps to spare. The reach is
therefore not the cause.

We keep the LEF and the RC figures, which set the estimate from the PDK, and
change no figure of the estimate. Each unit is laid out alone, so the unit
runs of ``make synth-units`` are the synthesis figures that compare with
layout, and the per-instance slacks of ``make synth`` carry the extra wire of
the full area. Timing is signed off in layout. The synthesis targets still
fail on a negative slack, and their misses are listed as known issues with
the layout figure beside them where we have one.

Equivalence and netlist test results
------------------------------------

These proofs and netlist tests were run on the release 1.0 RTL, and the
later ones are in sections Release 1.1 and Layout after release 1.1. Each
unit's synthesized and routed netlists were proved against its RTL by the
``pnr-equiv`` step of the two ``make pnr`` calls of the layout table,
on the same netlists, with the parameters that ``jsd_top`` gives the unit
in its build. The checker ran with two threads (``EQUIV_THREADS=2``), and
times are wall-clock. Times are those of the mm call, or of the stream call
for the stream rows. The units shared by the builds were proved in both
calls. Every proof pairs registers by their function (``mode: replace``),
so the RTL may start in any state, and every proof but those of
``jsd_eng``, whose RTL has no such x, treats the x of a default branch in
the RTL as a don't-care.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesized netlist
     - Routed netlist
   * - ``jsd_csr``
     - proved, 8 s
     - proved, 6 s
   * - ``jsd_csr`` (stream)
     - proved, 6 s
     - proved, 6 s
   * - ``jsd_disp``
     - proved, 18 s
     - proved, 20 s
   * - ``jsd_disp`` (stream)
     - proved, 20 s
     - proved, 23 s
   * - ``jsd_dma``
     - proved, 25 s
     - proved, 26 s
   * - ``jsd_eng``
     - proved, 165 s
     - proved, 179 s
   * - ``jsd_hbuf``
     - proved, 14 s
     - proved, 12 s
   * - ``jsd_qhy``
     - proved, 57 s
     - proved, 66 s
   * - ``jsd_rob``
     - proved, 47 s
     - proved, 50 s
   * - ``jsd_sif`` (stream)
     - proved, 12 s
     - proved, 11 s

``jsd_qrd`` is proved by part, in its own subsection.

``make pnr-netlist`` passed in both calls. The one-engine mm top (895,110
cells, 199,018 registers, synthesized in 203 s) ran ``back_to_back`` in
32 s and the reset check in 6 s, with all 10 control outputs known. The
one-engine stream top (875,661 cells, 195,867 registers, synthesized in
266 s) ran ``back_to_back`` in 40 s and the reset check in 5 s, with all 7
control outputs known. One reset testbench serves both builds.
The engine progress checker binds to internal engine state, which the
netlist does not keep, so it is left out of the netlist test.

Sorted QR proof by part
~~~~~~~~~~~~~~~~~~~~~~~

``make qrd-equiv`` proves ``jsd_qrd`` by part, without ``SYNTH_PROVABLE``,
so the proof costs no slack. The loader and each step are proved alone
against their RTL (a step against ``jsd_qrd_step`` with its own ``P``), from
the cut of the ``make qrd-synth`` netlist (``NETLIST=synth``) or from the
part's final layout netlist (``NETLIST=routed``), one of which must be named, and ``make pnr`` runs both. The top is
proved as the unit's top with the loader and the steps as black boxes in
both the netlist and the reference (``tools/equiv.sh``): from the
synthesized netlist of the unit, or from the routed netlist of the cut
inside the unit's top rebuilt around it (``syn/qrd_top_cut.py`` writes
both the cut and that rebuilt top). Together the proofs cover every cell of
the unit. Each proof lets registers pair by function (``mode: replace``),
and the proofs of the loader and the top treat the x of a default branch in
the RTL as a don't-care. The figures are those of the ``make pnr`` call of the
mm build, with the checker on two threads, on the netlists of the table in
"Sorted QR layout by part". The stream call proved the same netlists.
Every part has been proved again since, from the netlists of the later
layouts (section Layout after release 1.1, and for step 0 "Sorted QR
(jsd_qrd)", section Layout and proof by part).

.. list-table::
   :header-rows: 1

   * - Part
     - Synthesized netlist
     - Routed netlist
   * - ``jsd_qrd_load``
     - proved, 46 s, x as don't-care
     - proved, 42 s, x as don't-care
   * - step 0
     - proved, 185 s
     - proved, 179 s
   * - step 1
     - proved, 193 s
     - proved, 205 s
   * - step 2
     - proved, 119 s
     - proved, 136 s
   * - step 3
     - proved, 47 s
     - proved, 50 s
   * - top, with the loader and steps as boxes
     - proved, 62 s, x as don't-care
     - proved, 241 s, x as don't-care

A side run that tried the synthesized cut inside the rebuilt top ended
undecided (exit 2, a difference under a guessed pairing of
registers), while the routed cut in the same form proved. The make target
proves the synthesized top from the unit's netlist instead, and we have not
looked further into that run.

Release 1.1
-----------

Release 1.1 adds the look-ahead to ``jsd_pen`` and the engine, carries the
``lookahead`` bit from the descriptor through ``jsd_csr``, the mover,
``jsd_qhy`` and ``jsd_disp`` into the load header, and moves the tie-key
compare of ``jsd_llr`` into S3 (Jungfrau-SD search engine, section on the
leaf update). ``jsd_hbuf``, ``jsd_rob`` and ``jsd_qrd`` did not change in
1.1, and their release 1.0 layouts and proofs above stood for them on that
RTL. All three have changed since. The changed units
were synthesized, laid out and proved again on the 1.1 RTL with ``make
pnr-layout`` and ``make pnr-equiv`` (``UNITS=...``, JOBS=3 and 2), in both
builds. ``make pnr-netlist`` was not run on the 1.1 RTL. The rows of
``jsd_csr``, ``jsd_dma`` and ``jsd_qhy`` below stand for the current RTL.
Those of ``jsd_eng``, ``jsd_disp`` and ``jsd_sif`` describe the 1.1 RTL and
have been superseded (section Layout after release 1.1).

Synthesis of each changed unit alone (``make synth-units``, the runs inside
the layout calls):

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Worst slack (ps)
   * - ``jsd_eng``
     - 183,603
     - 31,245
     - +48.1
   * - ``jsd_csr`` (mm, stream)
     - 9,643, 7,874
     - 1,756, 1,519
     - +191.1, +127.9
   * - ``jsd_dma``
     - 32,038
     - 7,511
     - +143.7
   * - ``jsd_sif``
     - 17,931
     - 4,673
     - +203.1
   * - ``jsd_qhy``
     - 77,774
     - 19,458
     - +130.8
   * - ``jsd_disp`` (mm, stream)
     - 30,163, 30,595
     - 8,714, 8,874
     - -75.3, -185.4

The engine grew by about 15,000 cells (168,641 in release 1.0). Its worst
paths run from ``s4_ctx_r`` into the enumerator's level state, the state
write of S4 that now picks among four outcomes. ``jsd_disp`` misses on its
known path from ``i_rel_tag`` into the admission's backlog (Known issues).
One engine synthesis made between the look-ahead and the move of the
tie-key compare reported -208.3 ps from ``s4_ctx_r`` through a 96-bit
ripple compare of ``jsd_llr`` into ``key_r``, which the move removed.

Layout (``make pnr-layout``), slacks in ps:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (macros)
     - Nets routed
     - WC setup / hold
     - BC setup / hold
     - Skew (ps)
     - Time (s)
   * - ``jsd_eng``
     - 199,996 (21)
     - 208,861 of 208,861
     - +248.1 / +37.3
     - +355.9 / +13.7
     - 33.7
     - 688
   * - ``jsd_csr``
     - 10,287 (1)
     - 10,895 of 10,895
     - +250.7 / +48.2
     - +378.2 / +24.0
     - 21.5
     - 81
   * - ``jsd_csr`` (stream)
     - 8,481 (1)
     - 8,834 of 8,834
     - +241.7 / +45.9
     - +374.7 / +23.5
     - 17.8
     - 101
   * - ``jsd_dma``
     - 36,034 (10)
     - 37,352 of 37,352
     - +279.5 / +35.2
     - +385.7 / +18.2
     - 28.1
     - 199
   * - ``jsd_sif`` (stream)
     - 21,127 (6)
     - 21,941 of 21,941
     - +314.6 / +42.1
     - +402.1 / +12.4
     - 25.9
     - 117
   * - ``jsd_qhy``
     - 86,854 (8)
     - 96,288 of 96,288
     - +622.5 / +22.9
     - +1169.1 / +8.1
     - 29.2
     - 343
   * - ``jsd_disp``
     - 34,495 (0)
     - 36,796 of 36,796
     - +114.3 / +29.2
     - +320.1 / +19.1
     - 16.5
     - 150
   * - ``jsd_disp`` (stream)
     - 35,273 (0)
     - 37,589 of 37,589
     - +109.2 / +30.1
     - +316.5 / +18.7
     - 15.2
     - 164

Every layout has no router violation. The engine's first layout, with its
tree built to 40 ps, met every slack (+233.7 / +28.7 at WC, +346.5 / +13.1
at BC) but its tree skewed 55.0 ps, over the 50 ps bound, so it failed. The
second, built to 30 ps, is the one in the table, and the engine's tree
target is now 30 ps. ``jsd_qhy`` is the same design in both builds and was
laid out in each with the same result. ``make pnr-equiv`` proved the
synthesized and routed netlists of every unit in the table equal to the
RTL (the engine's in 249 and 290 s, every other in 8 to 79 s).

The whole mm build (``make synth SYNTH_THREADS=2`` on the 1.1 RTL) has
2,945,090 cells and 546,211 registers, with a worst slack of -468.9 ps in
``g_engine[3]`` from ``s4_ctx_r[0]`` into ``u_pen.level_r``. Every engine
misses on the enumerator's state write (-19.3 to -468.9 ps), and every
other unit meets the clock. The stream build (``make synth VARIANT=stream``)
has 2,926,211 cells and misses by -358.6 ps on the same paths, and
``u_disp`` by -45.4 ps on its release bound. Neither run relaxed its clock.
The same path meets by +48.1 ps in the engine's own synthesis and by
+248.1 ps in its layout. The full run's wire model charges the fan-out of
the context select (32 level entries of about 200 bits each) by the area of
the whole netlist (section "Synthesis and layout timing").

Layout after release 1.1
------------------------

These units changed after the 1.1 layouts, and each was laid out and proved
again on the current RTL:

- ``jsd_eng``, with the enumerator's carried state write, the stored levels
  of the next probe pair and the carry-select metric difference of the
  result lanes
- ``jsd_disp`` and ``jsd_rob``, with the end-marker report of the reorder
  buffer and its charge in the admission
- the QR steps, with the early CORDIC directions ("Sorted QR (jsd_qrd)",
  section "Stage timing")
- ``jsd_hbuf``, which now holds a matrix slot until its group's Q^H request
  is answered
- ``jsd_sif``, whose egress (``jsd_sif_out``) now presents a staged output
  beat of a killed job as the null beat

``jsd_csr``, ``jsd_dma`` and ``jsd_qhy`` have not changed since their
layouts in section Release 1.1, which stand for them. The QR's loader and
top did not change in their RTL, but the top cut from the new ``make
qrd-synth`` netlist has 59,362 cells and 14 outputs to the kept parts,
against 59,427 cells and 13 outputs in release 1.0, so both were laid out
and proved again with the steps. ``jsd_top`` changed only in its wiring,
which the netlist tests cover.

Each unit was laid out with ``make pnr-layout`` and proved with ``make
pnr-equiv`` (``UNITS=...``, ``JOBS=3``, and ``VARIANT=stream`` for the
stream rows), one unit at a time. The engine and the reorder buffer are the
same design in both builds and were laid out once, in the mm build, as in
the earlier runs. So were the QR steps, for the same reason. ``jsd_hbuf``
is also the same in both, and its two runs gave the same netlist and the
same layout figures. The QR was synthesized again with its parts kept
(``make qrd-synth``, 54 s), and every part came out with the cells and
slack of the run in "Sorted QR (jsd_qrd)", section "Built for layout by
part". Steps 1 to 3 were laid out with ``make qrd-pnr PART="step1 step2
step3"``, and the loader and top with ``make qrd-pnr PART="load top"``,
and each was proved with ``make qrd-equiv`` with both netlists. Step 0 had
been laid out and proved on the same RTL before (same document, section
"Layout and proof by part"). Then ``make pnr-netlist`` ran in each build.
The runs shared the machine at a load average of 10 to 27 on 8 cores, so
their times do not compare with those of other sections.

Layout (``make pnr-layout``, and ``make qrd-pnr`` for the steps), slacks in
ps. The times are those of the layout alone, without the synthesis before
it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Cells (macros)
     - Nets routed
     - Router violations
     - WC setup / hold
     - BC setup / hold
     - Skew (ps)
     - Time (s)
     - Result
   * - ``jsd_eng``
     - both
     - 198,158 (21)
     - 207,002 of 207,002
     - 0
     - +322.9 / +38.1
     - +416.2 / +12.8
     - 33.2
     - 293
     - passed
   * - ``jsd_rob``
     - both
     - 87,422 (12)
     - 98,802 of 98,802
     - 0
     - +706.3 / +14.2
     - +1178.1 / +3.6
     - 29.7
     - 234
     - passed
   * - ``jsd_disp``
     - mm
     - 34,681 (0)
     - 36,969 of 36,969
     - 0
     - +100.6 / +16.4
     - +311.9 / +12.8
     - 16.5
     - 87
     - passed
   * - ``jsd_disp``
     - stream
     - 33,949 (0)
     - 36,246 of 36,246
     - 0
     - +95.0 / +12.6
     - +307.6 / +11.4
     - 17.5
     - 81
     - passed
   * - ``jsd_hbuf``
     - mm
     - 41,812 (18)
     - 49,861 of 49,861
     - 0
     - +686.5 / +22.7
     - +1154.6 / +4.0
     - 28.7
     - 96
     - passed
   * - ``jsd_hbuf``
     - stream
     - 41,812 (18)
     - 49,861 of 49,861
     - 0
     - +686.5 / +22.7
     - +1154.6 / +4.0
     - 28.7
     - 88
     - passed
   * - ``jsd_sif``
     - stream
     - 21,006 (6)
     - 21,820 of 21,820
     - 0
     - +315.7 / +26.4
     - +411.6 / +10.8
     - 21.8
     - 68
     - passed
   * - ``jsd_qrd_step``, step 1
     - both
     - 118,210 (22)
     - 141,790 of 141,790
     - 0
     - +223.8 / +37.8
     - +948.8 / +9.4
     - 29.2
     - 143
     - passed
   * - ``jsd_qrd_step``, step 2
     - both
     - 95,731 (9)
     - 110,472 of 110,472
     - 0
     - +234.6 / +44.1
     - +946.3 / +12.6
     - 21.0
     - 114
     - passed
   * - ``jsd_qrd_step``, step 3
     - both
     - 45,833 (5)
     - 52,232 of 52,232
     - 0
     - +251.0 / +60.1
     - +947.2 / +8.1
     - 24.3
     - 80
     - passed
   * - ``jsd_qrd_load``
     - both
     - 35,195 (0)
     - 36,880 of 36,880
     - 0
     - +312.7 / +31.5
     - +413.1 / +12.5
     - 22.7
     - 81
     - passed
   * - QR top (``jsd_qrd_top``)
     - both
     - 80,486 (80)
     - 87,573 of 87,573
     - 0
     - +384.1 / +29.1
     - +446.0 / +0.6
     - 30.7
     - 154
     - passed

The unit syntheses inside these calls gave the engine -65.5 ps (the clip
level of ``jsd_llr``, Known issues), while every path of its layout meets
by 322.9 ps or more at WC, and every other unit a positive slack (``jsd_rob`` +16.5 ps,
``jsd_disp`` +108.9 ps in the mm build and +35.7 ps in the stream build,
``jsd_hbuf`` +484.8 ps and ``jsd_sif`` +210.9 ps). The engine's tree was
built to 30 ps and every other to 40 ps.

The least hold slacks at BC are in the QR top (0.6 ps, not traced),
``jsd_rob`` (3.6 ps) and ``jsd_hbuf`` (4.0 ps), the last two on a register
into the data pins of a macro
(``u_scale.row_data_r`` into a row macro of ``u_rows``, and ``qin_r`` into
the R store), whose hold time is 50 ps, as in the earlier runs.

Proofs (``make pnr-equiv``, and ``make qrd-equiv NETLIST=synth`` and
``NETLIST=routed`` for the steps), with the checker on two threads. The
proofs of ``jsd_rob``, ``jsd_disp``, ``jsd_hbuf`` and ``jsd_sif`` treat the
x of a default branch in the RTL as a don't-care. The RTL of the engine and
of the steps has no such x.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Synthesized netlist
     - Routed netlist
   * - ``jsd_eng``
     - both
     - proved, 138 s
     - proved, 110 s
   * - ``jsd_rob``
     - both
     - proved, 42 s
     - proved, 51 s
   * - ``jsd_disp``
     - mm
     - proved, 11 s
     - proved, 10 s
   * - ``jsd_disp``
     - stream
     - proved, 11 s
     - proved, 10 s
   * - ``jsd_hbuf``
     - mm
     - proved, 6 s
     - proved, 6 s
   * - ``jsd_hbuf``
     - stream
     - proved, 7 s
     - proved, 6 s
   * - ``jsd_sif``
     - stream
     - proved, 7 s
     - proved, 6 s
   * - ``jsd_qrd_step``, step 1
     - both
     - proved, 88 s
     - proved, 85 s
   * - ``jsd_qrd_step``, step 2
     - both
     - proved, 76 s
     - proved, 58 s
   * - ``jsd_qrd_step``, step 3
     - both
     - proved, 27 s
     - proved, 23 s
   * - ``jsd_qrd_load``
     - both
     - proved, 20 s
     - proved, 20 s
   * - QR top, with the loader and steps as boxes
     - both
     - proved, 27 s
     - proved, 137 s

Netlist tests (``make pnr-netlist`` and ``make pnr-netlist
VARIANT=stream``), each on the one-engine top of its build:

.. list-table::
   :header-rows: 1

   * - Build
     - Top synthesized
     - ``back_to_back``
     - Reset from x
   * - mm
     - 893,316 cells, 201,831 registers, 83 s
     - passed, 34 vectors dispatched and released, 9 s
     - passed, all 10 control outputs known, 3 s
   * - stream
     - 876,398 cells, 198,375 registers, 128 s
     - passed, 34 vectors dispatched and released, 10 s
     - passed, all 7 control outputs known, 2 s

These are the first netlist tests since release 1.0. The one-engine tops
report -207.8 ps (mm) and -203.4 ps (stream) in their synthesis, which
``pnr-netlist`` does not check, since the netlist runs without timing.

Every unit and QR part of both builds has now been laid out, and every
netlist proved, on the RTL it holds now. ``make pnr`` and ``make pnr
VARIANT=stream`` were not run as single calls on this RTL. The changed
units and QR parts were laid out one at a time, and ``jsd_csr``,
``jsd_dma``, ``jsd_qhy`` and QR step 0 not again.

Not run
-------

- Layout of the whole QR as one unit past global routing. It is laid out
  by part.
- Hold timing in synthesis, which the synthesis tool does not check. Hold is
  only timed in layout.
