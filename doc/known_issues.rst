Known issues
============

Each line is a missed target, a feature not built yet, a failing test or a
weakness found by reasoning or review, with its reason. Figures name the
make target that measured them.

Targets missed
--------------

* Timing at 360 MHz is not met at the slow corner. ``make synth`` reports
  a worst setup slack of -971.9 ps over the full mm build, with the
  engines worst when synthesized together. Alone (``make synth-units``),
  ``jsd_csr`` is at -84.1 ps, ``jsd_dma`` -195.7 ps, ``jsd_qrd``
  -676.4 ps, ``jsd_qhy`` -233.1 ps, ``jsd_disp`` -143.3 ps and ``jsd_eng``
  -351.1 ps, while ``jsd_hbuf`` (+4.7 ps) and ``jsd_rob`` (+28.5 ps) meet
  it. The failing paths are listed in ``doc/implementation.rst``. They are
  multiplies followed by adds in one stage (``jsd_qhy`` clip pipeline),
  the pair select and slice estimate of the engine, the 26-adder chain of
  a QR rotation layer, and 64-bit counter adds fed from ports. This is
  the first timing run of the design.
* ``make pnr`` fails. Only ``jsd_csr`` has been laid out clean. ``jsd_hbuf``
  routes but misses hold by 306.8 ps at the slow corner, on paths from its
  input ports to macro data pins, because the macros' clock arrives late
  against the input delay of the SDC. The other units have not been laid
  out. Equivalence of routed netlists and the netlist simulation are not
  written yet.
* The accuracy target (unclipped LLRs within 1 LSB of the floating-point
  exhaustive max-log reference on 99% of bits) is measured on the model
  only (``make test TESTS=model_llr_accuracy``: 100%). The RTL matches the
  model byte for byte in every top-level test, but the accuracy sweep has
  not been run through the RTL.

Features not built yet
----------------------

* The stream build. Its interface unit ``jsd_sif`` is not written, so
  ``rtl/jsd_stream.f`` does not build and ``make lint``, ``make elab`` and
  ``make test VARIANT=stream`` skip it. Its utilization figure, which the
  design review expects to be ingress-limited, is not measured.
* ``make coverage`` is not written.
* ``make formal`` runs outside CI. The pair enumerator has full proofs.
  The radius (depth 12), the reorder buffer (depth 16) and dispatch
  (depth 18) have bounded proofs only, the full radius proof did not close
  in 26 minutes, and ``jsd_csr`` has no proof. Release exactly once is
  proved as no early, duplicate or out-of-order release, without
  liveness.

Mutants
-------

``make mutants`` (in CI) kills 19 of the 30 mutants of
``dv/mutants/mutants.rst``. One survivor is waived and ten are listed here
until each has a test or a proof of equivalence. The miter jobs of
``make mutants_equiv`` decided none of them within their time limit.

* M21 (``jsd_disp``) is waived. It changes the reset value of the trace
  subcarrier field, which the specification defines only while
  ``o_trc_disp_valid`` is high.
* M02 (``jsd_disp_adm``) is observably different. It needs all 64 reorder
  buffer entries allocated behind an unbounded vector, after which bounded
  vectors are never admitted. No test reaches that state yet.
* M10 (``jsd_rob_scale``) reads as different for hard output with an odd
  nt, but ``top_workload_3x3_64`` (nt = 3, hard) did not catch it either.
* M05 (``jsd_rob_prep``), M07 (``jsd_hbuf_stage``), M08 (``jsd_qhy``), M12
  (``jsd_eng``), M18 (``jsd_csr``), M27 (``jsd_llr``) and M29
  (``jsd_eng_res``) are equivalent at their unit's ports by reading. The
  arguments are in ``dv/mutants/equiv/README.rst`` and the tool proofs
  are undecided.
* M31 (``jsd_dma_hfetch``), drawn to replace M22 whose line was rewritten,
  is not yet classified.

Weaknesses
----------

* ``jsd_qrd`` is large: about 848,000 cells and 144,000 registers alone
  (``make synth-units UNIT=jsd_qrd``). Every column step is sized for eight
  rows, so small matrices leave most of it idle.
* ``jsd_eng`` keeps the counter-hypothesis metrics of every bit (9,216 bits
  per engine) in flops, as the plan allows, and about 26,000 registers per
  engine in all.
* The engine reads its R column RAM with an address that comes straight
  from the S1 level choice. This path has not been timed.
* The admission check in ``jsd_disp`` does not charge the output time of
  end markers (one chunk per job), because the reorder buffer gives them no
  release pulse. It also assumes that a result reaches the reorder buffer
  within 4 x budget + 32 cycles of its grant, which result-bus contention
  from 12 engines with 6-beat results could exceed.
* ``jsd_dma`` holds at most four jobs between launch and retirement, so
  runs of very small jobs are rate-limited. Each read stream is limited to
  its share of 128 buffered beats, so a stream alone keeps at most 8 bursts
  in flight.
* ``jsd_qhy`` keeps one Q^H request outstanding. At reuse 1 every vector
  waits for a round trip to the channel store. The utilization target is
  specified at reuse 4 only.
* The QR latency is up to 227 cycles for a 4x4 matrix and 438 for an 8x8.
  The y buffer holds 32 vectors, which may not hide that latency at every
  operating point other than the specified one.
* Top-level tests are not run on Verilator in CI, because one build of the
  whole block takes about 55 minutes there.
