RAM wrappers and macro mapping
==============================

Every RAM in the design is an instance of ``ard_ram_1rw`` (one port that
reads or writes) or ``ard_ram_1r1w`` (one read port and one write port on
the same clock). Each wrapper holds a behavioural array for simulation
and for small arrays, and a mapping onto the ASAP7 fake macros for
synthesis of large ones. You select the mapping with the define
``ARD_RAM_MACROS``. The instance ports and timing are the same either
way.

Single-port RAM
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``clk``
     - 1
     - Clock
   * - ``en``
     - 1
     - Access in this cycle
   * - ``we``
     - 1
     - Write when ``en`` is high, else read
   * - ``addr``
     - ``ADDR_W``
     - Word address, below ``DEPTH``
   * - ``wdata``
     - ``WIDTH``
     - Write data
   * - ``rdata``
     - ``WIDTH``
     - Read data, registered

A read in cycle t (``en`` high, ``we`` low) presents the word on
``rdata`` in cycle t+1. ``rdata`` is defined only in the cycle after a
read. After a write or an idle cycle its value is undefined: the
behavioural array holds the last word read, and the macro models drive
X, so a design that relies on the held value fails in the macro
configuration. Register the word yourself if you need it longer.

Simple dual-port RAM
--------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Description
   * - ``clk``
     - 1
     - Clock of both ports
   * - ``rd_en``
     - 1
     - Read in this cycle
   * - ``rd_addr``
     - ``ADDR_W``
     - Read address, below ``DEPTH``
   * - ``rd_data``
     - ``WIDTH``
     - Read data, registered
   * - ``wr_en``
     - 1
     - Write in this cycle
   * - ``wr_addr``
     - ``ADDR_W``
     - Write address, below ``DEPTH``
   * - ``wr_data``
     - ``WIDTH``
     - Write data

A read in cycle t presents the word on ``rd_data`` in cycle t+1, and
``rd_data`` is undefined in the cycle after a cycle without a read. A
write in cycle t is seen by reads from cycle t+1 on. When a read and a
write of the same address fall in the same cycle, the read returns the
old word (read before write). The flow table relies on this, because its
pending-write forwarding supplies the new word itself.

Neither wrapper has a reset. The contents, and ``rdata`` until the first
read, are unknown after power-up and are never trusted after a reset.
Addresses at or above ``DEPTH`` are illegal, and the bound checkers
``ard_ram_1rw_chk`` and ``ard_ram_1r1w_chk`` assert that no enabled port
uses one.

Macro mapping
-------------

Without ``ARD_RAM_MACROS`` every array is a behavioural array. With it,
an array of more than 4,096 bits (``WIDTH`` x ``DEPTH``) is tiled over
one kind of macro, and smaller arrays stay flops.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macros, in order of preference on a tie
   * - ``ard_ram_1rw``
     - ``fakeram7_2048x39``, ``fakeram7_256x256``, ``fakeram7_64x256``
   * - ``ard_ram_1r1w``
     - ``fakeregfile_128x64``, ``fakeregfile_64x64``, ``fakeregfile_32x46``

For each kind the wrapper counts the columns (``WIDTH`` over the macro
width, rounded up) and rows (``DEPTH`` over the macro depth, rounded up)
and picks the kind whose tiles hold the fewest bits in all, then the one
with fewer tiles. Kinds that hold no more than 1/64 above the fewest bits
count as equal, so that a few saved bits never cost extra rows and a
wider read multiplexer. The flow-table buckets (1,024 words of 5,232 bits)
therefore take ``fakeregfile_128x64`` in 8 rows rather than
``fakeregfile_32x46`` in 32 rows, which would hold 0.08 % fewer bits. The
choice is made by constant functions at
elaboration. The low address bits go to every tile, the high bits select
the row, and only the tiles of that row are enabled. The row of each read
is registered and selects the read data of that row after the macros, so
the read path holds one multiplexer behind the macro outputs. Unused
data bits of the last column are written as zero and never read. The
regfile write masks are tied high, because the wrappers always write
whole words.

The fake macros carry no statement of their behaviour when a read and a
write meet on one address. The wrapper assumes that the regfile reads
the old word, as its model does. A real macro must be checked for that
before it replaces a fakeregfile tile.

The following shapes are simulated in both configurations by the
primitive test (``make test-prims`` and ``make test-prims_macros``).

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Width x depth
     - Tiles
   * - ``ard_ram_1rw``
     - 80 x 4,096
     - ``fakeram7_2048x39``, 3 columns by 2 rows
   * - ``ard_ram_1rw``
     - 300 x 200
     - ``fakeram7_256x256``, 2 columns by 1 row
   * - ``ard_ram_1rw``
     - 256 x 150
     - ``fakeram7_64x256``, 1 column by 3 rows
   * - ``ard_ram_1r1w``
     - 70 x 200
     - ``fakeregfile_32x46``, 2 columns by 7 rows
   * - ``ard_ram_1r1w``
     - 64 x 256
     - ``fakeregfile_128x64``, 1 column by 2 rows
   * - ``ard_fifo`` (on ``ard_ram_1r1w``)
     - 72 x 64
     - ``fakeregfile_32x46``, 2 columns by 2 rows

Macro models
------------

``rtl/macro_models/`` holds a simulation model of each macro that the
wrappers instantiate, listed in ``rtl/macro_models/macro_models.f``. The
pin names follow the macros' Liberty files in the ASAP7 platform. A model
registers its read data, drives X on the read data after a cycle without
a read, and writes the regfile under its mask. The models never go into
a synthesis file list, where the macros are black boxes.

FIFO
----

``ard_fifo`` is a synchronous first-word fall-through FIFO with a
valid/ready handshake on each side and an occupancy output ``count`` of
``ADDR_W`` + 1 bits. ``DEPTH`` must be a power of two and at least 2. Its
reset clears the pointers, the count and both handshake outputs, and
leaves the storage as it is. ``s_ready`` and ``m_valid`` are registered,
so both are low in the first cycle after reset, and ``s_ready`` is high
whenever ``count`` is below ``DEPTH`` outside that cycle.

Storage of up to ``FLOP_MAX_BITS`` bits (4,096 by default) is held in
flops, and a word written in cycle t is on ``m_data`` in cycle t+1. Above
that the FIFO stores its words in an ``ard_ram_1r1w`` and keeps one output
word in a register. The first word of an empty FIFO then appears in cycle
t+2. Once the output is occupied, words follow at one per cycle, and the
RAM read for the next word is issued in the cycle in which the current
word is taken, so ``m_ready`` drives the RAM read enable
combinationally. Set ``FLOP_MAX_BITS`` on the instance if a FIFO must keep the
one-cycle fall-through at a larger size.

The bound checker ``ard_fifo_chk`` asserts the handshake and occupancy
rules, keeps a reference queue and compares every word taken with it.
Its check that a source holds an offered word until it is taken can be
turned off by defining ``ARD_FIFO_SOURCE_STABLE`` as 0.
