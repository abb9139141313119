Memories
========

Every RAM in the design sits behind one of two wrappers in ``rtl/common``.
``jsd_ram_1p`` has one port that reads or writes, and ``jsd_ram_2p`` has one
read port and one write port that may both be used in the same cycle. An
array of at most 4,096 bits stays in flops inside the wrapper. A larger array
is built from ASAP7 macros, tiled in width and depth, so the units never
instantiate a macro themselves.

Both wrappers behave the same in flops and in macros, and the unit tests run
both forms against the same checks.

Ports
-----

.. list-table:: ``jsd_ram_1p``
   :header-rows: 1
   :widths: 20 15 65

   * - Port
     - Width
     - Function
   * - ``i_en``
     - 1
     - Access this cycle.
   * - ``i_we``
     - 1
     - Write when ``i_en`` is high, read otherwise.
   * - ``i_addr``
     - ``ADDR_WIDTH``
     - Word address, below ``DEPTH``.
   * - ``i_wdata``
     - ``WIDTH``
     - Write data. There is no write mask.
   * - ``o_rdata``
     - ``WIDTH``
     - Read data, registered.

.. list-table:: ``jsd_ram_2p``
   :header-rows: 1
   :widths: 20 15 65

   * - Port
     - Width
     - Function
   * - ``i_rd_en``, ``i_rd_addr``
     - 1, ``ADDR_WIDTH``
     - Read request.
   * - ``o_rd_data``
     - ``WIDTH``
     - Read data, registered.
   * - ``i_wr_en``, ``i_wr_addr``, ``i_wr_data``
     - 1, ``ADDR_WIDTH``, ``WIDTH``
     - Write request. There is no write mask.

``ADDR_WIDTH`` is ``$clog2(DEPTH)``, and at least 1. ``DEPTH`` need not be a
power of two. Both wrappers also take ``i_clk`` and ``i_rst_n``.

Timing
------

- Read data appears in the cycle after the read and holds until the next read
  (``jsd_ram_2p``) or the next access (``jsd_ram_1p``), or until reset.
- A write to ``jsd_ram_1p`` leaves ``o_rdata`` undefined until the next read.
  The macro models drive x there, so a unit that relies on it fails in
  simulation.
- A read and a write of the same address in the same cycle of ``jsd_ram_2p``
  return the old data. The write is seen by every later read.
- The contents survive reset. Nothing in a wrapper is initialized, so a unit
  must write a word before it reads it.
- An address at or above ``DEPTH`` is an error, flagged by an assertion.

Macro choice
------------

The macro is chosen from ``DEPTH`` by the tables below. ``MACRO_DEPTH`` and
``MACRO_WIDTH`` name another macro of the same kind where the rule fits badly,
for example a shallow, wide array (``MACRO_DEPTH=64``, ``MACRO_WIDTH=256``)
that would otherwise take many narrow 32-word tiles. A pair that names no
macro stops elaboration.

.. list-table:: ``jsd_ram_1p`` (one-port SRAM, no write mask)
   :header-rows: 1

   * - ``DEPTH``
     - Macro
     - Tiles
   * - 1 to 32
     - ``fakeram_32x46``
     - in width
   * - 33 to 64
     - ``fakeram7_64x256``
     - in width
   * - 65 to 128
     - ``fakeram7_128x64``
     - in width
   * - 129 to 1,024
     - ``fakeram_256x128``
     - in width and depth
   * - over 1,024
     - ``fakeram7_2048x39``
     - in width and depth

.. list-table:: ``jsd_ram_2p`` (1R1W register file)
   :header-rows: 1

   * - ``DEPTH``
     - Macro
     - Tiles
   * - 1 to 32
     - ``fakeregfile_32x46``
     - in width
   * - 33 to 64
     - ``fakeregfile_64x64``
     - in width
   * - over 64
     - ``fakeregfile_128x64``
     - in width and depth

Any other macro of the platform can be chosen by the two parameters:
``fakeram7_64x21``, ``64x25``, ``64x28``, ``256x32``, ``256x34``,
``256x256``, and ``fakeram_64x20``, ``64x22``, ``256x64``, ``512x8``.

Tiling
------

A wrapper of ``ROWS`` x ``COLS`` tiles uses ``ROWS = ceil(DEPTH / macro
depth)`` and ``COLS = ceil(WIDTH / macro width)``. The low address bits go to
every tile. The high bits select a row of tiles, and only that row is enabled.
The row of a read is registered and selects the read data one cycle later.
A wrapper of one row has no such register, because its read data comes
straight from the single row of tiles, and the register would only lengthen
the read path.
Write data is padded with zeros up to the tiled width, and the padding is
dropped from the read data. A register file gets a write mask of all ones.

Macro models
------------

``rtl/macros`` holds behavioral models with the macros' own module and pin
names, written from the pin lists and timing arcs of the platform's LEF and
Liberty views. They are listed in ``rtl/macros/jsd_macros_sim.f``, which is
for simulation and lint only. Synthesis keeps the macros as black boxes.

- The SRAM model writes when ``ce_in`` and ``we_in`` are high and reads when
  ``ce_in`` is high and ``we_in`` low. Its output holds while ``ce_in`` is low
  and is x after a write.
- The register-file model reads on ``ren_in`` and writes on ``wen_in`` under
  ``wmask_in``. A read beside a write of the same address returns the old
  data.

The platform's register-file views state no outcome for that collision. We
rely on the old-data behavior of the model, and a real macro must be checked
for it before tape-out.

Landing buffer
--------------

The read landing buffer of the mm build (``jsd_dma_rbuf``) is one
``jsd_ram_2p`` of 384 x 128 bits, built from ``fakeregfile_128x64`` in 3 x 2
tiles. It is addressed as 24 blocks of 16 beats, block number in the high
bits and beat in the low four. A free mask of 24 bits lists the free
blocks, and a granted burst takes the lowest one. Each stream keeps two
queues of its blocks, with the block number and burst length. The landing
queue gives the write address of each returning beat and is popped by the
burst's last beat. The read queue gives the read address and is popped
when the burst's last beat is read, which also returns the block to the
mask. The entries hold no job and no response code. The job of each burst
is kept in the read channel's FIFO of bursts in flight (one per AXI ID),
which charges a read error to its job, and in the packer's command queue,
which tells the packer which beats to discard for a killed job. The rule
by which a stream may take a block is given in Jungfrau-SD
microarchitecture, section Read landing buffer.

A block is given back only after its last read has been issued, and the
first beat of its next burst comes at least two cycles later, so the
buffer does not rely on the old-data rule for a read beside a write.

FIFO
----

``jsd_fifo`` keeps its entries in flops up to 4,096 bits. A larger FIFO keeps
them in a ``jsd_ram_2p`` and prefetches the head into a two-entry output
buffer, which sustains one push and one pop per cycle. An entry written to an
empty FIFO is then offered three cycles later instead of one. In both forms
``o_push_ready`` and ``o_pop_valid`` come from registers, so neither depends on
the other side in the same cycle, and a push to a full FIFO is refused even
when it pops in the same cycle.

Tests
-----

The unit tests in ``dv/unit/common`` run under ``make test`` for both
variants. Each one compares a wrapper with an array model on random traffic,
with a reset in mid-run, and checks the tile grid that the wrapper built.

.. list-table::
   :header-rows: 1

   * - Test
     - Configuration
     - Form
   * - ``common_ram_1p_flops``
     - 20 x 16
     - flops
   * - ``common_ram_1p_macro``
     - 64 x 300
     - ``fakeram7_64x256``, 1 x 2 tiles
   * - ``common_ram_1p_tiled``
     - 600 x 200
     - ``fakeram_256x128``, 3 x 2 tiles
   * - ``common_ram_1p_chosen``
     - 512 x 20, macro named
     - ``fakeram_512x8``, 1 x 3 tiles
   * - ``common_ram_1p_deep``
     - 3,000 x 40
     - ``fakeram7_2048x39``, 2 x 2 tiles
   * - ``common_ram_2p_flops``
     - 16 x 32
     - flops
   * - ``common_ram_2p_flops_odd``
     - 20 x 16
     - flops
   * - ``common_ram_2p_macro``
     - 32 x 384
     - ``fakeregfile_32x46``, 1 x 9 tiles
   * - ``common_ram_2p_tiled``
     - 200 x 70
     - ``fakeregfile_128x64``, 2 x 2 tiles
   * - ``common_fifo_ram``
     - FIFO of 40 x 120
     - ``fakeregfile_64x64``, 1 x 2 tiles
