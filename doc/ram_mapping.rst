===========
RAM mapping
===========

Every array in the bridge goes through one of two wrappers. ``bth_ram_sp`` is a single-port RAM and ``bth_ram_1r1w`` has one read port, one write port and a bit write mask. An array of at most ``FLOP_MAX_BITS`` bits (4,096 unless the instance sets it) is built from flops inside the wrapper. A larger one is tiled out of ASAP7 macros: single-port arrays out of the ``fakeram`` macros, which have no write mask, and 1R1W arrays out of the ``fakeregfile`` macros, which have a bit mask. Setting ``FLOP_MAX_BITS`` to 0 forces macros for an array of any size.

Port behaviour
==============

Both wrappers read synchronously with one cycle of latency, in flops and in macros alike.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - case
     - result
   * - read in cycle N
     - ``read_data`` holds the word in cycle N+1 only. In later cycles it is undefined until the next read.
   * - single-port write
     - ``enable`` with ``write_enable`` writes the word. ``read_data`` is undefined in the next cycle.
   * - 1R1W read and write of one address in one cycle
     - The read returns the old contents. The user forwards the new data where it needs it.
   * - 1R1W write mask
     - A set mask bit writes that data bit, and a clear one keeps the stored bit.
   * - reset
     - The storage is never reset and starts with unknown contents. Arrays whose contents matter after reset must be cleared by their owner.

The macro simulation models drive unknown read data in every cycle that does not follow a read, so a design that relies on held read data fails in simulation. The models sit in ``rtl/common/macro_models`` and are used by simulation and lint only. Synthesis takes the macros as black boxes from the PDK's Liberty and LEF views.

Tiling
======

The wrapper picks one macro type per array. For each candidate it counts the tiles in depth and width and adds up their footprint, taking the LEF size plus the 2 um placement halo on every side, so that a small macro pays for its halo. The smallest total wins, and a tie goes to the fewer tiles. The low address bits go to every tile, and the bits above them pick the tile row, which is enabled alone. The row of a read is registered and selects the read data in the next cycle. Unused bits of the last tile column are written as zero (single-port) or masked off (1R1W).

The 1R1W wrapper does not use ``fakeregfile_128x64`` (8.36 x 33.60 um), although it would be the smallest for 128-deep arrays. Its signal pins are small M4 squares on one edge, and its own M4 supply straps lie only 24 nm from them (72 nm in the other register files). The router's pin access wires fall in that gap and break the M4 spacing rules, which no halo or blockage in the layout settings cured. A 128-deep array therefore takes two rows of ``fakeregfile_64x64``, at 187 um2 more macro area per replaced macro.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - macro
     - words x bits
     - kind
     - LEF size (um)
   * - ``fakeram7_256x256``
     - 256 x 256
     - single port
     - 33.25 x 84.00
   * - ``fakeram7_64x256``
     - 64 x 256
     - single port
     - 33.25 x 46.80
   * - ``fakeram_256x128``
     - 256 x 128
     - single port
     - 16.72 x 84.00
   * - ``fakeram_256x64``
     - 256 x 64
     - single port
     - 16.72 x 42.00
   * - ``fakeram7_128x64``
     - 128 x 64
     - single port
     - 16.72 x 21.60
   * - ``fakeregfile_64x64``
     - 64 x 64
     - 1R1W, bit mask
     - 8.36 x 28.00
   * - ``fakeregfile_32x46``
     - 32 x 46
     - 1R1W, bit mask
     - 6.08 x 16.80

Mapping of the bridge's arrays
==============================

The table gives what the wrappers select for the arrays of the plan, per instance. Tiles are given as rows by columns.

.. list-table::
   :header-rows: 1
   :widths: 28 16 12 24 20

   * - array
     - words x bits
     - wrapper
     - macro
     - tiles
   * - slice data bank (8 per slice)
     - 512 x 512
     - sp
     - ``fakeram7_256x256``
     - 2 x 2
   * - dirty mask bank (8 per slice)
     - 512 x 64
     - sp
     - ``fakeram_256x64``
     - 2 x 1
   * - tags, one array per slice
     - 512 x 368
     - 1r1w
     - ``fakeregfile_64x64``
     - 8 x 6
   * - tags, one array per way
     - 512 x 46
     - 1r1w
     - ``fakeregfile_64x64``
     - 8 x 1
   * - owner plane
     - 64 x 320
     - 1r1w
     - ``fakeregfile_64x64``
     - 1 x 5
   * - leaf bitmap (``FLOP_MAX_BITS`` 0)
     - 64 x 64
     - 1r1w
     - ``fakeregfile_64x64``
     - 1 x 1
   * - MSHR keep masks
     - 128 x 64
     - 1r1w
     - ``fakeregfile_64x64``
     - 2 x 1
   * - link tracker table
     - 128 x 64
     - 1r1w
     - ``fakeregfile_64x64``
     - 2 x 1
   * - slice-to-link queue
     - 32 x 660
     - 1r1w
     - ``fakeregfile_32x46``
     - 1 x 15
   * - slice-to-link aside queue
     - 32 x 662
     - 1r1w
     - ``fakeregfile_32x46``
     - 1 x 15
   * - port response buffer
     - 128 x 256
     - sp
     - ``fakeram7_128x64``
     - 1 x 4
   * - port response buffer
     - 128 x 256
     - 1r1w
     - ``fakeregfile_64x64``
     - 2 x 4
   * - command queue
     - 64 x 91
     - 1r1w
     - ``fakeregfile_64x64``
     - 1 x 2
   * - completion queue (``FLOP_MAX_BITS`` 0)
     - 64 x 26
     - 1r1w
     - ``fakeregfile_64x64``
     - 1 x 1

A tag array per way wastes 18 bits of every macro word, so eight of them take 64 macros where one 368-bit array takes 48. Because the register file has a bit mask, the single array can still write one way at a time.

The leaf bitmap holds exactly 4,096 bits, which is flops by default. It would cost 4,096 flip-flops that way, so its instance sets ``FLOP_MAX_BITS`` to 0 to keep it in a macro within the flip-flop budget. The completion queue holds only 1,664 bits, but one macro takes less area than that many flops, so its instance does the same.

Macro counts
============

The table gives the macros of each build as ``make synth`` keeps them. The MSHR payload RAM (128 x 164) is tiled from 2 x 3 ``fakeregfile_64x64``, but nobody reads the bits of its third column, so synthesis drops those two macros in every slice.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - macro
     - LEF area (um2)
     - large build
     - small build
   * - ``fakeram7_256x256``
     - 2,793.00
     - 64
     - 32
   * - ``fakeram_256x64``
     - 702.24
     - 32
     - 16
   * - ``fakeregfile_64x64``
     - 234.08
     - 281
     - 143
   * - ``fakeregfile_32x46``
     - 102.14
     - 150
     - 60
   * - total
     -
     - 527 (282,322 um2)
     - 251 (140,214 um2)

FIFOs in RAM
============

``bth_fifo`` uses the same rule. Up to ``FLOP_MAX_BITS`` it is a ring of flops, and an entry pushed in cycle N is at the output in cycle N+1. A larger FIFO keeps its body in a ``bth_ram_1r1w`` and prefetches into a two-entry output stage, so ``pop_data`` always comes from flops. A push into an empty FIFO bypasses the RAM and appears in cycle N+1 as well, and an entry that passes through the RAM appears by cycle N+3. The stage sustains one pop per cycle. To do so it takes ``pop_ready`` into the RAM read enable, which is a combinational path from the consumer to the macro pins. In both kinds a full FIFO takes no push in the cycle it pops, so a one-entry FIFO runs at half rate.
