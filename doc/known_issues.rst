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
* ``make coverage`` is not written. ``make formal`` and ``make mutants``
  are outside CI, and the SymbiYosys proofs cover only a part of the
  properties planned in ``doc/formal.rst``.
* No test in the list starts from a random initial state. Runs from a
  random state were made by hand on several unit and top-level tests and
  passed.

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
