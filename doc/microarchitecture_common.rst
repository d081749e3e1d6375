Common leaf modules
===================

The units share the leaf modules under ``rtl/common``, listed in ``rtl/common.f``. Every RAM of the
design sits behind one of the two RAM wrappers, and every asynchronous reset behind the reset
synchronizer and a unit's local reset release. Each module with a handshake or an invariant has a bound checker in ``dv/checkers``
(``dv/checkers/common_checkers.f``), which a testbench adds to its file list.

Reset synchronizer
------------------

``pfd_rst_sync`` asserts ``rst_sync_n`` as soon as ``rst_n`` falls and releases it on the second
rising edge of ``clk`` after ``rst_n`` rises, through two flops.

=========== ==== ===== ==============================
port        dir  width use
=========== ==== ===== ==============================
clk         in   1     clock
rst_n       in   1     asynchronous reset, active low
rst_sync_n  out  1     reset with synchronous release
=========== ==== ===== ==============================

Local reset release
-------------------

``pfd_rst_sync`` drives one net to every unit. Each unit registers it locally with
``pfd_rst_local``, so that the net from ``pfd_top`` reaches only a few flops of each unit and the
unit's own large reset fan-out is launched and captured on the unit's clock tree. ``pfd_rst_local``
has two stages: one flop (stage 1) and ``FANOUT`` flops (stage 2) that each take stage 1's output.
Every flop of both stages is cleared asynchronously by the module's ``rst_n`` input and takes its
release from the stage before, so the outputs fall with ``rst_n`` and rise on the second rising edge
of ``clk`` after ``rst_n`` rises. Each of the eight units instantiates ``pfd_rst_local`` once, at
its boundary, and gives each of its submodule instances (and its own registers) one of the
``FANOUT`` outputs; no other reset reaches a unit's flops. Every unit has the same two stages, so
with the two flops of ``pfd_rst_sync`` all units leave reset on the fourth rising edge after the
block's ``rst_n`` rises, and the ready outputs, registered once more, rise after the fifth.

=========== ==== ======= ===============================================
port        dir  width   use
=========== ==== ======= ===============================================
clk         in   1       clock
rst_n       in   1       synchronized reset from ``pfd_top``, active low
rst_local_n out  FANOUT  reset of one submodule instance each
=========== ==== ======= ===============================================

Single-port RAM
---------------

``pfd_ram_sp`` holds ``DEPTH`` words of ``WIDTH`` data bits. Each word is stored with one even
parity bit for every 8 data bits or part thereof, so a stored word has
``WIDTH + ceil(WIDTH / 8)`` bits, data in the low bits and parity bit ``i`` (covering data bits
``8i`` up to ``8i + 7``) at bit ``WIDTH + i``. ``DEPTH`` must be 2 or more.

=========== ==== ===================== ================================================
port        dir  width                 use
=========== ==== ===================== ================================================
clk         in   1                     clock
rst_n       in   1                     asynchronous reset, active low
en          in   1                     access
we          in   1                     with ``en``, write; else read
addr        in   ``$clog2(DEPTH)``     word address, below ``DEPTH``
wdata       in   ``WIDTH``             write data
rdata       out  ``WIDTH``             read data, registered
perr        out  1                     parity error, with the read data
=========== ==== ===================== ================================================

A read (``en`` high, ``we`` low) returns the word in the next cycle, and ``perr`` is asserted in
that cycle alone if the stored parity does not match the stored data. ``rdata`` then holds until the
next read. Writes and idle cycles leave it alone, but its value after a write is not part of the
contract. Reset clears only the read flag, so ``perr`` is low after reset and the stored words are
kept. A word that was never written reads as unknown data, and in silicon it gives a parity error
about half the time, so an owner must write a word before it reads it or ignore ``perr`` on such a
read.

An array of up to 4,096 stored bits (``DEPTH`` times the stored word) is built from flops. A larger
one is tiled from one ASAP7 fakeram macro shape, chosen at elaboration from the table below. A
tiling takes ``ceil(DEPTH / depth)`` rows and ``ceil(word / width)`` columns of the shape, and it
costs that many macros times the shape's cost, which is its area with a 2 um halo on each side plus
400 um\ :sup:`2` for pins and the read mux. The cheapest tiling is taken, and of two equal ones the
shape that comes first in the table. Rows decode the high address bits, each macro gets the low
ones, and unused high bits of the last column are written as zero. The row of the last read is
registered and selects the read data.

===== ================== ===== ===== =====
kind  macro              depth width cost
===== ================== ===== ===== =====
0     fakeram7_2048x39   2048  39    4551
1     fakeram7_256x256   256   256   3678
2     fakeram7_256x32    256   32    969
3     fakeram7_256x34    256   34    995
4     fakeram7_128x64    128   64    930
5     fakeram7_64x256    64    256   2292
6     fakeram7_64x21     64    21    545
7     fakeram7_64x25     64    25    571
8     fakeram7_64x28     64    28    586
9     fakeram_512x8      512   8     776
10    fakeram_256x64     256   64    1353
11    fakeram_256x128    256   128   2223
12    fakeram_64x20      64    20    542
13    fakeram_64x22      64    22    550
14    fakeram_32x46      32    46    553
===== ================== ===== ===== =====

For example, 600 words of 70 bits (79 stored) take three ``fakeram_256x128`` in one column, and 48
words of 100 bits (113 stored) take two ``fakeram7_128x64`` side by side.

Two-port RAM
------------

``pfd_ram_tp`` has one write port and one read port on the same clock, with the parity, stored
word, latency and reset rules of ``pfd_ram_sp``. A read of the word that is written in the same
cycle returns the old word.

=========== ==== ===================== ================================================
port        dir  width                 use
=========== ==== ===================== ================================================
clk         in   1                     clock
rst_n       in   1                     asynchronous reset, active low
wr_en       in   1                     write
wr_addr     in   ``$clog2(DEPTH)``     write address, below ``DEPTH``
wr_data     in   ``WIDTH``             write data
rd_en       in   1                     read
rd_addr     in   ``$clog2(DEPTH)``     read address, below ``DEPTH``
rd_data     out  ``WIDTH``             read data, registered
perr        out  1                     parity error, with the read data
=========== ==== ===================== ================================================

Up to 4,096 stored bits are flops. A larger array is tiled from one fakeregfile shape (1R1W) by the
same cost rule: ``fakeregfile_64x64`` (cost 796) and ``fakeregfile_32x46`` (610), in that order.
A tiling may have at most 8 rows, so a two-port array above 4,096 bits holds at most 512 words. A
deeper one fails elaboration in every tool with a missing module named
``pfd_ram_tp_over_512_words_above_4096_bits``, and its owner builds it from one-port banks instead.
``fakeregfile_128x64`` is not used, because the router cannot reach its pins without shorts: their
ends stop 0.024 um short of the macro's own M4 supply straps.

Stored bits in simulation
-------------------------

A testbench can flip one stored bit through these paths, where ``A`` is the word address and ``B``
the bit of the stored word.

========================== ===================================================================
build                      stored bit
========================== ===================================================================
flops                      ``<wrapper>.g_flops.mem[A][B]``
macros                     ``<wrapper>.g_macros.g_row[R].g_col[C].g_macro.u_macro.mem[A % D][B % W]``
========================== ===================================================================

For macros, ``D`` and ``W`` are the depth and width of the chosen shape, ``R`` is ``A / D`` and
``C`` is ``B / W``. The simulation models of the macros are in ``rtl/common/macros`` and listed in
``rtl/macros_sim.f``, which is never part of a synthesis list. They read on ``ce_in`` (or
``ren_in``) without ``we_in``, hold their output otherwise, and spoil their output and possibly
every word when a control input is unknown.

Skid buffer
-----------

``pfd_skid`` is a two-entry buffer between two valid/ready interfaces. ``in_ready`` is a flop. It is
low in reset and in the first cycle after reset, and afterwards high unless both entries are full,
so the buffer passes one word per cycle when the output is never stalled.

=========== ==== ========= ==========================
port        dir  width     use
=========== ==== ========= ==========================
clk         in   1         clock
rst_n       in   1         asynchronous reset, active low
in_valid    in   1         input word offered
in_ready    out  1         input word taken
in_data     in   ``WIDTH`` input word
out_valid   out  1         output word offered
out_ready   in   1         output word taken
out_data    out  ``WIDTH`` output word, held while stalled
=========== ==== ========= ==========================

Beat ages
---------

``pfd_skid_age`` sits beside a skid buffer and follows its occupancy from the two handshakes
(``push`` on the input side, ``pop`` on the output side). ``head_age`` is the number of cycles since
the input side accepted the word now offered at the output, saturating at ``2^AGE_W - 1``. A framer
uses it to date the beats it takes by the port's own handshake. ``pfd_age_min`` takes ``COUNT``
ages with valid flags and returns the smallest valid one plus one cycle (saturating), or zero when
none is valid. It compares every pair at once and selects the winner one-hot, so its depth is one
comparator beside one incrementer.

Watchdog
--------

``pfd_watchdog`` counts the cycles since its last restart while ``active`` is high, saturating at
``2^COUNT_W - 1``. It restarts when ``active`` is low, when ``restart`` is high, while ``limit`` is
zero and in the first cycle of a new ``limit``. ``expire`` is high in the cycle in which the count,
zero in the cycle of a restart, equals a nonzero ``limit``. The input watchdog of ``pfd_sch_jobs``
and the processing watchdog of ``pfd_sch_seq`` are instances of it.

FIFO
----

``pfd_fifo`` is a first-in first-out queue of ``DEPTH`` words of ``WIDTH`` bits in flops, with the
same ports as the skid buffer and an occupancy output ``count`` of ``$clog2(DEPTH) + 1`` bits.
``DEPTH`` must be a power of two of at least 2 and the storage at most 4,096 bits, or elaboration
fails. ``in_ready`` and ``out_valid`` are flops. Both are low in reset, ``in_ready`` stays low in the
first cycle after reset, and afterwards ``in_ready`` is high while ``count`` is below ``DEPTH`` and
``out_valid`` while it is above zero. ``out_data`` is the oldest word, read combinationally from
the storage.

Checkers
--------

================ ==================================================================================
checker          properties
================ ==================================================================================
pfd_rst_sync     held low while ``rst_n`` is low, released on the second edge after ``rst_n`` rises
pfd_rst_local    every output held low while ``rst_n`` is low, all released together on the
                 second edge after ``rst_n`` rises
pfd_ram_sp       known ``en``, ``we`` and ``addr``, address below ``DEPTH``, ``perr`` only after a
                 read, a read of a written word returns it unless ``perr`` is asserted
pfd_ram_tp       as for ``pfd_ram_sp`` on both ports, with the old word on a same-address read
pfd_skid         no transfer in reset, at most two words held, order kept, output held while
                 stalled, ``in_ready`` exactly when fewer than two words are held
pfd_fifo         no transfer in reset, no overflow or underflow, ``count`` matches the words held,
                 order kept, output held while stalled, flags follow ``count``
================ ==================================================================================

A reset that is low from time zero has no falling edge in a two-state simulation, so the flops take
it at the first clock edge. The checkers therefore skip their reset properties at that edge, and a
testbench should drive ``rst_n`` high at time zero and low a moment later.
