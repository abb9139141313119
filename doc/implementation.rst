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
unit alone, or those named by ``UNIT``, and hands its netlist to the stock
OpenROAD-flow-scripts as ``SYNTH_NETLIST_FILES``. ``FLOW_HOME`` must name the
flow's folder. The config reads only the macros that the netlist instantiates,
places them with a halo of 2 um, and times the design at the WC and BC
corners. A hook at the end of the flow (``syn/layout/report_corners.tcl``)
writes the setup and hold slack of each corner and counts signal nets that
have no wire. ``syn/layout/check_layout.py`` then fails the unit on any router
violation, unrouted net or negative slack.

``make pnr`` still ends in failure after the layout checks, because the
equivalence check of the routed netlists and the netlist test in the simulator
are not written yet.

Note that each macro has a single Liberty view, which the config reads for
both corners, so the macros are timed the same at WC and BC.

Results
-------

The figures come from runs on the RTL as it stood in the tree during the
runs. Units were still changing, and the full run read the RTL some minutes
before the unit runs, so a unit can differ between the two tables and a new
run will move them.

Each unit alone (``make synth-units``):

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Macros
     - Worst slack (ps)
     - Layout estimate (ps)
   * - ``jsd_csr``
     - 9,390
     - 1,606
     - 1
     - -84.1
     - 32.7
   * - ``jsd_dma``
     - 28,104
     - 6,133
     - 8
     - -195.7
     - 5.9
   * - ``jsd_hbuf``
     - 12,335
     - 2,242
     - 18
     - 4.7
     - 178.5
   * - ``jsd_qrd``
     - 848,098
     - 144,233
     - 120
     - -676.4
     - 28.0
   * - ``jsd_qhy``
     - 69,595
     - 16,103
     - 8
     - -233.1
     - 5.4
   * - ``jsd_disp``
     - 29,935
     - 8,649
     - 0
     - -143.3
     - 8.0
   * - ``jsd_eng`` (one of 12)
     - 171,736
     - 26,188
     - 10
     - -351.1
     - 46.3
   * - ``jsd_rob``
     - 68,546
     - 11,767
     - 12
     - 28.5
     - 37.7

The whole mm build (``make synth``) has 3,232,660 cells, 551,016 registers
and 287 macros, with a worst slack of -971.9 ps. The synthesis tool's layout
estimate gives 22.2 ps. Per instance:

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Registers
     - Macros
     - Worst slack (ps)
   * - ``u_csr``
     - 9,406
     - 1,606
     - 1
     - -51.1
   * - ``u_dma``
     - 27,215
     - 6,133
     - 8
     - -116.0
   * - ``u_hbuf``
     - 11,092
     - 2,241
     - 18
     - 22.8
   * - ``u_qrd``
     - 833,321
     - 144,233
     - 120
     - -566.1
   * - ``u_qhy``
     - 69,890
     - 16,085
     - 8
     - -257.9
   * - ``u_disp``
     - 29,974
     - 8,630
     - 0
     - 347.7
   * - ``g_engine[*].u_eng`` (12)
     - 2,181,244
     - 360,360
     - 120
     - -579.5 to -971.9
   * - ``u_rob``
     - 68,342
     - 11,696
     - 12
     - -150.9
   * - top level
     - 2,176
     - 32
     - 0
     - 261.1

A unit's slack differs between the two runs. Alone, its ports carry the SDC's
delays, and in the full run they face the neighboring unit's logic. The
engines are slower in the full run than ``jsd_eng`` alone, by 230 to 620 ps,
and we have not yet found why.

Failing paths
-------------

These paths miss 2,778 ps at the slow corner in the unit runs. Depth counts
the cells after the launching register. Paths that start at a port carry the
SDC's input delay of 40% of the period, which stands for the other unit's
logic when the unit is alone.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Slack (ps)
     - Depth
   * - ``jsd_qrd``
     - ``g_step[2].u_step.g_layer[2].u_layer.col_r[0][139]``
     - ``g_step[2].u_step.g_layer[2].u_layer.col_r[1][54]``
     - -676.4
     - 58
   * - ``jsd_eng``
     - ``issue_ctx_r[1]``
     - ``s2_pair_r[5]``
     - -351.1
     - 55
   * - ``jsd_eng``
     - ``s4_ctx_r[1]``
     - ``slice_est_r[26]``
     - -338.6
     - 52
   * - ``jsd_qhy``
     - ``u_clip.s9_recip_r[2]``
     - ``u_clip.s10_g_r[44]``
     - -233.1
     - 56
   * - ``jsd_qhy``
     - ``u_clip.s11_sigma_r[2]``
     - ``u_clip.s12_q1s_r[41]``
     - -147.0
     - 48
   * - ``jsd_dma``
     - ``i_chunk[136]``
     - ``u_wr.wptr_r[39]``
     - -195.7
     - 33
   * - ``jsd_disp``
     - ``u_wait_fifo.g_flops.rd_ptr_r[1]``
     - ``u_adm.bound3_r[14]``
     - -143.3
     - 42
   * - ``jsd_csr``
     - ``i_perf_busy[0]``
     - ``busy_r[41]``
     - -84.1
     - 35
   * - ``jsd_csr``
     - ``i_perf_busy[0]``
     - ``busy_r[40]``
     - -52.6
     - 34

Notes on them, from the path reports and the RTL lines they end at:

- ``jsd_qrd``: the path runs through 26 full adders in one cycle, and three
  nets on it drive 36 to 43 loads (130 to 260 ps each).
- ``jsd_eng``: ``s2_pair_r`` is 55 cells from ``issue_ctx_r``, and the
  write of ``slice_est_r`` is indexed by ``s4_ctx_r`` in the same stage.
- ``jsd_qhy``: ``s10_g_r`` and ``s12_q1s_r`` each take a full multiply in one
  stage.
- ``jsd_dma``: ``wptr_r`` adds the chunk's byte count to the pointer in the
  cycle that the chunk arrives.
- ``jsd_disp``: the head of the wait FIFO goes through a compare, an add, a
  saturation and a subtract of 3 into ``bound3_r`` in one cycle.
- ``jsd_csr``: the 64-bit busy counter adds the engine count from the input
  port in one cycle.

In the full run (``make synth``) the worst paths are all in the engines, from
``issue_ctx_r`` to ``s2_pair_r`` (-971.9 ps at a depth of 55 in
``g_engine[8]``) and from ``s4_child_r`` to ``slice_est_r``. The worst in
``u_qrd`` runs from ``g_step[1].u_step.side_r[16][40]`` to
``g_step[1].u_step.g_layer[1].u_layer.col_r[5][111]`` (-566.1 ps), in
``u_rob`` from ``u_scale.s3_meta_r[129]`` to ``u_scale.s4_prod_r[14][39]``
(-150.9 ps), and in ``u_dma`` from ``u_hfetch.alloc_beats_r[0]`` to
``u_hfetch.credits_r[7]`` (-116.0 ps).

Layout results
--------------

We laid out two units with ``make pnr UNIT=...``, one with a single macro and
one with 18.

.. list-table::
   :header-rows: 1

   * - Unit
     - ``jsd_csr``
     - ``jsd_hbuf``
   * - Cells after layout (macros)
     - 11,592 (1)
     - 42,059 (18)
   * - Die area (um²)
     - 21,380
     - 117,121
   * - Nets routed
     - all
     - all
   * - Router violations
     - 0
     - 0
   * - WC setup / hold slack (ps)
     - 268.3 / 65.4
     - 624.4 / -306.8
   * - BC setup / hold slack (ps)
     - 390.4 / 24.1
     - 1,077.9 / -137.5
   * - Layout time (s)
     - 142
     - 406
   * - Result
     - passed
     - failed, hold

The times are wall-clock on a shared machine with 8 cores. An earlier run of
``jsd_csr`` with a 2 um core margin also passed, and took 854 s under heavy
load.

``jsd_hbuf`` misses hold at both corners on paths from its input ports into the
data pins of the macros. The clock reaches those macros about 480 ps after the
port, through a deep tree, while the SDC lets an input change 139 ps after the
edge. Hold repair stopped at its limit after 5,837 buffers. In the full design
these ports are driven from other units on the same clock tree, so the miss
may be smaller there, but it stands as a failure until the unit closes with
its own constraints.

The first two tries of ``jsd_hbuf`` stopped in global routing. Its macros sat
against the core edge, and the port channel beside them was too narrow for its
buses (4,711 nets over 3,588 tracks with a 2 um core margin, 3,117 over 2,480
with 12 um). The config now gives units with macros a 25 um margin.

Not run
-------

- Layout of every unit but ``jsd_csr`` and ``jsd_hbuf``. ``jsd_qrd`` and
  ``jsd_eng`` are each far larger than the units we laid out.
- Equivalence of any netlist with its RTL, and the netlist test and reset
  check in the simulator. ``make pnr`` fails for this reason.
- Hold timing in synthesis, which the synthesis tool does not check. Hold is
  only timed in layout.
- The stream build, whose interface unit is not written yet.
