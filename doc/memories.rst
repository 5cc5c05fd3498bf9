RAM wrappers
============

Every RAM sits behind one of two wrappers in ``rtl/common``, with the
parameters ``DEPTH`` and ``WIDTH``. ``lvf_sram_1rw`` has one port that reads
or writes, and ``lvf_sram_1r1w`` one read and one write port. An array of up
to 4,096 bits is built of flops, and a larger one of ASAP7 macros, because the
flow refuses a memory of more than 4,096 bits.

Ports
-----

====================================== =========== ==========================
Input                                  Width       Meaning
====================================== =========== ==========================
``clk``                                1           clock
``en``, ``we`` (1rw)                   1           access, is a write
``addr`` (1rw), ``raddr``, ``waddr``   log2(DEPTH) word address
``ren``, ``wen`` (1r1w)                1           read, write
``wdata``, ``rdata`` (out)             WIDTH       whole words
``wmask`` (1r1w)                       WIDTH       bit write enable
====================================== =========== ==========================

Timing
------

A read returns its word in ``rdata`` in the next cycle, and ``rdata`` holds it
until the next read, through idle cycles and writes. The macros' Liberty files
give no function, so this hold is an assumption, shared by the simulation
models.

``lvf_sram_1rw`` writes whole words, because fakeram7 has no usable write
mask. In ``lvf_sram_1r1w``, a read and a write of one address in one cycle
return the old data.

``DEPTH`` must be at least 2 and need not be a power of two. An address of
``DEPTH`` or more must never be used.

Contents after reset
--------------------

The arrays have no reset, and the models start all X. A unit that needs known
contents writes every word after reset, and reads none before that walk ends.

Macro shapes
------------

The fakeram7 shapes serve ``lvf_sram_1rw`` and the fakeregfile shapes
``lvf_sram_1r1w``.

====================== ===== ====
Macro                  Words Bits
====================== ===== ====
``fakeram7_256x256``   256   256
``fakeram7_64x256``    64    256
``fakeram7_2048x39``   2048  39
``fakeram7_256x32``    256   32
``fakeram7_256x34``    256   34
``fakeram7_128x64``    128   64
``fakeram7_64x21``     64    21
``fakeram7_64x25``     64    25
``fakeram7_64x28``     64    28
``fakeregfile_128x64`` 128   64
``fakeregfile_64x64``  64    64
``fakeregfile_32x46``  32    46
====================== ===== ====

Choice of shape
---------------

At elaboration the wrapper counts, for each shape, the macros that cover the
array, rounding up in depth and width. It takes the shape with the fewest
macro bits, then the one with fewer macros, then the one listed first.
A 1024 x 70 RAM, for example, is built of 48 macros of 64 x 25 (16 rows of
three).

The word is split across columns of macros, and the last column is padded. The
upper address bits select a row of macros, and only that row is enabled. The
row of the last read is registered and selects that row's read data in the
next cycle, so the held data stays correct across writes to other rows.

Simulation models
-----------------

``rtl/macros`` holds a model of each macro with the module and pin names of
its LEF and Liberty views, listed in ``rtl/macros/macros.f``, for simulation
and lint only, each a shell over ``lvf_fakeram7_model`` or
``lvf_fakeregfile_model``, whose instance ``u_model`` holds the array.
Synthesis and the elaboration check treat the macros as black boxes. A model
spoils every word that an access with unknown controls or address may have
touched, and returns X for such a read.
