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

Layout
------

The build is past 40,000 cells, so layout runs unit by unit from one config
(``syn/layout/config.mk``) and the top's SDC. ``make pnr`` synthesizes each
unit alone, or those named by ``UNIT``, unless its netlist is newer than the
RTL, the SDC and the synthesis script, and hands the netlist to the stock
OpenROAD-flow-scripts as ``SYNTH_NETLIST_FILES``. ``FLOW_HOME`` must name the
flow's folder. The config reads only the macros that the netlist instantiates,
places them with a halo of 2 um, and times the design at the WC and BC
corners. A hook at the end of the flow (``syn/layout/report_corners.tcl``)
writes the setup and hold slack of each corner and counts signal nets that
have no wire. ``syn/layout/check_layout.py`` then fails the unit on any router
violation, unrouted net or negative slack.

After the layout checks ``make pnr`` runs two sign-off steps, and fails if
any unit or step fails:

- ``make pnr-equiv`` proves each unit's routed netlist (the flow's final
  netlist) equal to the unit's RTL, with the macros compared at their pins.
  ``NETLIST=synth`` checks the synthesized netlists instead. Only a finished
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
whole tree only while the tree's skew is small, so layout bounds the skew of
the clock tree to 50 ps (``tools/``). Without the bound the tree of
``jsd_hbuf`` reached its macros between 213 and 518 ps. Synthesis reads the
same SDC with an ideal clock, where the reference pin changes nothing.

Results
-------

Every figure below was taken with synthesis reading the LEF, on the RTL as it
stood in the tree during each run. Figures from before the LEF was read are
not comparable and are left out.

Each unit alone (``make synth-units``, ``VARIANT=stream`` for ``jsd_sif``,
slow corner, 2,778 ps):

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Macros
     - Worst slack (ps)
   * - ``jsd_csr``
     - 9,703
     - 1,754
     - 1
     - +113.2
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
     - 488,801
     - 112,847
     - 145
     - +9.0
   * - ``jsd_qhy``
     - 78,174
     - 19,440
     - 8
     - +109.8
   * - ``jsd_disp``
     - 30,024
     - 8,705
     - 0
     - +82.0
   * - ``jsd_eng`` (one of 12)
     - 166,680
     - 29,343
     - 21
     - +11.7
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

Every unit meets the clock alone. The engine's worst path is the child u sum
into ``u_calc.o_s3_child_u[29]`` from ``u_calc.s2_word_gate_r[4]`` (+11.7 ps,
47 cells deep). The unit runs were made on the RTL of this round's merge, with
the engine's changes in. The QR's RTL was still changing on its own branch,
and its row is that of the RTL on the main line, which had not changed since
the LEF was read. The stream interface's RTL is that of its deeper y queue.

``jsd_hbuf`` now registers the QR result before it writes the slot macros,
which adds one cycle to the write and 3,835 registers. Before, the result's
end-of-job bit (``i_qout[4832]``) reached the enable and address of all 18
macros and ``ready_r`` through one AND3 with 36 loads, which the synthesis
report timed unbuffered at -41.6 ps (+462.8 ps in the run without LEF, whose
netlist drove that net from a stronger AND2 cell). Layout buffered that net,
and each of the 326 endpoints that missed in synthesis kept +821.7 ps or more
after the clock tree (section "Synthesis and layout timing").

The whole mm build (``make synth``, with ``SYNTH_THREADS=4``, on the RTL of
this round's merge) has 2,751,845 cells, 522,345 registers and 446 macros,
with a worst slack of -191.5 ps in ``g_engine[1]`` from ``s4_ctx_r[1]`` to
``u_llr.xml_r[8]``. The run did not relax its clock. It took 8 minutes and
9.1 GB (19 minutes for the first run under the LEF settings, on a busier
machine). Per instance:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Registers
     - Macros
     - Worst slack (ps)
   * - ``u_csr``
     - 10,199
     - 1,755
     - 1
     - +608.1
   * - ``u_dma``
     - 32,848
     - 7,512
     - 10
     - +120.0
   * - ``u_hbuf``
     - 26,845
     - 6,079
     - 18
     - +288.9
   * - ``u_qrd``
     - 489,742
     - 112,863
     - 145
     - -77.8
   * - ``u_qhy``
     - 78,598
     - 19,424
     - 8
     - +175.5
   * - ``u_disp``
     - 29,558
     - 8,455
     - 0
     - +430.6
   * - ``g_engine[*].u_eng`` (12)
     - 2,008,595
     - 351,924
     - 252
     - -41.7 to -191.5
   * - ``u_rob``
     - 74,161
     - 14,281
     - 12
     - +149.4
   * - top level
     - 1,299
     - 52
     - 0
     - +180.8

Every instance but the engines and ``u_qrd`` meets the clock in the full run.
Each engine misses by 41.7 to 191.5 ps, against +11.7 ps alone, on these
paths (endpoints that miss, worst slack):

.. list-table::
   :header-rows: 1

   * - Path
     - Instances
     - Endpoints
     - Worst (ps)
   * - Context of S4 into registers of ``jsd_llr`` (``s4_ctx_r`` to
       ``u_llr.key_r`` and ``u_llr.xml_r``)
     - ``g_engine[1]``, ``[3]``
     - 214
     - -191.5
   * - Child u sums into ``u_calc.o_s3_child_u``, from the gates and
       negations of S2 (``u_calc.s2_child_gate_r``, ``s2_u_neg_r``,
       ``s2_ybar_gate_r``, ``s2_word_gate_r``) and from the R read
       (``u_load.u_r.g_macros.rd_row_r``)
     - every engine but ``g_engine[5]``
     - 41
     - -131.9
   * - Cost into the enumerator's level state (``u_calc.o_s4_cost`` to
       ``u_pen.level_r``)
     - ``g_engine[10]``
     - 61
     - -85.5
   * - Parent and cost into the clip level of ``jsd_llr``
       (``s4_parent_r`` and ``u_calc.o_s4_cost`` to ``u_llr.s5_clip_level_r``)
     - ``g_engine[6]``, ``[7]``, ``[11]``
     - 36
     - -74.7
   * - Candidate gates into their parts in ``jsd_llr``
       (``u_llr.s2_cand_gate_r`` to ``u_llr.s3_cand_part_r``)
     - ``g_engine[0]``, ``[8]``
     - 129
     - -69.2
   * - Plus term in ``u_calc`` (``u_calc.s2_neg_r`` to ``u_calc.s3_plus_r``)
     - ``g_engine[0]``, ``[3]``, ``[5]``, ``[6]``, ``[7]``
     - 12
     - -61.5
   * - Level gates into their parts in ``jsd_llr``
       (``u_llr.s2_level_gate_r`` to ``u_llr.s3_level_part_r``)
     - ``g_engine[5]``, ``[9]``
     - 43
     - -35.3
   * - Up level into the enumerator's rank select
       (``s2_up_level_r`` to ``u_pen.sel_rank_i_r``)
     - ``g_engine[8]``
     - 1
     - -1.2
   * - Minus term in ``u_calc`` (``u_calc.s2_minus_diag_r`` to
       ``u_calc.s3_minus_r``)
     - ``g_engine[0]``
     - 1
     - -0.9

``u_qrd`` misses by 77.8 ps at two bits of ``u_load.norm_r`` from
``u_load.partial_r``, a path that keeps +151.3 ps when the unit is
synthesized alone. Without wire loads the engines of this run time at +354.7
to +523.4 ps, so here too the misses come from the wire that the synthesis
report gives each net by the area of the whole netlist (section "Synthesis and
layout timing").

The stream build (``make synth VARIANT=stream``, with ``SYNTH_THREADS=4``)
has 2,762,063 cells, 513,637 registers and 442 macros, with a worst slack of
-314.8 ps in ``g_engine[8]`` from ``u_pen.s2_rank_i_r[2]`` to
``u_pen.s3_step_r[68]``. It took 11 minutes and 9.1 GB, and was made on the
RTL before ``jsd_hbuf`` registered the QR result and before this round's
engine changes. Per instance:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Registers
     - Macros
     - Worst slack (ps)
   * - ``u_csr``
     - 7,509
     - 1,278
     - 1
     - +684.2
   * - ``u_sif``
     - 18,012
     - 4,668
     - 6
     - +246.7
   * - ``u_hbuf``
     - 15,200
     - 2,244
     - 18
     - +396.7
   * - ``u_qrd``
     - 489,747
     - 112,863
     - 145
     - -87.2
   * - ``u_qhy``
     - 79,569
     - 19,424
     - 8
     - +225.4
   * - ``u_disp``
     - 29,016
     - 8,318
     - 0
     - +186.0
   * - ``g_engine[*].u_eng`` (12)
     - 2,046,305
     - 350,508
     - 252
     - -133.6 to -314.8
   * - ``u_rob``
     - 75,004
     - 14,282
     - 12
     - +165.6
   * - top level
     - 1,701
     - 52
     - 0
     - +232.0

The engines miss by 133.6 to 314.8 ps on the same kinds of path as in the mm
build, and ``g_engine[7]`` on the context into the key of ``jsd_llr``
(``s4_ctx_r`` to ``u_llr.key_r``). ``u_qrd`` misses by 87.2 ps in this run,
from ``u_load.partial_r`` to ``u_load.norm_r``, a path that keeps +151.3 ps
when the unit is synthesized alone.

Layout results
--------------

Each unit was laid out alone with ``make pnr UNIT=...`` (``VARIANT=stream``
for ``jsd_sif``), with 3 cores each and at most two units at a time. Cells are
counted after layout without fillers and taps, and macros are counted among
them. Slacks are in ps, setup and hold at each corner.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (macros)
     - Die (um²)
     - Nets routed
     - Router violations
     - WC setup / hold
     - BC setup / hold
     - Time (s)
     - Result
   * - ``jsd_csr``
     - 9,829 (1)
     - 21,318
     - 10,373 of 10,373
     - 0
     - 281.6 / 44.5
     - 393.9 / 24.4
     - 525
     - passed
   * - ``jsd_disp``
     - 34,797 (0)
     - 12,047
     - 37,086 of 37,086
     - 0
     - 99.2 / 26.9
     - 309.3 / 15.5
     - 501
     - passed
   * - ``jsd_dma``
     - not reported
     - 39,744
     - not all
     - 1,183
     - not reported
     - not reported
     - 1,379 (to the failure)
     - failed, router violations and unrouted nets
   * - ``jsd_eng`` (one of 12)
     - 188,030 (21)
     - 116,357
     - 195,856 of 195,856
     - 0
     - 242.8 / 30.2
     - 360.3 / 9.9
     - 1,600
     - passed
   * - ``jsd_hbuf``
     - 26,204 (18)
     - 117,121
     - 34,253 of 34,253
     - 0
     - 462.9 / 41.8
     - 1,054.2 / 3.0
     - 2,235
     - passed
   * - ``jsd_qhy``
     - 82,330 (8)
     - 63,298
     - 91,019 of 91,019
     - 0
     - 508.3 / 22.8
     - 1,119.3 / 6.0
     - 243
     - passed
   * - ``jsd_rob``
     - not reported
     - 66,914
     - not reported
     - 854
     - not reported
     - not reported
     - 2,155 (to the failure)
     - failed, router violations
   * - ``jsd_sif`` (stream)
     - 20,746 (8)
     - 24,562
     - 21,555 of 21,555
     - 0
     - 313.7 / 42.3
     - 408.2 / 13.5
     - 794
     - passed

The engine meets the clock in layout although it misses by 183.8 ps in
synthesis. Its worst path at WC runs from the reset input to
``o_res_valid``, and its worst path between registers has 250.2 ps of
slack. The layout's timer already gave +293.2 ps on the synthesized netlist
after floorplanning, before any repair and without wires, and +352.7 ps on
the path that synthesis reports worst (``s3_child_recip_r[14]`` to
``u_slice.s4_prod_r[31]``). The routed design, with extracted wires, keeps
+242.8 ps. We have not found the cause of the gap between the two timers.
Until we do, the synthesis figure stands as the engine's known miss.

``jsd_dma`` and ``jsd_rob`` did not route clean, and both fail in the same
way. The macro placer set their register-file macros side by side with
channels of 2 to 5 um between them, while these macros have their pins
along a long side. Nearly all router violations lie in those channels and on
M4, the macros' pin layer, and 60 to 65 % of them touch the power grid.
Global routing saw no congestion there (at most 7.8 % use on any layer of
``jsd_dma``).

- ``jsd_dma`` ended detailed routing with 1,183 violations (587 metal
  spacing, 52 shorts) and unrouted nets, so the flow stopped. After global
  routing the flow's own worst setup and hold slacks were 313.5 ps and
  15.5 ps.
- ``jsd_rob`` ended with 854 violations (426 metal spacing, 74 shorts) in an
  area of about 60 by 40 um at the middle of the core. Extraction then
  refused the shorts, so the final report and its corner slacks were not
  written. After global routing the flow's own worst slacks were 556.6 ps
  and 11.1 ps.

We tried ``jsd_dma`` once more with a macro halo of 6 um in place of 2 um,
as a command-line setting and not in the config. The channels grew to about
6.6 um and the violations fell to 361, all on and around the one macro
that sits 4.8 um from the core edge. The same setting on ``jsd_rob`` passed
(``make pnr UNIT=jsd_rob`` with ``MACRO_PLACE_HALO="6 6"`` added to
``LAYOUT_TOOL_ARGS``, 965 s):

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (macros)
     - Die (um²)
     - Nets routed
     - Router violations
     - WC setup / hold
     - BC setup / hold
   * - ``jsd_rob``, halo 6 um
     - 84,705 (12)
     - 66,914
     - 96,181 of 96,181
     - 0
     - 555.2 / 24.7
     - 1,142.9 / 1.8

A third try of ``jsd_dma``, with the 6 um halo and a core utilization of
25 % in place of 30 %, ended with 451 violations, nearly all on M4 beside a
column of four macros placed against the left core edge. In both failing
tries of ``jsd_dma`` the violations sit at macros that touch or nearly touch
the core edge, so the placement of those macros, not the halo alone, is the
next thing to change.

The config keeps its halo of 2 um, because the wider halo does not yet bring
``jsd_dma`` through and the units that passed were laid out with 2 um.

The times are wall-clock on a shared machine with 8 cores, whose load
average ranged from about 4 to 87 during these runs, so they compare poorly
between units. ``jsd_qhy`` ran on a nearly idle machine, ``jsd_hbuf`` and
``jsd_rob`` under the heaviest load.

``jsd_hbuf`` missed hold by 306.8 ps (WC) and 137.5 ps (BC) before the port
delays took the reference register and the tree got its skew bound. Its
tree then reached the macros 213 to 518 ps after the clock pin, while most
registers were clocked at about 500 ps. With the bound the tree spans 311
to 359 ps, and hold repair closed every path with 3,281 buffers in the clock
tree step and 1,683 after global routing. Before, it had stopped at its
limit of about 5,900 buffers.

The layouts above were made from the RTL as it stood before this round's
timing changes to ``jsd_eng``, ``jsd_csr``, ``jsd_rob``, ``jsd_qhy``,
``jsd_hbuf`` and the reset copies of ``jsd_top``. Those units have not been
laid out again since.

Synthesis and layout timing
---------------------------

Synthesis and layout disagreed by several hundred picoseconds, in both
directions. In earlier runs the engine missed by 183.8 ps in synthesis and met
by 242.8 ps when routed, and the QR met by 78.5 ps in synthesis and missed by
462.3 ps after global routing. We traced the gap on four units under the LEF
settings above. Each was synthesized with ``make synth-units`` and its netlist
laid out by the stock flow with the committed config, as ``make pnr`` runs it,
on 2 cores: ``jsd_csr`` to the end and the other three to global routing.
``jsd_eng`` and ``jsd_hbuf`` were measured on their RTL before this round's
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

Each line is a ``make pnr-equiv`` run (``NETLIST=synth`` for the
synthesized netlist). Times are wall-clock under a load average of 30 to 70.
Every proof treats the x of a default branch in the RTL as a don't-care,
and pairs registers by their function (``mode: replace``), so the RTL may
start in any state. Both are stated in each result line.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesized netlist
     - Routed netlist
   * - ``jsd_csr``
     - proved, 31 s
     - proved, 41 to 88 s
   * - ``jsd_hbuf``
     - proved, 25 s
     - proved, 7 to 30 s
   * - ``jsd_dma``
     - proved, 116 s
     - proved, 31 s (a routed netlist of a failed layout)
   * - ``jsd_qhy``
     - proved, 242 s
     - proved, 228 s
   * - ``jsd_rob``
     - proved, 237 s
     - not run, no routed netlist
   * - ``jsd_disp``
     - proved, 103 s
     - proved, 20 s
   * - ``jsd_eng``
     - proved, 2,120 s
     - not finished, stopped after 780 s
   * - ``jsd_qrd``
     - not proved, budget ran out at 3,611 s
     - not run, no routed netlist

``jsd_qrd`` proves in 732 s when it is synthesized with ``SYNTH_PROVABLE=1``,
which leaves out the rewrites that are hardest to prove, but its worst
slack alone then drops from +78.5 ps to -104.6 ps. No target sets it.

``make pnr-netlist`` passed: the one-engine top (846,503 cells, 190,708
registers, synthesized in about 1,600 s) ran ``back_to_back`` in 31 s and
the reset check in 5 to 33 s. ``make pnr-netlist VARIANT=stream`` passed on
the stream top with the 64-entry y queue: the one-engine top (834,915
cells, 191,060 registers, synthesized in 282 s with 3 threads) ran
``back_to_back`` in 22 s, with the same 1,002 cycles, 34 vectors and worst
latencies as the RTL, and the reset check in 6 s, with all 7 control
outputs known. ``make pnr UNIT=jsd_csr`` passed end to end.
The equivalence results and the netlist test were run on the RTL of this
round before the timing changes were merged, so they too predate those
changes.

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
- Layout of the units changed in this round's timing work, and the routed
  equivalence of ``jsd_rob``, ``jsd_eng`` and ``jsd_qrd``.
- A passing layout of ``jsd_dma``.
- Hold timing in synthesis, which the synthesis tool does not check. Hold is
  only timed in layout.
- ``make synth VARIANT=stream``.
