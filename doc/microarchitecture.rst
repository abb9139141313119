Jungfrau-SD microarchitecture
=============================

The block is one synchronous design on ``i_clk``. Data moves from the mover
(``jsd_dma`` or ``jsd_sif``) through the channel store and QR to the vector
path, the engines and the reorder buffer, and back to the mover. This note
fixes the contracts between units. The records are the structs of
``jsd_pkg``. Every interface is valid/ready unless stated, and a transfer
happens in a cycle where both are high. Every interface is registered on at
least one side, so no combinational path runs through two units.

.. code-block:: text

   APB --> jsd_csr --launch--> mover --alloc/H beats--> jsd_hbuf <--> jsd_qrd
              ^                  |                        |   ^
              |                  +--y records--> jsd_qhy <-Q^H |
              |                                     |          | R, job end
              |                                     v          |
              +--retire/errors-- mover <--chunks-- jsd_rob <-- jsd_disp --load--> jsd_eng x12
                                                      ^                             |
                                                      +-------- result bus ---------+

Job flow
--------

* ``jsd_csr`` launches one ``jsd_launch_t`` per rung job in ring order,
  bad jobs included (``bad`` set). It drives ``o_killed``, one bit per ring
  entry, which is set when the job is killed and cleared when it retires.
  Every unit drops work of a job whose killed bit is set.
* The mover allocates one matrix slot per group (``jsd_alloc_t``, with the
  group's vector count as the slot's reference count), then sends the
  group's H as ``jsd_hbeat_t`` beats of four words in column-major order,
  the last one flagged. After the last group of a job (or at once for a bad
  or killed job) it sends one H beat with ``eoj`` and no data. A matrix cut
  short by a kill is either completed with zero beats or left partial, and
  staging drops it either way. An allocation request of a job that is
  killed before its grant is withdrawn, the one exception to the rule that
  a valid stays up until its transfer. The slot of a group is granted
  before any of its H is read.
* The mover sends one ``jsd_yrec_t`` per subcarrier in order, after its
  group's H beats, with the group's slot. After the job's last y record
  (or at once for a bad job) it sends one record with ``eoj``.
* ``jsd_hbuf`` stages H, hands whole matrices to ``jsd_qrd`` as
  ``jsd_qin_t`` beats (``first`` and ``last`` flagged, eoj markers passed
  as single beats with ``first`` and ``last`` set, nt = nr = 0, zero data
  and a meaningless slot), and stores each ``jsd_qout_t`` in its slot,
  which then becomes ready. QR results come back in the order the matrices
  went in. ``jsd_hbuf`` reports a singular matrix to ``jsd_csr``.
* ``jsd_qhy`` requests Q^H of a slot once per group, when the group's first
  y record reaches the head of its buffer. Several requests can be in
  flight, and responses come back in request order. ``jsd_hbuf`` answers
  when the slot is ready, or at once with meaningless data when the slot's
  job is killed, which ``jsd_qhy`` then drops. ``jsd_qhy`` then forms ybar
  and C for every vector of the group and sends ``jsd_vrec_t`` records in
  order. Killed and eoj records pass through without Q^H.
* ``jsd_disp`` reads R once per live vector (``jsd_rreq_t`` with ``read``
  set), which also drops the slot's reference. A killed vector drops the
  reference without a read. The slot is freed when its count reaches 0,
  its matrix has left the QR and ``jsd_hbuf`` has read Q^H for the group's
  request (``qh_owed_r``, set at the grant). A killed vector can leave
  ``jsd_qhy`` while its group's request still waits in the request register
  of ``jsd_qhy`` or in ``jsd_hbuf``, so the count alone does not show that
  the slot is no longer named. A group that is killed before it sends its
  request keeps its slot until the job end. The killed status of a vector
  is fixed when its R request is made. A vector whose job is killed later
  is still granted, and its engine ends it at the next turn. The R
  requests, the job end below and the queue of records waiting for their
  entries are placed in ``jsd_disp_intake``, which also works out each
  record's release time before the queue.
  ``jsd_disp`` allocates a reorder-buffer entry for every vector and eoj
  marker in order. A live vector is then granted to a requesting context
  and loaded over the load bus. A killed vector gets an entry marked
  ``killed`` and is never searched.
* When an eoj marker reaches ``jsd_disp``, it sends ``o_jobend_job`` to
  ``jsd_hbuf``, which frees every slot the job still holds once the job's
  H-path marker has left ``jsd_qrd`` and every R request accepted before
  the job end has been served, and then answers on ``o_jobend_done_valid``
  and ``o_jobend_done_job``. Only then does the marker get its
  reorder-buffer entry. A slot is therefore never freed while a matrix of
  its job is in staging or in the QR.
* Engines send results over the result bus. ``jsd_rob`` releases entries
  in order, one per cycle at most. A live vector's record goes to the mover
  as ``jsd_chunk_t`` chunks of up to 16 bytes. A killed entry is released
  with no chunk. An eoj entry sends one chunk with ``eoj`` set, no bytes
  and no ``vec_last``. A record whose job is killed before its first chunk
  is dropped whole, and a record once started is sent whole. The release
  pulse to ``jsd_disp`` and the trace comes one cycle after a record's last
  chunk is taken, or after a killed entry leaves, and not for eoj entries.
* The mover retires the job to ``jsd_csr`` after the eoj chunk, once every
  write it issued for the job has its response (mm) or its packet is closed
  (stream).

Matrix slot
-----------

``jsd_rslot_t`` holds R as an 8 x 8 array indexed [row][column] (only
column >= row is meaningful, the diagonal's imaginary part is 0), the
reciprocal of every diagonal, the permutation (``perm[k]`` is the stream of
level k+1) and the singular flags. ``jsd_qslot_t`` holds Q^H as
[row][antenna] with the matrix exponent.

The reciprocal of a diagonal c > 0 is ``mant`` x 2^-``shift`` with ``mant``
in [2^15, 2^16) and a relative error below 2^-12. For c = 0, ``zero`` is
set and the other fields are 0. The engine only uses it to guess the slice,
which it then corrects exactly.

Load bus
--------

``jsd_disp`` grants a vector to one requesting context and sends
ceil(nt/2) beats addressed to it (``engine``, ``ctx``), one per cycle or
with gaps. Beat m carries levels 2m+1 in ``level[0]`` and 2m+2 in
``level[1]`` (rows 2m and 2m+1 of R with their reciprocal, ybar and QAM
code in level order). Rows at or beyond nt are zero. The header is repeated
on every beat. The bus has no ready: an engine always takes a beat for a
context that requests. The context drops its request in the cycle after
the first beat arrives and raises it again when its search has ended. A
context whose result buffer is still draining holds its result until the
buffer is free.

Result bus
----------

A result has ceil(B/16) beats for soft output (B is the vector's bit
count) and one beat for hard output or a killed vector. Every beat carries
the tag and job. The first beat carries the ML metric and the ML PAM levels
of every level. Lane j of beat n is bit 16n + j of the level-major bit
list: level 1's bits first, each level from its symbol index bit b-1 down
to bit 0. A lane holds the counter-hypothesis metric minus the ML metric
and a flag for a counter-hypothesis metric of MAX. The difference is
don't-care when the flag is set. ``jsd_rob`` arbitrates
the engines round robin per beat, so beats of different results can
interleave. An engine sends the beats of one result in order, ``last`` on
the final one, before it starts the next. The grant is registered and can
be high while the engine's valid is low.

Output chunks
-------------

A record of S_o bytes leaves as ceil(S_o/16) chunks, the last with
``vec_last``. The mover packs records densely into the output region or
stream.

In the mm build the write engine keeps the job of every burst it issues,
and a job retires on the response of its last burst. An error response is
taken into the per-job error state of ``jsd_dma``, and the bus error reaches
``jsd_csr`` two cycles later at the earliest, since pending errors leave one
per cycle. ``jsd_csr`` must see the bus error before the retirement,
because it sets the job's status flags when the job retires.

An error on the last burst of a job arrives in the same cycle as the
retirement. ``jsd_dma`` therefore holds each retirement until no error of
that job is waiting, and passes it on in the cycle after the error has
left. Retirements still leave in ring order, at most one per cycle, and
two cycles after the write engine has taken the last response.

Release report
~~~~~~~~~~~~~~

``jsd_rob_out`` reports every entry that leaves, so that the admission of
``jsd_disp`` can follow what is still waiting at the output. Both pulses
are registered and come in the cycle after the item has left the output
register (the data mover took the last chunk, or the item had no chunk).
The output register passes one item per cycle, so the two are never high
together.

=================== ========= =========================================
port                width     meaning
=================== ========= =========================================
``o_rel_valid``     1         a vector or killed entry has left
``o_rel_tag``       ``ROB_W`` its tag
``o_rel_end_valid`` 1         an end marker has left (new)
=================== ========= =========================================

An end marker leaves with its end chunk, and ``o_rel_end_valid`` is the
only trace of it, since it has no tag that the admission looks up.
``o_rel_valid`` keeps its meaning, so the release trace of ``jsd_top`` and
its count of unreleased vectors do not change. The entry is freed for
allocation one cycle before its report (``o_free_valid`` at the output
register), and ``jsd_rob`` can hand the tag out again in the cycle of the
report.

Read landing buffer
-------------------

In the mm build every read beat lands in one buffer in ``jsd_dma_rbuf``
before the H and y packers take it. The buffer is cut into blocks of one
full burst (16 beats). A burst takes a block when its address is granted
and gives it back when its last beat has been read out to the packer, so
a block holds a burst both in flight and while its data waits. Each stream
keeps its blocks in issue order, which is also the order its data returns
and is read, because each stream has one AXI ID.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Constant (``jsd_dma_pkg``)
     - Value
     - Meaning
   * - ``LAND_BLOCKS``
     - 24
     - Blocks in the buffer (384 beats).
   * - ``LAND_RESERVE``
     - 8
     - Blocks a stream can always take.
   * - ``LAND_PARK``
     - 32
     - Unread beats at which a stream counts as parked.
   * - ``LAND_HELD_MAX``
     - 16
     - Most blocks one stream can hold (``LAND_BLOCKS`` minus the
       other's reserve).

A stream whose request wins the address arbitration takes a block as
follows:

* below its reserve, always;
* above it, only if the other stream's unused reserve stays free, the
  stream itself is not parked, and the other stream is idle, parked, or
  holds at least as many blocks.

A stream is idle when its fetcher has nothing left to read in its job. H
also counts as idle while it has issued all the H of its granted groups
and its next slot request is refused, which is the usual state of a
high-reuse job that holds every slot. Without that, y would stay at its
reserve for the whole job. The flag is taken from a register, one cycle
after the refusal.

A parked stream is ahead of its consumer, and more blocks would only hold
more waiting data. The usual case is y, which is read ahead of the H of
its groups. Without the rule it would fill the shared blocks and leave H
with its reserve. With it, H can have all 16 bursts of the AXI limit in
flight while y waits in its own reserve, and y gets the shared blocks
back when H is idle or parked.

The reserves also keep the two streams from blocking each other. y data
waits for the H of its group, and H can always read into its own 8 blocks.
H is read only for groups that hold a slot, so its data can always leave
for the channel store, and y keeps its own 8 blocks to catch up.

The reserves cover blocks but not AXI read credits. The two streams share
the 16 bursts of the AXI limit, and a tie for the address channel goes to
the stream that did not win the last grant. While H is idle, y can hold
all 16 credits, so the first H burst of the next job waits for y's oldest
burst to complete, at most one read latency.

Each stream's fetcher passes every burst it issues, with its job, to its
packer, and the read channel keeps the job of every burst in flight in a
FIFO per AXI ID. A read error is therefore charged to the job of the burst
that returned it, even after the fetcher has moved on to a later job.

When a job is killed (by an abort or an error), its fetchers stop issuing
and each packer discards the job's landed and arriving beats at up to one
beat per cycle, without waiting for H. A packer sends the job's eoj only
after the last beat of every burst its fetcher issued for the job, and the
y eoj also follows the job's H eoj. y records already sent stay sent, and
no further one is sent for the job. The job can therefore never retire
with a read burst in flight, which is what makes a reset of the block
alone safe once ``STATUS.BUSY`` is 0.

The rate tests run at a fixed read latency of 200 cycles, with every
ready (AR, R and the H, y and chunk sinks) held high and 64 slots in the
stub store unless noted. The rate is counted from the first read address
handshake to the last read beat.

.. list-table::
   :header-rows: 1
   :widths: 30 25 20 25

   * - Job
     - Read rate
     - Most H bursts in flight
     - Make target
   * - 4x4 16-QAM, reuse 4, 2,048 subcarriers
     - 0.953 beat per cycle
     - 10
     - ``make test TESTS=unit_dma_rate``
   * - 8x8 16-QAM, reuse 1, 512 subcarriers
     - 0.963 beat per cycle
     - 16
     - ``make test TESTS=unit_dma_h_rate``
   * - 2x8 4-QAM, reuse 255, 4,080 subcarriers, 4 slots held until the
       group's y has left (y beats only)
     - 0.892 beat per cycle
     - 1
     - ``make test TESTS=unit_dma_y_rate``

The tests require the following:

* ``unit_dma_rate`` requires 0.8 beat per cycle and 90% of the bursts at
  16 beats.
* ``unit_dma_h_rate`` requires 0.9 beat per cycle, 90% full bursts and 16
  H bursts in flight at least once.
* ``unit_dma_y_rate`` requires 0.8 beat per cycle of y.

Each run starts with an empty buffer, so its first 200 cycles carry no
data. With N beats read, that caps the rate at N / (N + 200), which is
0.953 for the first run (4,096 beats) and 0.979 for the second (9,216
beats).

Stream data mover
-----------------

``jsd_sif`` takes the place of ``jsd_dma`` in the stream build, with the
same contracts towards ``jsd_csr``, ``jsd_hbuf``, ``jsd_qhy`` and
``jsd_rob``. It holds up to four launched jobs, and three parts walk them
in launch order, each with its own pointer.

* ``jsd_sif_alloc`` requests the slot of every group of a job, up to four
  groups ahead of the input, and queues the grants for the ingress. For a
  bad job, or one killed before its last grant, it queues an end entry
  instead.
* ``jsd_sif_in`` registers the input in a skid buffer and checks every
  beat against the kind, subcarrier and ``tlast`` that its place in the
  job calls for. Two H beats make one four-word H beat, and the beats of a
  y record (with its 1/σ² beat) make one y record. Words past the record,
  and the unused words of a record's last beat, are sent as 0. A y record
  is queued only once the H register is empty, so it never overtakes the H
  of its group. The job's end markers follow its last record, H first.
* The y records wait in a 64-entry queue. The H of a group reaches the QR
  only after the y records of the group before it have been taken in, so
  without the queue the input would stall for most of the QR latency.
* ``jsd_sif_out`` queues up to 16 chunks and packs them into 8-byte beats
  through a 24-byte buffer and a two-entry register slice, whose tail
  entry is presented at the port while the other waits behind it. The
  queue takes a chunk per cycle, as the admission's release model
  expects, although a 16-byte chunk needs two beats at the port. It
  counts records, so the beat that ends the job's last record carries
  ``tlast``. The end chunk of a job puts a retirement item into the slice
  behind the job's last beat, and the job retires in the cycle after that
  item leaves, so once its last beat has been accepted. A retirement item
  leaves the tail entry in the cycle it arrives there, and the next job's
  chunks do not wait for it.

Both streams move one beat per cycle when nothing stalls. The ingress
needs a granted slot for H beats and a free output register for the beat
that completes an H beat or a y record.

The admission bound of ``jsd_disp`` charges the stream build two output
beats per 16-byte chunk, each 4/3 cycle at three beats in four, so the
bound covers the 8-byte port, and one chunk for the end of each job, which
takes a place in the chunk queue like a data chunk. ``stream_output_overload``
(1x1 4096-QAM at budget 1) checks it under a sustained load, and the
``stream_result_bus_hold`` tests after output stalls.

Kills in the stream build work as follows:

* A malformed beat kills its job at once. The job is dead to all three
  parts from the next cycle, before the killed bit comes back from
  ``jsd_csr``, and ``BUS_ERR`` is reported one cycle after the beat.
* When the ingress ends a killed job, it sends both end markers at once,
  so the job can retire before the rest of its input has arrived. It
  counts the input packets still owed by killed jobs (at most 127) and,
  while the count is not zero, discards beats through ``tlast`` before it
  parses the next job. A malformed beat with ``tlast`` ends its packet
  itself and adds nothing to the count. Bad jobs owe no packet.
* The egress drops the buffered bytes and the chunks of a killed job. A
  beat already presented stays at the port until it is accepted. A data
  beat staged behind it is presented as the null beat (``tkeep`` 0,
  ``tdata`` 0, ``tlast``) if its job is dead when it moves up, and that
  beat closes the packet. Otherwise, at the job's end chunk the egress
  sends the null beat if a beat of the job has entered the slice and its
  ``tlast`` beat has not. A job's first beat always enters the tail
  entry, so a killed job leaves either no packet or a correct prefix of
  its records closed by exactly one ``tlast`` beat.
* The killed bits from ``jsd_csr`` arrive one cycle after the ``ABORT``
  write and are registered in ``jsd_sif``, so the egress sees an abort two
  cycles after the cycle of the write. A data beat of the job can be newly
  presented up to that second cycle, and from the third cycle on only the
  null beat. A malformed beat makes its job dead to the egress in the cycle
  after the ingress checks it, so from the second cycle after the check
  only the null beat is newly presented. ``unit_sif_staged_kill`` kills
  jobs with a beat waiting and the next data beat or the ``tlast`` beat
  staged, and every ``unit_sif`` test checks that no data beat of a killed
  job is newly presented from the second cycle after the killed bit.

Admission
---------

``jsd_disp`` grants a vector only if it can still leave within its bound of
4 x budget + 64 cycles. Release is in order, so a vector leaves after every
older vector has left. The reorder buffer releases a vector once the data
mover has taken its last chunk. We keep two estimates of the release cycle,
and a vector is granted only when both are within its deadline:

* The running bound is an estimate of the release cycle of the youngest
  allocated entry. Each entry, in allocation order, moves it to
  ``max(bound, search end) + release time``, where the search end of a
  vector is its grant cycle plus 4 x budget plus 41 cycles of load and
  drain. The bound falls by one cycle every cycle, and it restarts when
  nothing older is unreleased.
* The backlog is the sum of the release times of the unreleased entries up
  to and including the vector. It falls only when entries are released.

The bound falls with time even while the output is held, so after a stall
it no longer covers the entries that are still waiting. From then on the
backlog holds the grants back, for as long as the output stays the
bottleneck.

The release time is what an entry costs at the output:

* 4/3 cycle per output beat at the assumed rate of three beats in four
  cycles (one beat per 16-byte chunk in the mm build, two in the stream
  build), and at least two cycles per soft result beat for the reorder
  buffer's row port;
* one cycle for a killed entry;
* one chunk for an end marker in the backlog of both builds (``COST_END``
  equal to ``COST_CHUNK``), 4/3 cycle in the mm build and 8/3 in the stream
  build. The bound charges a marker ``COST_END_RUN``, one chunk in the
  stream build and one cycle in the mm build.

An end chunk holds back the items behind it on each output path:

* The mm write engine takes at most one chunk per cycle from its input
  slice, and only with room in both the write-data queue and the
  write-address queue. An end chunk takes that cycle and one place in the
  write-address queue, and it pushes at most one write beat (the job's
  partial last beat). Every region starts 16-byte aligned, so that beat is
  already counted in the chunks of the job's records. On a running output
  the end chunk therefore costs the one input cycle, which the bound
  charges. After a hold it waits for room in both queues like a data chunk,
  and the backlog charges it a whole chunk.
* The stream data mover takes an end chunk into its 16-place chunk queue
  like a data chunk, and gives it up once the byte buffer is empty. Both
  counts charge it a whole chunk.

In the stream build the argument is one of counts, not of single items. A
marker's charge leaves the backlog when the marker enters the chunk queue,
and its real cost comes later, when it leaves the queue and frees a place
for the item behind it. Every item that enters the queue was charged at
least 8/3 cycle. We worked the queue through on the model of
``jsd_sif_out`` in the dispatcher's testbench. The beats of the data chunks
pass at the port's rate whatever the queue holds, and a marker adds at most
two cycles without a beat: one for its retirement item in the slice, and
one while the next data chunk enters the byte buffer that the marker waited
to see empty. That is under its charge of 8/3 cycle, so the queue frees its
places at least as fast as the backlog assumes, whatever mix of data chunks
and markers it holds.

The mm charge holds only while write responses return. For a bad or killed
job with no data, the end chunk's write-address entry is popped only while
no address waits and the response queue has room, and its response entry
waits behind the response of every write burst ahead of it. If the response
of a live job's last burst is held and a run of 60 bad jobs follows, about
37 end chunks pass (31 places of the response queue, 4 of the write-address
queue and 2 of the input slice), counted by reading ``jsd_dma_wr``. The
other 23 wait for that response, and a budget-1 vector admitted behind them
can leave late once the response has been held for more than about 35
cycles. The interface specification (Ordering and timing) counts a held
write response as a held cycle of the output path, so the bound does not
apply there. At the block's ports the case cannot be built at all. The mover
launches no job while one is four jobs behind, and the write engine's
pointer moves only on an end chunk, so at most three unreleased end markers
are ahead of any head vector (design review, Admission release pipeline,
rows AR2 and AR3). No test builds the case.

End markers are admission items like any other entry. Each one is counted
in ``entries_r`` and adds its charge to the backlog and to the bound when it
is allocated, and the reorder buffer's ``o_rel_end_valid`` takes it out of
``entries_r`` and the backlog. The backlog charge is the constant
``COST_END``, so the release of a marker needs no lookup. A run of end markers therefore keeps the backlog up
for as long as it waits at the output, and the bound restarts from zero
only when no entry and no marker is ahead of the head. The backlog test
always applies, because every item in it reports its release. A run whose
charge exceeds the head's deadline holds the head until enough of it has
left. No hang follows, because the largest charge of one item (42 thirds
of a cycle in the mm build, 56 in the stream build) is under every
deadline, and every counted item reports its release.

An entry of a killed job is allocated without the check, because it
produces no output, so it can leave after its own bound. A vector behind an
unreleased unbounded one waits for its release.

Admission pipeline
~~~~~~~~~~~~~~~~~~

The release time of an entry is worked out in ``jsd_disp_intake`` when its
record is pushed into the waiting queue (``cost3_of``), and it is stored in
the record. Because a marker is charged as an item of its own, the release
time is also the record's backlog charge, and the queue output feeds the
allocation flop ``alloc_cost3_r`` with no arithmetic. The count of markers
ahead of a record (``ends``), the add at the queue output and the second
copy of the charge (``o_wait_backlog3``, ``alloc_out3_r`` and
``i_alloc_out3``) are removed, and ``CHARGE_W`` becomes ``COST_W``.

Every allocation reaches ``jsd_disp_adm`` on ``i_alloc_valid``, end
markers included. ``i_alloc_end`` marks an end marker and ``i_alloc_live``
a vector to be searched, and ``i_end_valid`` is removed. A release report
is either pulse of the reorder buffer (``i_rel_valid`` with ``i_rel_tag``,
or ``i_rel_end_valid``).

``jsd_disp_adm`` keeps the charge and the unbounded flag of every tag in a
64-entry table (``cost3_r``, ``unbounded_r``). A release is applied one
cycle after its report, so the table is read at the registered tag
``rel_tag_r`` and not at ``i_rel_tag``. The table write of an allocation is
delayed by one cycle for the same reason, because the reorder buffer can
hand out the tag of an entry again in the cycle its release is reported,
and the delayed read must still see the old entry. The first report of a
tag comes at least four cycles after its allocation, because an entry
passes the read stage and the output register of ``jsd_rob_out`` before it
leaves, so it always follows the delayed write. A vector can be granted in
the cycle after its allocation. The grant's write of ``unbounded_r``
therefore comes after the delayed clear in the same cycle and wins. For a
report or an allocation in cycle t:

========================= ============================= =====================
event in cycle t          update                        seen by the check
========================= ============================= =====================
allocation (any item)     ``backlog_r``, ``entries_r``  t+1
                          and ``bound3_r`` at the end
                          of t
allocation (table)        ``cost3_r[tag]`` and clear of t+2
                          ``unbounded_r[tag]`` at the
                          end of t+1
                          (``alloc_write_r``,
                          ``alloc_tag_r``,
                          ``alloc_charge3_r``)
release report            ``rel_valid_r``,              --
                          ``rel_tag_r`` and
                          ``rel_end_valid_r`` at the
                          end of t
applied release           table read at ``rel_tag_r``   t+2
                          in t+1, ``backlog_r``,
                          ``entries_r`` and
                          ``unbounded_count_r`` at the
                          end of t+1
grant                     ``bound3_r``,                 t+1
                          ``unbounded_count_r`` and
                          ``unbounded_r[tag]`` at the
                          end of t
========================= ============================= =====================

The check in cycle t reads only flops (``backlog_r``, ``entries_r``,
``unbounded_count_r``, ``bound3_r``) and the head's prepared values. The
report valids (``rel_valid_r`` and ``rel_end_valid_r``, in ``jsd_rob_out``
and again in ``jsd_disp_adm``) and the delayed-write valid
(``alloc_write_r``) are reset. ``rel_tag_r``, ``alloc_tag_r`` and
``alloc_charge3_r`` are not, and they are read only under those valids.

The bound stays safe. Every charge is added in the cycle of its
allocation, as before, and every release is taken off at the end of the
cycle after its report, which itself comes a cycle after the item has left
the output register. An item that leaves in cycle t is therefore still
counted in t+1 and t+2. Items can leave the output register in
back-to-back cycles, so the backlog can hold the charges of two items that
have left, each for up to two cycles, on top of the charges of the items
that have not. ``entries_r`` and ``unbounded_count_r`` are over by the same
two items at most, so the bound restarts up to two cycles later and never
earlier. The late release can hold a grant back by up to two cycles, and
it never admits a vector that the exact counts would refuse.

Since the reorder buffer hands out the entry of an item that has left
before its release is applied, ``entries_r`` can exceed the 64 entries by
one. With 64 items held, the head leaves in cycle t, its tag is allocated
again in t+1 and its release is applied at the end of t+2, so
``entries_r`` reads 65 in t+2. It cannot read 66, because an allocation
in the cycle after a release needs the count of the reorder buffer to have
been below 64 before it.

Assertions added or changed:

============================== ================= ==============================
assertion                      unit              check
============================== ================= ==============================
``a_entries_bound``            ``jsd_disp_adm``  ``entries_r`` at most
                                                 ``ROB_DEPTH`` + 1
``a_release_needs_entry``      ``jsd_disp_adm``  a registered report finds
                                                 ``entries_r`` above zero
``a_backlog_covers_release``   ``jsd_disp_adm``  a registered report finds
                                                 ``backlog_r`` at least the
                                                 charge it takes off
``a_release_one``              ``jsd_disp_adm``  ``i_rel_valid`` and
                                                 ``i_rel_end_valid`` are never
                                                 high together (new)
``a_end_cost``                 ``jsd_disp_adm``  an allocated end marker
                                                 carries ``COST_END`` (new)
``a_shadow_backlog``           ``jsd_disp_adm``  simulation only: a queue of
                                                 the charges in allocation
                                                 order gives ``backlog_r``,
                                                 ``entries_r`` and
                                                 ``unbounded_count_r`` one
                                                 cycle behind the reports
                                                 (new)
``a_release_kind``             ``jsd_disp_adm``  simulation only: each report
                                                 is of the kind and tag of the
                                                 oldest item in that queue, so
                                                 marker releases never
                                                 outnumber marker allocations
                                                 (new)
``a_alloc_kept_matches_head``  ``jsd_disp``      ``alloc_cost3_r`` and
                                                 ``alloc_live_r`` match the
                                                 queue head
``a_rob_end_report``           ``jsd_rob_check`` ``o_rel_end_valid`` comes
                                                 exactly in the cycle after
                                                 each end chunk is taken (new)
============================== ================= ==============================

``a_end_charged`` of ``jsd_disp``, ``a_alloc_cost_own`` and
``a_end_not_entry`` of ``jsd_disp_adm`` and ``a_end_no_backlog`` of
``jsd_disp_intake`` are removed. The first would fail in the mm build,
where a marker now has a charge of its own, and the others hold by
construction once a marker is an item with one charge.

Ports and parameters added or changed:

=================== ======================= ===================================
port or parameter   unit                    change
=================== ======================= ===================================
``o_rel_end_valid`` ``jsd_rob_out``,        new, one pulse per end marker that
                    ``jsd_rob``             has left
``i_rel_end_valid`` ``jsd_disp``,           new, wired from ``jsd_rob`` in
                    ``jsd_disp_adm``        ``jsd_top`` (``rel_end_valid``)
``i_alloc_end``     ``jsd_disp_adm``        new, the allocation is an end
                                            marker
``i_end_valid``     ``jsd_disp_adm``        removed, markers come on
                                            ``i_alloc_valid``
``i_alloc_out3``    ``jsd_disp_adm``        removed, ``i_alloc_cost3`` is the
                                            item's own charge
``i_alloc_cost3``,  ``jsd_disp_adm``        ``COST_W`` wide
``i_behind_cost3``
``o_wait_backlog3`` ``jsd_disp_intake``     removed, ``o_wait_cost3`` is the
                                            record's stored charge
``COST_END``        ``jsd_disp_adm``        new, the charge a marker release
                                            takes off
``COST_END_RUN``    ``jsd_disp_adm``        new, a marker's charge in the
                                            bound (3 in the mm build)
``END_CHARGED``,    ``jsd_disp_adm``        removed, with ``run_open_r``,
``CHARGE_W``                                ``carry_last_r``, ``carry_prev_r``
                                            and the backlog waiver
``ENDS_W``,         ``jsd_disp_intake``     removed
``CHARGE_W``
=================== ======================= ===================================

Besides the RTL of ``jsd_rob_out``, ``jsd_rob``, ``jsd_disp``,
``jsd_disp_adm``, ``jsd_disp_intake`` and the wiring of ``jsd_top``, the
change reaches everything that drives these ports: the dispatcher's
testbenches (``jsd_disp_tb``, ``jsd_disp_drain_tb``), the reorder buffer's
testbench (``jsd_rob_tb``), the formal harnesses of both units
(``jsd_disp_formal``, ``jsd_rob_formal``, ``jsd_rob_check``), and in the
design review note N5 and the reset table of ``jsd_disp_adm``.

The path from ``i_rel_tag`` through the table into ``backlog_r``, on which
``jsd_disp`` missed the clock alone in synthesis (-75.3 ps in the mm build
and -185.4 ps in the stream build, ``make synth-units UNIT=jsd_disp``),
now starts at ``rel_tag_r``. The full synthesis of the stream build also
missed by -91.3 ps from ``head_vrec_r`` into ``bound3_r``. The prepared
search end is therefore made zero for an unbounded vector when the record
moves to the head (``prep_of``), which takes the mux on the head's
unbounded bit off that path.

``jsd_disp`` now meets the clock alone in both builds (``make synth-units
UNIT=jsd_disp``, with ``VARIANT=stream`` for the stream build):

========== ================== ================== ==================
build      cells              registers          worst slack (ps)
========== ================== ================== ==================
mm         30,097 (30,163)    8,737 (8,714)      +108.9 (-75.3)
stream     29,529 (30,595)    8,596 (8,874)      +35.7 (-185.4)
========== ================== ================== ==================

The figures in parentheses are those of the 1.1 RTL. The worst path of
both builds is now in the context arbiter (``u_ctx_arb.mask_r``). The
admission's own endpoints meet by at least +268 ps (``bound3_r``, from the
head's record). ``jsd_rob`` meets alone by +16.5 ps with 74,648 cells and
14,351 registers, the same in both builds, against +112.2 ps with 74,780
cells on the 1.1 RTL. Its worst path is still ``i_chunk_ready`` into
``u_out.out_chunk_r`` through the load enable of the output register.
The end-marker report adds one load to that enable's first gate, and the
synthesis built the path two cells deeper (18 against 16).

End markers ahead of the head were not followed before. In the stream
build the backlog test was dropped with no entry ahead, and the bound that
charged the markers fell while the output was held. In the mm build the
markers were not charged at all. ``unit_disp_end_hold`` (``SCENARIO=7``,
``OUT_BYTES=8``, ``END_RUN=60``) and ``unit_disp_end_hold_mm``
(``SCENARIO=7``, ``END_RUN=60``) hold the output from the release of the
second-last vector of a live job at budget 8 until a run of 60 bad jobs
has been allocated and the first vector of the next job, 1x1 4096-QAM at
budget 1, waits at the head. On the admission without the release report
the stream test has 3 vectors late, the worst 81 cycles against 68
(``make test VARIANT=stream TESTS=unit_disp_end_hold``), and the mm test 12
late, the worst 91 cycles against 68 (``make test TESTS=unit_disp_end_hold_mm``).
In the stream test, runs of 25, 30 and 40 met the bound (at most 46, 51 and
61 cycles), because the end chunk of a bad job leaves the data mover in
about a cycle once the data ahead of it has gone. With the release report
both tests pass, and the worst vector behind a run takes 33 cycles in the
stream test and 63 in the mm test, against 68.

End markers were not charged before, and the stream build missed the bound
after the output had been held (``stream_result_bus_hold_gap`` and
``stream_result_bus_hold_jobs``, up to 98 cycles against 96 at budget 8).
We traced ``stream_result_bus_hold_jobs`` (seed 96) with a probe bound into
``jsd_disp_adm`` and ``jsd_sif_out``, which is not part of the project:

* Each vector has a 96-byte record (6 chunks and 12 output beats, charged
  16 cycles), and the output is the bottleneck. 500 cycles after the last
  stretch, every grant still came in the cycle after a release that brought
  the backlog down to exactly 96 cycles, with five records ahead. The bound
  was about 75 cycles then.
* The chunk queue of ``jsd_sif_out`` stayed full, so the reorder buffer
  released an entry only as fast as the queue gave up chunks, one per two
  output beats. Releases came 15 to 17 cycles apart within a job, and 19
  cycles apart across the end of job 31. The end chunk had taken a place in
  the queue, and it left the queue only once the byte buffer was empty.
* Job 32 subcarrier 0 was granted with five records and that end marker
  ahead of it, 37 chunks against the 36 that were charged, and it left 97
  cycles after its dispatch.

With the end marker charged, both tests give at most 95 cycles at budget 8
(``make test VARIANT=stream TESTS=stream_result_bus_hold_gap`` and
``TESTS=stream_result_bus_hold_jobs``). The testbench of ``jsd_disp`` has a
scenario of the same traffic (``SCENARIO=5``, and ``OUT_BYTES=8`` for the
stream build) with a model of the stream data mover's queue, buffer and
slice. With the old admission it fails on 12 vectors, 97 cycles against 96,
and with the new one its worst vector takes 94 cycles.

Charging end markers in the mm build as well cost one of the 48 vectors in
flight that ``top_result_bus_8x8`` and ``top_result_bus_hold_b`` require,
since 48 records of 12 cycles fill the 576 cycles of budget 128 exactly.
That was while the charge of a marker stayed in the backlog until the entry
allocated after it had left. It happened again with the release report when
the mm bound charged a marker a whole chunk. In ``top_result_bus_8x8`` the
4/3 cycle of the end marker of the first budget-128 job stayed in the
running bound through all of the second budget-8 job, whose grants the
bound paced at exactly their deadline, so they came two cycles later. The
48th vector of the second budget-128 job was then granted in the cycle of
that job's first release, and 47 were in flight. We traced this with a
probe bound into ``jsd_disp``, which is not part of the project. The mm
bound now charges a marker the one input cycle that it costs on a running
output, and the test has 48 vectors in flight again. The backlog keeps the whole chunk, which
``unit_disp_end_hold_mm`` needs: with one cycle there it fails at 80 cycles
against 68, because its model of the write data path gives an end chunk an
output cycle like a data chunk.

On the RTL with the release report, ``top_util_4x4_16`` measures 94.6%
engine utilization and ``stream_util_4x4_16`` 70.8% (listed as known), as
before. ``top_result_bus_8x8`` and ``top_result_bus_hold_b`` reach 48
vectors in flight, and every ``result_bus_hold`` test of both lists passes,
but for
``stream_result_bus_hold_end_run_long``, which still does not reach its
case (no first vector behind a run of three or more). ``top_abort_full``
and ``top_rob_full_unbounded`` fill the reorder buffer and pass with the
assertions of the late release.

The backlog used to carry at most three markers of a run (several bad
jobs, or jobs killed before any of their vectors, in a row), while the
bound charged all of them. After a stall the chunk queue of the stream data
mover is full of data chunks, so every marker that enters it holds back the
next record's release by the time of one data chunk leaving at the other
end, up to 8/3 cycles. With 96-byte records at budget 8, four records ahead
of a vector fill its backlog to 4 x 16 + 16 + 8 = 88 of its 96 cycles, and
a run of twelve adds nine uncharged markers, about 24 cycles.

``unit_disp_end_run`` builds this case (``SCENARIO=6`` with ``OUT_BYTES=8``):
twenty live jobs of 13 to 22 such vectors, each followed by twelve bad jobs,
with the output held as in ``SCENARIO=5``. With the old admission seven
vectors were late, all among the first two of a job behind a run: six at
102 to 113 cycles, and one at 241 cycles because a hold began after its
window.
Runs of 6, 8 and 16 markers (``END_RUN``) failed too, and runs of 3 and 4
passed. Runs of 30 and 45 also passed, because the channel store of the
testbench takes 1 to 20 cycles for each job end, so a run that long drains
while it arrives. With the new admission runs of 3, 4, 6, 8, 12, 16, 30, 45 and 60
meet the bound on seeds 1 to 3, and the worst vector behind a run of twelve
takes 81 cycles. At 30, two seeds check only four vectors behind a run,
fewer than the five that the test requires.

The 41-cycle allowance is a contract: an engine delivers the last result
beat of a vector, and the reorder buffer takes it, within 4 x budget + 41
cycles of the grant while the result bus is not oversubscribed. It is the
worst case of one engine whose result bus takes every beat:

* From the first load beat to the end turn a context needs at most
  4 x budget + m + 8 cycles for m load beats (up to 4): the load register,
  up to four cycles to its root turn, the root turn, one turn per visit and
  the end turn.
* The result buffer of an engine holds one result of n beats for n + 2
  cycles. When the other three contexts end in the three cycles before a
  context, three results are ahead of it, and its last beat leaves
  3 (n + 2) - 3 + (n + 2) cycles after its end turn, 29 cycles for n = 6
  (8x8 4096-QAM soft output).
* A context whose result has been taken can end again while the buffer is
  still busy. A search of budget 1 ends no earlier than 11 cycles after
  the capture of the previous result, and a vector killed at its root turn
  has a one-beat result. We worked through such orders of ends by hand and
  found none that waits longer than 29 cycles. No proof covers six-beat
  results (Jungfrau-SD formal proofs, section Engine progress).

This gives 4 + 8 + 29 = 41 cycles. The queue of three results exceeds the
earlier allowance of 32 cycles by 9. ``unit_disp_drain`` loads four 8x8
4096-QAM soft vectors of budgets 11 down to 8 back to back into one engine
at every alignment of the issue rotation, so that the four searches end in
consecutive cycles, and fails any vector whose last result beat comes
later than the allowance of ``jsd_disp`` permits. Its worst vector takes
exactly 4 x budget + 41 cycles. On a copy of ``jsd_disp`` with the
32-cycle allowance the test fails on 32 vectors. The head's own search end
plus its largest record (7 chunks, 14 cycles) and one release cycle stays
within the 64 cycles of the bound, which ``jsd_disp`` checks at
elaboration. Engine utilization at the operating point is 94.6% with the
41-cycle allowance (``make test TESTS=top_util_4x4_16``), against 94.5%
with 32 cycles.

The rule of the design review (Design review, section Second review, row
S6), which adds the transfer of every unreleased result to the latest
search end, is stricter than needed. At the utilization point 48
unreleased vectors would add 64 cycles to a search end of
4 x budget + 32 and block grants in steady state.

Bound step
~~~~~~~~~~

``jsd_disp_adm`` forms every case of the next bound from flops, and the
grant, the allocation of an entry without a search (a killed entry or an
end marker) and the test for entries ahead only choose among them. B is
the bound, S the head's search end, O its output time and A the charge of
the allocated entry in the bound. Every charge is 3 or more, so only the
idle case needs the floor at zero.

======================== ==================================================
case                     next bound (thirds of a cycle)
======================== ==================================================
grant                    ``alone3`` if S is above B, else B + ``step3``
grant, nothing ahead     ``alone3``
entry without a search   B + A - 3
the same, nothing ahead  A - 3
no event                 B - 3, or 0 if B is 3 or less
no event, nothing ahead  0
======================== ==================================================

The head's values are prepared when its record moves to the head
(``prep_of``):

=============== ==================================== ======================
field           value                                used by
=============== ==================================== ======================
``step3``       O - 3                                grant
``alone3``      S + O - 3 (O - 3 when unbounded)     grant
``room3``       deadline - O                         check: B <= ``room3``
``deadline3``   3 (4 x budget + 64)                  backlog check
``search3``     3 (4 x budget + 41), 0 if unbounded  grant: S above B
=============== ==================================== ======================

The deadline is at least 192 thirds and O at most 127, so ``room3`` never
goes below zero, and the check needs no add. The two sums with B are
carry-select adds of 4-bit blocks written out in the RTL. Before, the full
synthesis of the stream build timed a path from the head's unbounded flag
through the compare and the add of the grant case into ``bound3_r`` at
-124.1 ps (``make synth VARIANT=stream``), so the late grant had been put
in front of the arithmetic. A sum that carries out saturates at
``TIME3_MAX``, which the bound never comes near (about 20,700 thirds with
65 items ahead, each charged at most 127). ``a_bound_no_carry`` checks this
in simulation. The check reads its own copy of the head's unbounded flag
(``head_unbounded_r``), kept apart in synthesis from the copy that the
grant writes into the entry table (``i_grant_unbounded``) and that the load
beat carries.

Grant order
-----------

Live vectors are granted in the order of their reorder-buffer entries.
Killed vectors and end markers also take an entry each, but they are never
granted and leave without a search. Any number of entries can therefore be
allocated and released between two grants, and the 6-bit tags can wrap in
between. In the stream build, for example, the y records that the
ingress took in before an abort still reach ``jsd_disp``, each as a killed
vector. In ``stream_abort_stalled_next`` the last live vector of job 0 is
followed by 62 killed vectors and its end marker, so the first vector of
job 1 gets the same tag as that last grant, 64 entries later.

The simulation check ``a_grant_in_order`` of ``jsd_disp`` therefore keeps
the tags of the live entries that are allocated and not yet granted, and
requires every grant to take the oldest of them. At most two wait, the head
and one entry behind it (``a_grant_waiting_two``). The check used to compare
tag distances from the last grant, which read 64 entries as none, so it
fired on that grant although the logic was right. The logic did not change.
``unit_disp_killed_wrap`` puts killed jobs of 56 to 68 vectors between live
jobs of two vectors, so that 59 to 71 entries are allocated from one grant
to the next. It fails with the old check and passes with the new one.

Q^H requests
------------

``jsd_qhy`` keeps two Q^H copies: ``copy_r``, which the multipliers read, and
``next_copy_r``, where a response lands while ``copy_r`` is still in use. A
landed copy moves up in the cycle the current group issues its last row. A
response that arrives in that cycle with ``next_copy_r`` empty is written
into ``copy_r`` directly, so groups follow each other without a bubble.

A group's request leaves with its first y record when the group is live at
the head of the y buffer and a claim is free. A group that is already killed
there sends no request and takes no claim. Claims (``claims_r``) count the
copies that requested groups hold or are owed:

* a claim is taken when the request leaves;
* a live group returns it in the cycle its last record issues its last row,
  which is also the cycle its copy is freed;
* a requesting group whose first record reaches the issue stage killed
  returns it at once. A landed copy is freed in the same cycle. Otherwise
  the group's own response is marked for dropping (``drops_r``), or dropped
  directly if it lands in that cycle.

Responses come back in request order, and every group ahead of a killed
group has taken its response or marked it, so a mark always falls on the
group's own response. A response is always taken at once (``o_qhrsp_ready``
is high while any request is in flight), because a held response would keep
the QR from writing its results.

An eoj record waits at the issue stage until no marked response is
outstanding. ``jsd_hbuf`` frees the job's slots once the eoj has passed, and
a request of the job still queued there would wait for a slot that never
becomes ready, which blocks every later request.

At most two requests hold a claim and at most two more are marked for
dropping, all from the one killed job ahead of its eoj, so at most four
requests are in flight. The assertions ``a_claims_bound``,
``a_drops_one_job`` and ``a_flight_claimed_or_dropped`` check these bounds.
The channel store serves one request at a time, so a request can wait there
for its slot while the next one waits in ``jsd_qhy``. ``o_qhreq_valid`` and
``o_qhreq_slot`` are registered, so the interface holds no path through both
units.

At reuse 1 a group is one vector and issues in c cycles (1 for 2x2, 2 for
4x4, 8 for 8x8). With two claims ``jsd_qhy`` keeps up with a QR that takes
P cycles per matrix as long as a response lands within about 2P - c cycles
of the claim return that let its request leave, which is 7 cycles for 2x2
and 14 for 4x4. This bound follows from the claim rule. It is not measured
at the top level.

The vector rate at reuse 1 was measured at the top level with the memory
always ready and read latencies up to 40 cycles:

==============  ==========  =============  ==========  ============  =====================================
shape           QR cycles   QR rate        window      vectors per   make target
                per matrix  (vectors per   (dispatch)  cycle
                            cycle)
==============  ==========  =============  ==========  ============  =====================================
2x2 4-QAM LLR   4           0.250          200 to 456  0.176         ``make test TESTS=top_rate_r1_2x2``
4x4 16-QAM LLR  8           0.125          100 to 228  0.129         ``make test TESTS=top_rate_r1_4x4``
==============  ==========  =============  ==========  ============  =====================================

Each figure is the number of dispatches in the window over the cycles that
``CYCLES`` counts across it. The pass mark of each test is 95% of the QR
rate, counted from the 40th dispatch (128 dispatches in 540 cycles for 2x2,
64 for 4x4).

* The 2x2 run reaches about one vector per 5.7 cycles and misses its
  bound, so ``top_rate_r1_2x2`` is listed as a known issue. On the QR as it
  stood before its move to shared steps, a probe outside the testbench
  counted a matrix about every 6.5 cycles at the QR and Q^H requests that
  followed its results one for one. That probe has not been repeated on the
  present QR.
* The 4x4 figure lies above the QR rate, so its window is not a steady
  state. The QR finished matrices ahead of dispatch before the window
  opened, and part of that lead is used up inside it. The figure shows
  that nothing behind the QR holds the rate back, but not that the QR
  itself keeps its 8 cycles per matrix. ``top_rate_r1_4x4_steady`` opens
  its window at dispatch 400, once that lead is spent, and measures 0.1250
  vectors per cycle, one matrix per 8 cycles (Jungfrau-SD verification,
  section Steady vector rate at reuse 1). No count of QR handshakes over a
  window has been added.

Clip pipeline
-------------

``jsd_qhy_clip`` forms C = min(MAX, ceil(clip 2^t / sigma2inv)) exactly, by
radix-4 long division in 15 stages, one vector per cycle. Every stage holds
at most one 18-bit compare and subtract per quotient digit, and there is no
multiplier.

=========  ==========================================================
stage      contents
=========  ==========================================================
S1         t = ``llr_shift`` + 2E
S2         dividend clip 2^t, saturation test, 3 sigma2inv
S3 to S14  one radix-4 step each: two dividend bits brought down, digit
           0 to 3 from compares with 1, 2 and 3 sigma2inv, remainder
S15        ceiling (quotient plus one if the remainder is not 0) and MAX
=========  ==========================================================

The quotient fits its 24 bits exactly when the dividend bits above them are
below sigma2inv, so S2 saturates otherwise, and also for sigma2inv = 0 and
for t of 40 or more. The high dividend bits then form the first remainder,
and the 24 low ones are brought down two per step while the quotient digits
shift in behind them. An assertion checks that every remainder stays below
sigma2inv.

The join buffer keeps eight vectors between issue and output. The head may
leave in the cycle its clip arrives, so an entry is held 16 cycles, and a
4x4 vector issued every second cycle leaves at full rate.

Timing details
--------------

* The reset input drives only a row of plain flops in ``jsd_top``: one
  copy for the top, one per unit and one per engine, kept apart in
  synthesis. Every unit therefore enters and leaves reset one cycle after
  ``i_rst_n``. In that cycle the handshakes at the top's ports (the APB
  select and ready, the interrupt and every AXI and AXI-Stream valid and
  ready) are held off by ``i_rst_n`` itself, so the units and the buses see
  the same transfers.
* ``jsd_disp`` keeps the release time and kind of the entry it is
  allocating in flops beside the request, so the admission bound no longer
  reads through the wait queue. The set of eligible contexts is registered,
  worked out a cycle ahead from the next requests and mask.
* ``jsd_disp_adm`` works the next bound out for every value of the grant,
  of the allocation of an entry without a search and of the test for
  entries ahead, and picks one at the end (section Bound step).
* ``jsd_dma`` keeps the head entry of its job table for each of its five
  parts in flops (``job_head_r``), so that no part reads its job through
  the table's select on its own pointer. When a part pops its job, its head
  is loaded with the next entry, and a launch into the entry that becomes
  the head is loaded directly. The head equals the table entry at the
  part's pointer whenever that entry is valid (``a_head_matches``), so no
  latency changes.
* The H and y packers of ``jsd_dma`` register the dead bit of their own job
  (``job_dead_r``) from the dead bits of the next cycle, which ``jsd_dma``
  forms from the killed input, the new errors and the retirements. The
  flop equals the job's dead bit in the same cycle (``a_job_dead``), so a
  kill stops a packer in the same cycle as before.
* The H and y packers keep their word buffers as rings with a read and a
  write pointer. A beat that is taken is written at the write pointer
  whatever leaves in the same cycle, and a beat or record that leaves is
  read at the read pointer, so only the take reaches the buffer flops, as a
  write enable per word. Before, the words were shifted down by what left,
  and the emit decision and the fill position worked out from it reached
  every buffer word (``u_hpack.buf_r`` at +110.9 ps and ``u_ypack.buf_r`` at
  +9.9 ps in the full mm run, ``make synth``, on the RTL before this change).
* The write engine of ``jsd_dma`` works the fill end of a chunk, which
  decides the beat push and the burst cut, from its own copy of the flag
  for the start of the job's region (``fresh_fill_r``), kept apart in
  synthesis. The other copy selects the byte rotation, the old beat and the
  beat address, about 200 loads.
* ``jsd_sif_out`` shifts and fills its byte buffer without the kill test,
  which came through the job table's select in ``jsd_sif`` into every
  buffer byte. The count of a dead job is cleared in the cycle the kill is
  seen, so the bytes written then are never sent.
* The y fetcher adds a burst only to the beat bits of the address inside
  its 4 KB page. The page number comes from a copy kept one ahead
  (``page_next_r``), chosen by the carry out of the page. No burst crosses
  a page, so a carry out means that the burst ends it.
* ``jsd_qhy_mac`` registers each lane's y twice, and each copy feeds two of
  the four real products, so the multiplier selects of one sample are not
  shared. Each product is split at the middle of y, so a stage holds an
  18x8 multiply. The two halves pass the adder tree apart and are joined at
  the row select, with no change in latency.
* ``jsd_csr`` adds into the low 32 bits of each 64-bit counter and carries
  into the high half one cycle later. A ``_LO`` read captures the high half
  with any carry still on its way, so software sees exact 64-bit values.
  The group count of a descriptor is divided one quotient bit per cycle.
  Its region sizes are then formed in two more launcher states: ``L_PART``
  registers 16x4 partial products and the extra group of a remainder, and
  ``L_SIZE`` adds them. ``L_PART`` adds one cycle to every launch.
* ``jsd_rob_scale`` forms four 24x4 products of each lane's difference and
  sigma2inv in S4, adds them in pairs in S5 and joins the pairs in S6. The
  rounding half is not added to the product. The last stage shifts by t-1
  and adds the dropped bit, which gives the same bytes as rounding the
  whole product. The split makes the scaling path one cycle longer than a
  single product would. Each lane reads its own copy of sigma2inv, kept
  apart in synthesis, so the multiplier selects do not fan out to all 16
  lanes.

The paths that these changes address were measured alone in synthesis
before and after them (``make synth-units UNIT=jsd_dma``, ``UNIT=jsd_disp``
with ``VARIANT=mm`` and ``VARIANT=stream``, and ``UNIT=jsd_sif
VARIANT=stream``), with the synthesis built for the clock of the SDC, before
it took the derate of "Jungfrau-SD implementation", section Synthesis. Each
figure is the worst slack of the endpoint group in the endpoint report, from
whatever start:

================================= ======= =========== =================
endpoint                          build   before (ps) after (ps)
================================= ======= =========== =================
``u_ypack.u_out_skid.out_data_r`` mm      +580.2      +910.6
``u_ypack.buf_r``                 mm      +143.7      +1,483.6
``u_hpack.buf_r``                 mm      +505.2      +1,424.3
``u_yfetch.addr_r``               mm      +173.1      +215.7
``u_adm.bound3_r``                mm      +268.2      +869.6
``u_adm.bound3_r``                stream  +325.8      +746.5
``u_out.buf_r`` (``jsd_sif``)     stream  +377.6      +527.8
================================= ======= =========== =================

Before, the first three started at ``job_rd_r``, the y fetch address at
itself and the bound at the head's unbounded flag. After, the worst path
into the y fetch address starts at the ``i_alloc_ready`` input, which the
SDC gives 40% of the period, and runs through the read channel's grant
into the address enable. The same start had +412.7 ps there before, so
that input path lost about 200 ps, and it is not the path from the address
itself. The egress buffer of ``jsd_sif`` starts at the reset input in both
runs. The full synthesis (``make synth``) gives the
same logic less slack, because its wires grow with the area of the whole
netlist, and it was not run on this RTL. Alone, ``jsd_dma`` grew from
32,038 to 33,742 cells, and its worst path is now ``i_alloc_ready`` into
the read channel's burst count (+127.9 ps). Run again with the derate on
the same RTL, the unit syntheses give +627.6 ps into the y packer's output
slice, +674.6 ps into the stream build's bound and +165.5 ps into the y
fetch address, which is then the worst path of ``jsd_dma`` (33,857 cells),
again from ``i_alloc_ready``.

The layouts of the changed units (``make pnr-layout UNIT=jsd_dma`` and
``UNIT=jsd_disp`` in both builds) route with no violation and pass their
checks. Slacks are setup and hold in ps, and ``jsd_sif`` was laid out
again only within ``make pnr`` ("Jungfrau-SD implementation", section Full
builds):

============= ======= ============== ============== ==========
unit          build   WC             BC             skew (ps)
============= ======= ============== ============== ==========
``jsd_dma``   mm      +272.3 / +42.3 +382.5 / +19.8 27.2
``jsd_disp``  mm      +143.7 / +15.9 +333.1 / +12.7 21.8
``jsd_disp``  stream  +70.3 / +16.5  +297.6 / +15.9 17.7
============= ======= ============== ============== ==========

The worst setup path of each layout runs from an input port (``i_rst_n``
into ``jsd_dma``, ``i_killed`` into the R request of ``jsd_disp``), none of
them through the logic changed here.
