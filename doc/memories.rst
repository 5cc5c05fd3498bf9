RAM wrappers
============

Every RAM of the design sits behind one of two wrappers in ``rtl/common``.
``lvf_sram_1rw`` is a single-port RAM and ``lvf_sram_1r1w`` has one read port
and one write port. You give the depth and width as parameters, and the
wrapper builds the array from the ASAP7 macros of the reference flow or, for
small arrays, from flops. Arrays of up to 4,096 bits are built of flops,
because the flow takes such memories as they are and a macro would be mostly
empty. Larger arrays are built of macros, because the flow refuses a memory
of more than 4,096 bits.

Ports
-----

.. list-table:: ``lvf_sram_1rw``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``en``
     - in
     - 1
     - access in this cycle
   * - ``we``
     - in
     - 1
     - the access is a write of ``wdata`` to ``addr``, else a read
   * - ``addr``
     - in
     - log2(DEPTH)
     - word address
   * - ``wdata``
     - in
     - WIDTH
     - write data, whole word
   * - ``rdata``
     - out
     - WIDTH
     - read data

.. list-table:: ``lvf_sram_1r1w``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock of both ports
   * - ``ren``
     - in
     - 1
     - read ``raddr`` in this cycle
   * - ``raddr``
     - in
     - log2(DEPTH)
     - read address
   * - ``rdata``
     - out
     - WIDTH
     - read data
   * - ``wen``
     - in
     - 1
     - write ``waddr`` in this cycle
   * - ``waddr``
     - in
     - log2(DEPTH)
     - write address
   * - ``wdata``
     - in
     - WIDTH
     - write data
   * - ``wmask``
     - in
     - WIDTH
     - bit mask, a set bit writes that bit of ``wdata``

Timing
------

A read returns its word in ``rdata`` in the cycle after the read. ``rdata``
then holds that word until the next read, through idle cycles and writes.

Note that the macro wrappers rely on each macro holding its output from one
read to the next. The ASAP7 macros are abstract views whose Liberty files give
timing but no function, so this hold is an assumption of the design, and the
simulation models make the same one. A memory that drives its output unknown
while it is not read needs a holding register in the wrapper.

The single-port RAM writes whole words, because fakeram7 has no usable write
mask. Store a partial update as a read followed by a write.

In the two-port RAM, a read and a write of the same address in one cycle
return the old data, and the new data is seen by the next read.

``DEPTH`` must be at least 2. It need not be a power of two, and the words
above ``DEPTH`` must never be addressed.

Contents after reset
--------------------

The arrays have no reset. Their contents are unknown after power-up, and the
simulation models start with every bit unknown (X), so a read of a word that
was never written returns X. A unit that needs known contents clears its
arrays by writing every word after reset, and it must accept no request that
reads the array before that walk ends.

Macro shapes
------------

The macros are the fakeram7 and fakeregfile shapes of the ASAP7 platform.

.. list-table::
   :header-rows: 1

   * - Macro
     - Words
     - Bits
     - Used by
   * - ``fakeram7_256x256``
     - 256
     - 256
     - ``lvf_sram_1rw``
   * - ``fakeram7_64x256``
     - 64
     - 256
     - ``lvf_sram_1rw``
   * - ``fakeram7_2048x39``
     - 2048
     - 39
     - ``lvf_sram_1rw``
   * - ``fakeram7_256x32``
     - 256
     - 32
     - ``lvf_sram_1rw``
   * - ``fakeram7_256x34``
     - 256
     - 34
     - ``lvf_sram_1rw``
   * - ``fakeram7_128x64``
     - 128
     - 64
     - ``lvf_sram_1rw``
   * - ``fakeram7_64x21``
     - 64
     - 21
     - ``lvf_sram_1rw``
   * - ``fakeram7_64x25``
     - 64
     - 25
     - ``lvf_sram_1rw``
   * - ``fakeram7_64x28``
     - 64
     - 28
     - ``lvf_sram_1rw``
   * - ``fakeregfile_128x64``
     - 128
     - 64
     - ``lvf_sram_1r1w``
   * - ``fakeregfile_64x64``
     - 64
     - 64
     - ``lvf_sram_1r1w``
   * - ``fakeregfile_32x46``
     - 32
     - 46
     - ``lvf_sram_1r1w``

Choice of shape
---------------

The wrapper chooses one shape at elaboration. For each shape it counts the
macros that cover the array, rounding up in depth and in width, and it takes
the shape with the fewest macro bits in total. Between shapes with the same
bits it takes the one with fewer macros, and after that the one listed first
above.

The macros are tiled in width and in depth. The word is split across columns
of macros, and the last column is padded. The upper address bits select a row
of macros, and only that row is enabled. The row of the last read is
registered and selects the read data of that row in the next cycle, so the
held data stays correct across later writes to other rows.

For example, a 1024 x 70 single-port RAM is built of 48 macros of 64 x 25 (16
rows of three), which is 76,800 bits, against 98,304 bits in 256 x 32 macros.
A 4096 x 39 RAM is built of two rows of one 2048 x 39 macro.

Simulation models
-----------------

``rtl/macros`` holds a simulation model of each macro, with the module and
pin names of its LEF and Liberty views. They are used for simulation and lint
only, and ``rtl/macros/macros.f`` lists them. Synthesis and the elaboration
check treat the macros as black boxes. A model spoils the words that an
access with unknown controls or address may have touched, and returns X for
such a read.
