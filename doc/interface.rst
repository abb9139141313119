Jungfrau-SD interface specification
===================================

Jungfrau-SD detects up to eight spatial streams received on up to eight
antennas. For every subcarrier it takes a channel matrix H and a received
vector y, runs a sorted QR decomposition, and searches the resulting tree
depth first with one node pair (the real and imaginary layer of one stream)
per visit. It returns max-log LLRs or hard symbol indices with the final
metric. The block has one clock (``i_clk``, 360 MHz) and one synchronous
active-low reset (``i_rst_n``).

This document fixes everything that is seen at the ports and registers. A
reference model written from it alone must reproduce every output byte,
every status word and every interrupt of the block. Where a behaviour is
free, the document says so.

There are two builds. They differ only in the data mover and its ports.

* The **mm** build reads H and y from memory and writes results to memory
  through an AXI4 master (128-bit data).
* The **stream** build takes H, y and 1/σ² as AXI4-Stream beats (64-bit)
  and sends results as an AXI4-Stream of bytes.

Both have the same APB4 register port, interrupt and trace port.

Overview of a job
-----------------

A job is described by one 256-bit descriptor in a 64-entry ring held inside
the block. Firmware writes the descriptor through the ring window, then
advances the producer index (the doorbell). The block checks the
descriptor, moves the data, detects every subcarrier and retires the job
in ring order, setting its status word and, if asked, the interrupt.

A job has ``nsc`` vectors (subcarriers 0 to ``nsc``-1). Every ``reuse``
consecutive subcarriers share one channel matrix, so a job has
G = ceil(nsc/reuse) matrices and group g holds subcarriers g*reuse to
min(nsc, (g+1)*reuse)-1. The last group may be short.

Ports
-----

Common ports
~~~~~~~~~~~~

====================  ===  =====  ==========================================
port                  dir  width  function
====================  ===  =====  ==========================================
``i_clk``             in   1      clock, 360 MHz
``i_rst_n``           in   1      synchronous reset, active low
``i_apb_psel``        in   1      APB4 select
``i_apb_penable``     in   1      APB4 enable
``i_apb_pwrite``      in   1      APB4 write
``i_apb_paddr``       in   12     APB4 byte address
``i_apb_pwdata``      in   32     APB4 write data
``i_apb_pstrb``       in   4      APB4 byte strobes
``i_apb_pprot``       in   3      APB4 protection (ignored)
``o_apb_pready``      out  1      APB4 ready
``o_apb_prdata``      out  32     APB4 read data
``o_apb_pslverr``     out  1      APB4 error
``o_irq``             out  1      level interrupt
``o_trc_disp_valid``  out  1      a vector was dispatched this cycle
``o_trc_disp_job``    out  6      its ring index
``o_trc_disp_sc``     out  16     its subcarrier
``o_trc_rel_valid``   out  1      a vector was released this cycle
``o_trc_rel_job``     out  6      its ring index
``o_trc_rel_sc``      out  16     its subcarrier
====================  ===  =====  ==========================================

The trace port is for test and debug. ``o_trc_disp_valid`` pulses for one
cycle when a vector is granted to a search context (its dispatch), and
``o_trc_rel_valid`` pulses when the reorder buffer releases its result to
the data mover (the vector leaves). Vectors of a killed job are traced
too. Only one vector is dispatched and one released per cycle.

mm build ports
~~~~~~~~~~~~~~

All AXI signals follow AXI4. Address width is 40 bits, data 128 bits, ID 4
bits. Only INCR bursts of 16-byte beats (``AxSIZE`` = 4) are issued, with
``AxLEN`` from 0 to 15, never crossing a 4 KB boundary.

=====================  ===  =====  ========================================
port                   dir  width  function
=====================  ===  =====  ========================================
``o_axi_arvalid``      out  1      read address valid
``i_axi_arready``      in   1      read address ready
``o_axi_arid``         out  4      0 for H reads, 1 for y reads
``o_axi_araddr``       out  40     16-byte aligned
``o_axi_arlen``        out  8      beats minus one, at most 15
``o_axi_arsize``       out  3      always 4
``o_axi_arburst``      out  2      always INCR (1)
``o_axi_arcache``      out  4      always 4'b0011
``o_axi_arprot``       out  3      always 3'b000
``i_axi_rvalid``       in   1      read data valid
``o_axi_rready``       out  1      read data ready
``i_axi_rid``          in   4      read ID
``i_axi_rdata``        in   128    read data
``i_axi_rresp``        in   2      OKAY, EXOKAY, SLVERR or DECERR
``i_axi_rlast``        in   1      last beat of a burst
``o_axi_awvalid``      out  1      write address valid
``i_axi_awready``      in   1      write address ready
``o_axi_awid``         out  4      always 2
``o_axi_awaddr``       out  40     16-byte aligned
``o_axi_awlen``        out  8      beats minus one, at most 15
``o_axi_awsize``       out  3      always 4
``o_axi_awburst``      out  2      always INCR (1)
``o_axi_awcache``      out  4      always 4'b0011
``o_axi_awprot``       out  3      always 3'b000
``o_axi_wvalid``       out  1      write data valid
``i_axi_wready``       in   1      write data ready
``o_axi_wdata``        out  128    write data
``o_axi_wstrb``        out  16     byte strobes
``o_axi_wlast``        out  1      last beat of a burst
``i_axi_bvalid``       in   1      write response valid
``o_axi_bready``       out  1      write response ready
``i_axi_bid``          in   4      write ID
``i_axi_bresp``        in   2      write response
=====================  ===  =====  ========================================

At most 16 read bursts (H and y together) and at most 16 write bursts are
outstanding. The block accepts read data and write responses in any
interleaving that AXI4 allows between the two read IDs. It issues write
data in address order, and only for bursts whose address it has sent or
sends in the same cycle.

stream build ports
~~~~~~~~~~~~~~~~~~

======================  ===  =====  =======================================
port                    dir  width  function
======================  ===  =====  =======================================
``i_s_axis_tvalid``     in   1      input beat valid
``o_s_axis_tready``     out  1      input beat ready
``i_s_axis_tdata``      in   64     two 32-bit words (word 0 in [31:0])
``i_s_axis_tuser``      in   18     [15:0] subcarrier, [17:16] kind
``i_s_axis_tlast``      in   1      last beat of the job's input
``o_m_axis_tvalid``     out  1      output beat valid
``i_m_axis_tready``     in   1      output beat ready
``o_m_axis_tdata``      out  64     output bytes, byte 0 in [7:0]
``o_m_axis_tkeep``      out  8      byte qualifiers
``o_m_axis_tuser``      out  6      ring index of the job
``o_m_axis_tlast``      out  1      last beat of the job's output
======================  ===  =====  =======================================

Reset behaviour
~~~~~~~~~~~~~~~

While ``i_rst_n`` is low every output valid and every output ready of the
AXI and AXI-Stream ports is low, ``o_apb_pready`` is low, ``o_irq`` is low
and both trace valids are low. No transfer is accepted in reset. An APB
access that has not completed when ``i_rst_n`` is first sampled low never
completes, and a write that did not complete changes no register and no
descriptor word. An access whose setup phase falls in reset never
completes either. In the first cycle after ``i_rst_n`` is sampled high the
APB port accepts an access and completes it with the reset values of the
registers. The AXI and AXI-Stream ports complete no transfer at the first
rising edge that samples ``i_rst_n`` high, and their valids and readies
stay low in the cycle before that edge.

Reset clears all control state: the ring indices, every job and its
status words, the interrupt status and enable, the performance counters,
and every queue inside the block. Descriptor ring contents are not reset,
so a descriptor must be written before it is rung.

The block has one clock domain, so a reset always resets the whole block.
In the mm build the block does not track bursts that were outstanding when
reset was asserted. ``i_rst_n`` must therefore be asserted together with
the reset of the AXI path it is attached to, which cancels every
outstanding burst. A reset of the block alone is allowed only when it is
idle (``STATUS.BUSY`` = 0), which firmware reaches by setting
``CTRL.ENABLE``, writing ``ABORT`` and waiting. In the stream build the
input and output streams must be reset or drained with the block for the
same reason.

Registers
---------

All registers are 32 bits at word-aligned byte addresses. Reads of
unmapped addresses return 0 with ``PSLVERR`` = 1. Writes to unmapped
addresses are ignored with ``PSLVERR`` = 1. Writes to read-only registers
are ignored without error. ``PADDR[1:0]`` are ignored at every address.
Bits outside a register's fields read 0, and writes to them are ignored.
``PSTRB`` is honoured only in the ring window. Elsewhere a write with any
strobe low is ignored without error. A register read returns its value at
the cycle in which ``PREADY`` is high, before any update made in that
cycle. An access completes in two or more cycles (setup and access phase).
Ring window accesses take one wait state, and more while the block reads a
descriptor.

======  ===============  ====  ============================================
offset  name             type  contents
======  ===============  ====  ============================================
0x000   ``ID``           RO    0x4A534400
0x004   ``VERSION``      RO    [15:0] version 0x0101, [16] build (0 mm,
                               1 stream), [23:20] log2 of engines rounded
                               up, [31:24] number of engines
0x008   ``CTRL``         RW    [0] ``ENABLE``: jobs are launched only while
                               set (reset 0)
0x00C   ``STATUS``       RO    [0] ``BUSY``: a rung job has not retired,
                               [1] ``FULL``: 64 jobs rung and not retired
0x010   ``PROD_IDX``     RW    [6:0] producer index (doorbell)
0x014   ``CONS_IDX``     RO    [6:0] consumer index
0x018   ``ABORT``        WO    write 1 to bit 0 to abort, reads 0
0x01C   ``LAST_STAT``    RO    status word of the most recently retired job
0x020   ``IRQ_STATUS``   W1C   [0] ``DONE``, [1] ``ERROR``, [2] ``SINGULAR``
0x024   ``IRQ_ENABLE``   RW    same bits, reset 0
0x030   ``PERF_CTRL``    RW    [0] ``EN`` (reset 0), [1] ``CLEAR`` (write 1,
                               reads 0)
0x034   ``CYCLES_LO``    RO    cycles counted while ``EN``, bits [31:0]
0x038   ``CYCLES_HI``    RO    bits [63:32]
0x03C   ``BUSY_LO``      RO    engine busy slots, bits [31:0]
0x040   ``BUSY_HI``      RO    bits [63:32]
0x044   ``PAIRS_LO``     RO    visited node pairs, bits [31:0]
0x048   ``PAIRS_HI``     RO    bits [63:32]
0x04C   ``VECTORS``      RO    vectors released
0x400   ``JOB_STAT[n]``  RO    status word of ring entry n, at 0x400 + 4n
0x800   ``RING[n][w]``   RW    descriptor word w of entry n, at
                               0x800 + 32n + 4w
======  ===============  ====  ============================================

Ring indices
~~~~~~~~~~~~

``PROD_IDX`` and ``CONS_IDX`` count modulo 128. Bits [5:0] are the ring
entry and bit 6 is the wrap bit. Entries from ``CONS_IDX`` up to but not
including ``PROD_IDX`` are rung. The ring is empty when the two are equal
and full when they differ only in bit 6. Firmware advances ``PROD_IDX`` by
writing it. A write is taken when the new value is not behind the current
one and leaves at most 64 entries rung, that is when (new - ``CONS_IDX``)
mod 128 is at most 64 and not below (``PROD_IDX`` - ``CONS_IDX``) mod 128.
Any other write is ignored with ``PSLVERR`` = 1. Writing the current value
does nothing.

Rung jobs are launched in ring order while ``CTRL.ENABLE`` is set, one
after another without waiting for the previous job to retire. They retire
in ring order. ``CONS_IDX`` advances by one at every retirement.

Status words
~~~~~~~~~~~~

==========  ================================================================
bits        meaning
==========  ================================================================
[5:0]       ring entry of the job
[8]         ``DONE``: the job has retired
[9]         ``ABORTED``: killed by an abort
[10]        ``BAD_DESC``: the descriptor failed a check and moved no data
[11]        ``SINGULAR``: a channel column of the job was near zero
[12]        ``BUS_ERR``: an AXI error response or a malformed stream record
==========  ================================================================

``JOB_STAT[n]`` is cleared when a ``PROD_IDX`` write rings entry n and is
written when job n retires. ``LAST_STAT`` is written at every retirement.
A job has at most one of ``ABORTED``, ``BAD_DESC`` and ``BUS_ERR``. The
first cause that kills a job is the one reported. ``SINGULAR`` is reported
only for a job that was not killed. A job with a bad descriptor that is also
aborted retires with either ``BAD_DESC`` or ``ABORTED``, depending on whether
the block had read its descriptor before the abort. Either way it moves no
data.

Interrupts
~~~~~~~~~~

At the retirement of a job, ``IRQ_STATUS.DONE`` is set if the job's
descriptor asked for an interrupt, ``ERROR`` is set if the job retired with
``ABORTED``, ``BAD_DESC`` or ``BUS_ERR`` (whatever its request bit), and
``SINGULAR`` is set if it retired with ``SINGULAR``. Writing 1 clears a bit.
A set and a clear in the same cycle leave the bit set. ``o_irq`` is the OR of
``IRQ_STATUS & IRQ_ENABLE``, registered.

Performance counters
~~~~~~~~~~~~~~~~~~~~

The counters count while ``PERF_CTRL.EN`` is set and are cleared by writing
``CLEAR``. A ``PERF_CTRL`` write takes effect at the edge that completes
it. The counters count every cycle after a write that sets ``EN``, up to
and including the cycle of the write that clears it. ``CLEAR`` sets them to
0 at that edge, so a count in that cycle is lost. ``CYCLES`` counts clock
cycles. ``BUSY`` adds, every cycle, the number of engines whose issue slot
in that cycle belongs to a context that holds a vector under search.
``PAIRS`` counts visited node pairs (a look-ahead probe is not a visit),
and ``VECTORS`` counts released vectors. Engine utilization over a window
is ``BUSY / (CYCLES x NUM_ENGINES)``. Reading a ``_LO`` half captures the
matching ``_HI`` half, so a ``_LO`` then ``_HI`` read pair is consistent.

Abort
~~~~~

Writing 1 to ``ABORT`` kills every job that is rung and not yet retired at
that cycle, launched or not. Each such job retires in order with
``ABORTED`` and moves no further data. Jobs rung by a later ``PROD_IDX``
write run normally. A job that retires in the same cycle as the abort write
retires with its own outcome. ``ABORT`` does not wait: firmware polls
``STATUS.BUSY`` or ``CONS_IDX``. A killed job that was not launched retires
only after its launch, so while ``CTRL.ENABLE`` is 0 such a job stays
rung and the block does not become idle.

Concurrent events
~~~~~~~~~~~~~~~~~

=============================================  ============================
events                                         outcome
=============================================  ============================
APB write to a ring entry that is rung         the descriptor is read once,
                                               when the job is launched;
                                               the job runs with each word
                                               as it stood then, so firmware
                                               must not write rung entries
APB write to a ring entry of a launched job    no effect on that job
doorbell and abort                             APB is serial; the abort
                                               kills jobs rung before it
abort while a job retires                      the retiring job keeps its
                                               outcome
``PROD_IDX`` write in the cycle of a           checked against
retirement                                     ``CONS_IDX`` as it stood
                                               before the retirement
error response for a job already killed        ignored; the first cause
                                               stays
several errors of one job                      first one counts
status read in the cycle it changes            old value
retire and ``IRQ_STATUS`` clear, same cycle    bit stays set
two vectors of one job that share a matrix     the matrix is read once per
                                               vector; order of the reads
                                               is free
=============================================  ============================

Descriptor
----------

A descriptor is eight 32-bit words. Reserved bits must be 0.

=====  ==========  ==============  ==========================================
word   bits        field           meaning
=====  ==========  ==============  ==========================================
0      [3:0]       ``nt``          streams, 1 to 8
0      [7:4]       ``nr``          receive antennas, ``nt`` to 8
0      [8]         ``out_mode``    0 LLR output, 1 hard output
0      [9]         ``sigma_mode``  0 one 1/σ² per job (word 1), 1 one per
                                   subcarrier (in the y record)
0      [10]        ``irq``         request ``IRQ_STATUS.DONE`` at retirement
0      [11]        ``lookahead``   0 plain search, 1 search with the
                                   look-ahead probe (section "Look-ahead")
0      [15:12]     reserved
0      [22:16]     ``clip``        LLR clip, 1 to 127 LLR units
0      [23]        reserved
0      [29:24]     ``llr_shift``   LLR scale exponent, 0 to 63
0      [31:30]     reserved
1      [15:0]      ``budget``      node pairs per vector, ``nt`` to 1024, or
                                   0xFFFF for unbounded
1      [31:16]     ``sigma2inv``   1/σ² of the job (used when ``sigma_mode``
                                   is 0)
2      [15:0]      ``nsc``         subcarriers, 1 to 65535
2      [23:16]     ``reuse``       subcarriers per matrix, 1 to 255
2      [31:24]     reserved
3      [4s+3:4s]   ``qam[s]``      QAM code of stream s (table below); 0 for
                                   s >= ``nt``
4      [31:0]      ``h_addr``      bits [31:0] of the H address
5      [31:0]      ``y_addr``      bits [31:0] of the y address
6      [31:0]      ``o_addr``      bits [31:0] of the output address
7      [7:0]       ``h_addr``      bits [39:32]
7      [15:8]      ``y_addr``      bits [39:32]
7      [23:16]     ``o_addr``      bits [39:32]
7      [31:24]     reserved
=====  ==========  ==============  ==========================================

======  ===========  ===========  ===================
code    order        bits b       PAM levels L per
                                  dimension
======  ===========  ===========  ===================
1       4-QAM        2            2
2       16-QAM       4            4
3       64-QAM       6            8
4       256-QAM      8            16
5       1024-QAM     10           32
6       4096-QAM     12           64
======  ===========  ===========  ===================

Bad descriptors
~~~~~~~~~~~~~~~

A descriptor is bad when any of the following holds. A bad job moves no
data, emits no output and retires in order with ``BAD_DESC`` and ``DONE``.

* ``nt`` is 0 or above 8, or ``nr`` is below ``nt`` or above 8.
* ``qam[s]`` is not 1 to 6 for some s < ``nt``, or not 0 for some
  s >= ``nt``.
* ``budget`` is not 0xFFFF and lies outside ``nt`` to 1024.
* ``clip`` is 0.
* ``nsc`` or ``reuse`` is 0.
* Any reserved bit is set.
* mm build only: an address has any of bits [3:0] set, or a region ends
  above 2^40 (``h_addr`` + H bytes, ``y_addr`` + y bytes, ``o_addr`` +
  output bytes). In the stream build the three addresses are ignored and
  not checked.

Every other field value is legal, ``sigma2inv`` = 0 included. The
unbounded budget is exempt from the range check.

Memory layouts (mm build)
-------------------------

A complex sample is one 32-bit little-endian word with the real part in
[15:0] and the imaginary part in [31:16], both signed. Every region starts
16-byte aligned and is packed densely. The block reads each region once, in
address order, using whole 16-byte beats. It writes only bytes of the output
region.

* **H region**: G matrices of ``nr`` x ``nt`` words each. Matrix g starts at
  ``h_addr`` + 4 ``nr nt`` g. Element (row i, column j), the path from stream
  j to antenna i, is word j ``nr`` + i of its matrix (column major).
* **y region**: ``nsc`` records. A record holds ``nr`` words y_0 to
  y_(nr-1), followed in per-subcarrier noise mode by one word whose bits
  [15:0] are that subcarrier's 1/σ² and bits [31:16] are ignored. The
  record size is S_y = 4 ``nr`` or 4 (``nr`` + 1) bytes and record v starts
  at ``y_addr`` + S_y v.
* **output region**: ``nsc`` records of S_o bytes at ``o_addr`` + S_o v.
  LLR output has S_o = sum of b over the streams, one signed byte per bit.
  Hard output has S_o = 4 + 4 ceil(``nt``/2).

LLR record
~~~~~~~~~~

Streams follow in their original order (stream 0 first, the order of H's
columns). Stream s contributes b_s bytes, the LLRs of its symbol index bits
from bit b_s-1 down to bit 0.

Hard record
~~~~~~~~~~~

Word 0 holds the final metric λ_ML in [23:0] and the matrix exponent E in
[27:24], with [31:28] zero. Then follow ``nt`` 16-bit little-endian symbol
indices, stream 0 first, and a zero halfword when ``nt`` is odd.

Stream formats (stream build)
-----------------------------

The input is consumed one job at a time in launch order. A job's input is
its records in group order. Group g is its H record followed by the y
records of its subcarriers. In per-subcarrier noise mode every y record is
followed by its 1/σ² record.

======  ===========  ===================================  ===============
kind    record       beats                                ``tuser`` [15:0]
======  ===========  ===================================  ===============
0       H            ceil(``nr nt``/2), words in column   g x ``reuse``
                     major order, two per beat
1       y            ceil(``nr``/2), two words per beat   subcarrier
2       1/σ²         1, value in [15:0], [31:16] ignored  subcarrier
3       reserved
======  ===========  ===================================  ===============

The last beat of each job's input has ``tlast`` set, and no other beat of
it does. Unused words of a record's last beat are ignored. A record is
malformed when a beat has the wrong kind or subcarrier for its place, or
when ``tlast`` is set early or missing on the job's last beat. A malformed
record kills the job with ``BUS_ERR``. The block then discards input beats
up to and including the next beat with ``tlast``, which ends the job's
input. A malformed beat that carries ``tlast`` ends the discard itself. A
killed job's remaining input is discarded the same way, so a source always
sends every job's input through its ``tlast`` beat, and the next job starts
with the beat after it. A job killed before any of its input arrived still
consumes its input through its ``tlast`` beat. Bad jobs consume no input.
The input port may accept up to two beats of a job before the job is
launched.

The output of a job is one packet of its records in subcarrier order,
packed densely into 8-byte beats with byte 0 in ``tdata[7:0]``. ``tkeep``
marks the valid bytes, which are always the lowest bytes of a beat, so only
the last beat can be partial. The last beat has ``tlast``. A killed job
whose packet is partly sent ends it with one beat with ``tkeep`` = 0 and
``tlast`` = 1. A job that sent no beat sends nothing.

Numbers
-------

Notation: ``a >> n`` is an arithmetic right shift (floor), ``sat_w(v)``
clamps v to the signed w-bit range, ``rnd(v, n)`` is ``(v + 2^(n-1)) >> n``
(round half up) for n >= 1 and v for n = 0, and ``MAX`` = 2^24 - 1.

H and y are signed 16-bit integers. Symbol components are odd integers: the
PAM level p (0 to L-1) has the value 2p - (L-1). The channel estimator scales
H to this lattice, and the block applies no constellation normalization.

Matrix exponent
~~~~~~~~~~~~~~~

For each matrix, m is the largest of ``|Re h|`` and ``|Im h|`` over its ``nr`` x
``nt`` elements. The exponent E is 15 when m = 0, and otherwise the largest
integer in 0 to 15 with m 2^E <= 32768. The QR runs on H' = 2^E H, which
keeps the precision of R independent of the channel's scale. R and ybar are
held at the scale 2^(E-1), and the exponent is carried to the LLR scaling.

Sorted QR
~~~~~~~~~

The QR is defined by the following integer procedure. Every value of the
working array, including those inside a rotation, fits in 28-bit signed
integers. The norms N_j are unsigned and fit in 31 bits. The working array
A has ``nr`` rows and ``nt`` + ``nr`` complex columns. The left part holds
H' with 8 fraction bits and the right part an identity with 24 fraction
bits.

1. A[i][j] = 2^(E+8) H[i][j] for j < ``nt``, and A[i][``nt`` + i'] = 2^24 if
   i = i', else 0.
2. Norms, for every column j < ``nt``:
   N_j = sum over i of t(Re A[i][j])^2 + t(Im A[i][j])^2, with t(v) = v >> 10.
3. For each step k = 0 to ``nt``-1:

   a. Pick the column c in k to ``nt``-1 of smallest N_c. Ties go to the
      column holding the lowest original stream index. Swap columns k and c
      of A's left part, their norms and their stream indices.
   b. Phase rotation. For every row i from k to ``nr``-1, vector the pair
      (Re A[i][k], Im A[i][k]) and rotate every other element A[i][j],
      j = k+1 to ``nt``+``nr``-1, as the pair (Re, Im) with the same steps.
      Then A[i][k] becomes (x, 0).
   c. Real rotations, as a tree over the n = ``nr``-k rows k to ``nr``-1.
      For r = 0, 1, 2 while 2^r < n, and for every offset o that is a
      multiple of 2^(r+1) with o + 2^r < n: take rows p = k+o and
      q = k+o+2^r, vector (Re A[p][k], Re A[q][k]), and rotate the pairs
      (Re A[p][j], Re A[q][j]) and (Im A[p][j], Im A[q][j]) for j = k+1 to
      ``nt``+``nr``-1. Then A[p][k] becomes (x, 0) and A[q][k] becomes 0.
   d. Downdate, for j = k+1 to ``nt``-1:
      N_j = max(0, N_j - t(Re A[k][j])^2 - t(Im A[k][j])^2).

A rotation with the same steps applies, in order, the pre-rotation and the
iteration directions found by the vectoring, and then the gain correction.

* Vectoring of (x, y): if x < 0, negate x and y (and every pair rotated with
  it) first. Then for i = 0 to 17: if y >= 0, x, y = x + (y >> i),
  y - (x >> i), else x, y = x - (y >> i), y + (x >> i). The rotated pairs
  (u, v) take the same direction with u, v in place of x, y. Every update
  within one iteration uses the values from before it.
* Gain correction: every result w (the vectored x and every rotated
  component) becomes (w 159188 + 2^17) >> 18. The vectored y is dropped
  and the element is set to exactly 0.

Vectoring in step c always starts with x >= 0, so its pre-rotation never
applies.

Results of the QR, for level k (row k-1, k = 1 to ``nt``):

* ``perm[k-1]``: the original stream index of column k-1 after step 3.
  The search visits level ``nt`` first and level 1 last.
* R[i][j], i <= j < ``nt``: ``sat_18(rnd(A[i][j], 9))`` per component. The
  diagonal is real and non-negative.
* Q^H[i][i'], i < ``nt``, i' < ``nr``: ``sat_18(rnd(A[i][nt+i'], 8))`` per
  component (16 fraction bits).
* The column of level k is singular when R[k-1][k-1] < 16. A matrix with
  any singular column sets ``SINGULAR`` for its job. Detection goes on
  normally.

The reciprocal of the diagonal that the engine uses to slice is internal
and not specified here, because the slice below is defined exactly.

Q^H y
~~~~~

For a vector with matrix exponent E,
``ybar[i] = sat_28(rnd(sum over i' of Q^H[i][i'] y[i'], 17 - E))``,
evaluated exactly on each component (the complex products are exact and
the sum is exact before rounding). ybar, like R, is held at 2^(E-1) times
the scale of y.

Metric
~~~~~~

A residual e (an exact integer) costs ``d(e) = q^2 >> 8`` with
``q = min(32767, (|e| + 8) >> 4)``. Metrics add with saturation at MAX.
d depends on ``|e|`` only and never falls as ``|e|`` grows.

Search
------

The search is a function of R, ybar, the QAM codes, the budget, the output
mode and the metric clip C of one vector. Timing never changes it.

Levels and partial sums
~~~~~~~~~~~~~~~~~~~~~~~

Level k (1 to ``nt``) is row k-1 of R and detects stream ``perm[k-1]`` with
b_k bits and L_k levels per dimension. The search starts at level ``nt``
with parent metric 0. A node at level k has chosen symbols x_j for levels
j > k and partial metric T. Its b value is
``b = ybar[k-1] - sum over j > k of R[k-1][j-1] x_j``, exact complex
integer arithmetic, where x_j = (2 pI - (L-1)) + i (2 pQ - (L-1)).
The diagonal c = R[k-1][k-1] is real. A candidate symbol with levels
(pI, pQ) has ``Tc = T + d(Re b - c xI) + d(Im b - c xQ)`` with saturation.

Slice and zig-zag
~~~~~~~~~~~~~~~~~

Each dimension is handled alone. For the in-phase dimension, with
a = Re b:

* The slice p0 is the level p in 0 to L-1 that minimizes ``|a - c (2p-(L-1))|``.
  Ties go to the lower p. With c = 0 every level ties, so p0 = 0.
* The direction is up (+1) when a - c (2 p0 - (L-1)) >= 0, else down (-1).
* Rank 0 is p0. Then for m = 1, 2, and so on: p0 + m dir if it is a level,
  then p0 - m dir if it is a level. Once one side runs out, the ranks go on
  along the other side.

The quadrature dimension does the same with a = Im b. The costs d of
ranks 0, 1, 2 and so on never fall, because ``|a - c x|`` does not along this
order.

Pair order and the staircase
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A pair (i, q) is in-phase rank i and quadrature rank q, both below L. Pairs
are visited by rank sum s = i + q, and within one s by increasing q.

Each level keeps its diagonal s, a mask alive[0..63] over i for the pairs
(i, s-i) of diagonal s, and a cursor. Entering a level, s = 0 with only
(0, 0) alive and the cursor at q = 0. The next pair of a level is the alive
pair of the current diagonal with the lowest q not below the cursor, and
visiting it moves the cursor to q + 1. When
there is none, the level moves to diagonal s+1:

``next[i] = A(i) and A(i-1)``, where A(i) is alive[i] for a pair (i, s-i)
on the grid, and 1 for a position off the grid (including i = -1 and
s-i < 0 or >= L). Then next is cleared at every position off the grid of
diagonal s+1, and the cursor returns to 0. The level is exhausted when
s+1 > 2(L-1) or next has no bit set. A pair found over the level radius
clears its own alive bit. Nothing else changes a mask.

Radii
~~~~~

A visited pair P at level k with metric Tc is compared, with "over" meaning
strictly greater, against two radii that are evaluated with the search
state at the time of the visit.

Hard mode has one radius, λ_ML, for both.

Soft mode keeps λ_ML, x_ML and one counter-hypothesis metric λ̄ per bit of
every level. A bit of an ancestor (a level above k on the current path) is
relevant when the ancestor's chosen symbol differs from x_ML in that bit.

* Level radius: the largest λ̄ over every bit of levels k down to 1 and over
  the relevant bits of the ancestors.
* Candidate radius: the largest of λ_ML, λ̄ over every bit of levels k-1 down
  to 1, λ̄ over the relevant bits of the ancestors, and λ̄ over the bits of
  level k where P differs from x_ML.

Then:

1. Tc over the level radius: the pair is removed with its staircase (its
   alive bit clears) and the search goes on with the level's next pair.
2. Tc over the candidate radius: the pair is skipped and the search goes
   on with the level's next pair.
3. Otherwise at level k > 1 the search descends: level k-1 is entered with
   parent metric Tc and its own b from the new path.
4. Otherwise at level 1 the pair completes a leaf x with metric Tc, which
   updates the result as below, and the search goes on with level 1's next
   pair.

After a level is exhausted the search returns to the deepest level above it
that has pairs left. The search ends when level ``nt`` is exhausted or when
the budget is spent, whichever comes first. Every visited pair counts one
against the budget, including removed and skipped pairs. An unbounded
budget never ends the search. With any legal budget the first ``nt`` visits
reach a leaf.

Look-ahead
~~~~~~~~~~

A job with ``lookahead`` set adds a probe to the search. A probe is a pair
of the visited level whose Tc is compared with the level radius, and a probe
over it removes a region of that level's grid before the search gets there.
With ``lookahead`` clear nothing below applies and the search is exactly the
one above.

A visit is horizontal when it is not the first visit of its level since the
level was last entered. The first visit after entering a level carries no
probe. Every horizontal visit carries at most one probe of its own level.

Each level holds, besides its staircase, a probe phase (D, I, Q or done),
two bisection bounds lo and hi, the phase-D result t and three cuts: the
diagonal cut m_D, the in-phase limit m_I and the quadrature limit m_Q.
Entering a level (the descent into it, or the start of the search at level
``nt``) sets the phase to D, lo = 0, hi = L-1 and m_D = m_I = m_Q = L, together
with the staircase. A pair (i, q) is inside the cuts when i < m_I, q < m_Q,
and i < m_D or q < m_D. Wherever the staircase rules above speak of an alive
pair, a pair must be both alive and inside the cuts, in the choice of the
next pair and in the step to the next diagonal (A(i) is 0 for an on-grid
pair outside the cuts, and next is also cleared at every position of
diagonal s+1 outside the cuts).

The probe of a horizontal visit is taken from its level's state before the
visit, with d = (lo + hi + 1) >> 1:

=========  =============  =====================  ==========================
phase      probe pair     over the level radius  not over
=========  =============  =====================  ==========================
D          (d, d)         hi = d - 1, m_D = d    lo = d
I          (d, 0)         hi = d - 1, m_I = d    lo = d
Q          (0, d)         hi = d - 1, m_Q = d    lo = d
done       none
=========  =============  =====================  ==========================

After the update, while lo = hi the phase moves on: from D it keeps t = lo
and goes to I with lo = t and hi = L-1; from I it goes to Q with lo = t and
hi = L-1; from Q it goes to done. These moves chain within one update, so a
level with t = L-1 goes from D to done at once.

The probe's metric is formed like a visited pair's, Tc = T + d(Re b - c xI)
+ d(Im b - c xQ) with the levels of its ranks in the zig-zag orders of the
level. It is compared, with "over" meaning strictly greater, with the level
radius of the visit, the same value the visited pair is compared with,
before the leaf update of that visit. The candidate radius plays no part,
and a probe never counts against the budget.

Within one visit the order is: the visited pair is chosen, the visited pair
and the probe are compared, the visited pair's alive bit clears if it is
over the level radius, the probe's update (bounds, phase and cut) is made,
and then the visit descends, completes a leaf or moves on. The next pair of
the level is chosen from the state after both updates.

A probe removes only pairs over the level radius, and the level radius does
not rise while the level stays entered, so with an unbounded budget the
result is the same with and without ``lookahead`` and no vector makes more
visits with it. With a bounded budget the results can differ.

Leaf update
~~~~~~~~~~~

Symbol indices use the Gray map g(p) = p xor (p >> 1) on each dimension,
with index = (g(pI) << b/2) | g(pQ). Bit n of a level is bit n of its
symbol index. Vectors are ordered by their indices in original stream
order, stream 0 most significant, and the lower vector is preferred on a
tie.

Initially there is no x_ML, λ_ML = MAX and every λ̄ = MAX. A leaf x with
metric T:

* replaces x_ML when there is no x_ML, or T < λ_ML, or T = λ_ML and x is
  preferred to x_ML. In soft mode every bit where x differs from the old
  x_ML first takes λ̄ = old λ_ML (no bit when there is no x_ML). Then
  λ_ML = T and x_ML = x.
* otherwise, in soft mode, lowers λ̄ to T for every bit where x differs from
  x_ML and λ̄ > T.

In soft mode every λ̄ is then lowered to ``min(MAX, λ_ML + C)`` where it is
above.

Result
~~~~~~

The result is x_ML, λ_ML and, in soft mode, the λ̄ of every bit, as they
stand when the search ends.

LLR output
~~~~~~~~~~

For a vector with matrix exponent E, ``sigma2inv`` σ (the job's or its own)
and shift t = ``llr_shift`` + 2E, a bit with x_ML bit value v gets:

* magnitude = ``clip`` when λ̄ = MAX, else
  ``min(clip, rnd((λ̄ - λ_ML) σ, t))``;
* sign positive when v = 0 and negative when v = 1, as a two's complement
  byte.

A magnitude of 0 gives the byte 0. In LLR units one LLR of 1 is
(λ̄ - λ_ML) σ 2^-t, which is ||y - Hx||^2 differences times
σ 2^-(llr_shift+18), independent of E. Firmware picks σ and ``llr_shift``
so that 2^-(llr_shift+18) σ is the wanted LLR units per squared y unit.

The metric clip of the search is ``C = min(MAX, ceil(clip 2^t / σ))`` and
C = MAX when σ = 0. Every λ̄ then leaves with a magnitude of at most
``clip``, and a bit whose λ̄ stays at λ_ML + C leaves with exactly ``clip``.

Hard output
~~~~~~~~~~~

The record holds λ_ML, E and the symbol index of x_ML for every stream.

Ordering and timing
-------------------

* Jobs launch and retire in ring order, bad and killed jobs included.
* Within a job, vectors are dispatched in subcarrier order and leave in
  subcarrier order. Across jobs, every vector of a job is dispatched and
  leaves before any vector of the next job. Every dispatched vector leaves
  exactly once.
* A vector leaves within 4 x ``budget`` + 64 cycles of its dispatch. The
  bound holds for bounded budgets while the output path accepts data in at
  least three of every four consecutive cycles, which is the rate the block
  assumes when it admits a vector (16-byte write beats in the mm build,
  8-byte output beats in the stream build). In the mm build a cycle in
  which a write response is held counts as a cycle in which the output path
  does not accept data, because the end of a bad or killed job waits behind
  the responses of the write bursts ahead of it. A write response is held
  in each cycle more than 16 cycles after the last data beat of its burst
  was accepted, until the response is accepted. A vector is dispatched only
  when its bound can be met, so the cycle of each dispatch is not fixed.
  Vectors with an unbounded budget have no bound, and neither have the
  vectors of a killed job. Those are dropped and leave in order behind the
  vectors ahead of them, so a vector of a killed job that is traced after
  the kill can leave later than its bound.
* An mm job retires when every output write it issued has its response and
  its last vector has left. A stream job retires when its last output beat
  (the ``tlast`` beat) has been accepted, or when its last vector has left
  if it sent no beat.
* A killed job retires once everything it holds inside the block has been
  released and, in the mm build, every read burst it issued has its last
  beat and every write burst it issued has its response.

Errors, abort and kill
----------------------

Errors and abort act on one job at a time. A killed job stops its reads and
discards read data still arriving for it. Its work still inside the block
is dropped and releases its resources in order, with no output written. In
the mm build, write bursts whose address was already sent are completed
with ``WSTRB`` = 0 for the beats not yet sent, and the job retires only
after all of its write responses. Later jobs are not affected and produce
their normal results.

A kill takes effect within two cycles of the ``ABORT`` write or of the
error response. From the third cycle after the one in which the write
completes or the response is accepted, the job starts no read or write
burst and presents no write beat with a strobe set and no output data
beat. A transfer already presented completes as its protocol requires.

* An AXI read or write response of SLVERR or DECERR kills its job with
  ``BUS_ERR``. A response for a job already killed is ignored.
* A malformed stream record kills its job with ``BUS_ERR``.
* ``ABORT`` kills every job rung before it with ``ABORTED``.

RAM port load
-------------

The operating point is 4x4 16-QAM, LLR output, budget 32, reuse 4, about
0.4 vectors per cycle over the whole block. Every RAM stays at or below one
access per cycle on each of its ports there.

=====================  ======  ================================  ===========
RAM                    ports   accesses                          load/cycle
=====================  ======  ================================  ===========
descriptor ring        1       one read per job, APB writes      < 0.01
read buffer            1R1W    0.8 beat written, 0.8 read        0.8 / 0.8
H staging              1R1W    0.4 beat written, 0.4 read        0.4 / 0.4
R slots                1       0.1 matrix written, 0.4 read      0.5
Q^H slots              1       0.1 matrix written, 0.1 read      0.2
y buffer               1R1W    0.4 written, 0.4 read             0.4 / 0.4
engine R (each)        1R1W    one row per visit, loads          1.0 / 0.03
engine stack (each)    1R1W    one read and one push per visit   1.0 / 1.0
reorder buffer         1R1W    0.4 written, 0.4 read             0.4 / 0.4
=====================  ======  ================================  ===========

An engine reads at most one R row and one stack entry per cycle, because it
issues at most one visit per cycle.
