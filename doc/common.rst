Common modules
==============

Every unit of Kalocsa-NPU builds its storage, error protection, queues, arbitration and reset
release from the same seven modules in ``rtl/common``. They are plain Verilog-2005 with
parameters for their widths and depths, and each is checked by a bound SystemVerilog checker
in ``dv/sva`` whenever a testbench compiles the checkers in.

=================  ==========================================================================
Module             Function
=================  ==========================================================================
``kn_ram_sp``      One-port RAM with a whole-row write and a registered read
``kn_ram_1r1w``    RAM with one write port and one read port
``kn_secded_enc``  Hsiao (72,64) check-bit generator
``kn_secded_dec``  Hsiao (72,64) checker and corrector
``kn_fifo``        Synchronous FIFO with valid/ready on both sides
``kn_arb_rr``      Round-robin arbiter with a one-hot grant
``kn_rst_sync``    Reset synchronizer
=================  ==========================================================================

You compile them through ``rtl/common/common.f`` for simulation and lint. For synthesis you use
``rtl/common/common_synth.f`` instead, which defines ``KN_SYNTH_MACROS`` and adds the macro
selectors. File lists are read with ``-F``, so the paths in them are relative to the list.

RAM wrappers
------------

Both RAM wrappers have a read latency of one cycle. The row addressed in a cycle with
``rd_en`` asserted appears on ``rd_data`` in the next cycle. ``rd_data`` is defined only in that
cycle, so you must register it if you need it later. There is no write mask and no reset, and a
row holds whatever was last written to it.

=========  =====================================================  ========================
Parameter  Meaning                                                Default
=========  =====================================================  ========================
WIDTH      Bits per row                                           32
DEPTH      Rows                                                   64
ADDR_W     Address bits                                           ``$clog2(DEPTH)``
=========  =====================================================  ========================

=================  =========  ========  =============================================
``kn_ram_sp`` port Direction  Width     Description
=================  =========  ========  =============================================
clk                in         1         Clock
rd_en              in         1         Read the row at ``addr``
wr_en              in         1         Write ``wr_data`` to the row at ``addr``
addr               in         ADDR_W    Row address, below DEPTH
wr_data            in         WIDTH     Write data
rd_data            out        WIDTH     Read data, one cycle after ``rd_en``
=================  =========  ========  =============================================

``kn_ram_sp`` accepts a read or a write in a cycle, never both. The checker fails if
``rd_en`` and ``wr_en`` are asserted together or if an access addresses a row at or above DEPTH.

=====================  =========  ========  =========================================
``kn_ram_1r1w`` port   Direction  Width     Description
=====================  =========  ========  =========================================
clk                    in         1         Clock
wr_en                  in         1         Write ``wr_data`` to ``wr_addr``
wr_addr                in         ADDR_W    Write row
wr_data                in         WIDTH     Write data
rd_en                  in         1         Read the row at ``rd_addr``
rd_addr                in         ADDR_W    Read row
rd_data                out        WIDTH     Read data, one cycle after ``rd_en``
=====================  =========  ========  =========================================

A read and a write of the same row in the same cycle return the old data of that row. The
new data is seen by a read in any later cycle. If you need the new data, you must bypass it
around the RAM yourself.

Mapping to macros
~~~~~~~~~~~~~~~~~

In simulation, and for every array of 4,096 bits or less, the wrapper is a flop array. With
``KN_SYNTH_MACROS`` defined, an array over 4,096 bits is built from tiles of one ASAP7 macro,
in a grid of columns across the width and rows across the depth. The unused top bits of the last
column are written as zero, and the high address bits select the tile row. The macro is chosen
at elaboration from the table in ``kn_fakeram_table.vh`` as the one whose grid has the smallest
footprint, counting each macro's outline plus a 2 um placement halo on every side. Among equal
footprints the grid with fewer tiles wins.

``kn_ram_sp`` tiles onto the one-port fakeram macros: fakeram7_128x64, fakeram7_2048x39,
fakeram7_256x256, fakeram7_256x32, fakeram7_256x34, fakeram7_64x21, fakeram7_64x25,
fakeram7_64x256, fakeram7_64x28, fakeram_256x128, fakeram_256x64, fakeram_32x46,
fakeram_512x8, fakeram_64x20 and fakeram_64x22. ``kn_ram_1r1w`` tiles onto the 1R1W
fakeregfile_128x64, fakeregfile_32x46 and fakeregfile_64x64, with both clocks tied to ``clk``
and the write mask tied high. The platform's Liberty models do not state what a fakeregfile
returns for a same-row read and write, and the project's models return the old data.

Some examples of the choice:

======================  ====================  =============
Array                   Macro                 Tiles
======================  ====================  =============
2,048 x 1,152 bits      fakeram7_2048x39      30 x 1
1,024 x 100 bits        fakeram7_256x34       3 x 4
1,500 x 39 bits         fakeram7_2048x39      1 x 1
200 x 80 bits (1R1W)    fakeregfile_128x64    2 x 2
64 x 512 bits (1R1W)    fakeregfile_64x64     8 x 1
======================  ====================  =============

Behavioral models of all 18 macros are in ``rtl/common/sim`` (list ``sim/fakeram_sim.f``) so
that you can simulate and lint the tiled path. They are project models written from the pin
lists of the platform's LEF and Liberty files. A fakeram reads the addressed row on every
enabled cycle, including a write cycle, and holds ``rd_out`` while ``ce_in`` is low.

Error injection
~~~~~~~~~~~~~~~

Every RAM model keeps its rows in an array named ``mem`` that is marked
``/*verilator public_flat_rw*/``, so a Verilator testbench can change stored bits without DPI.
The array sits at one of these names, below the wrapper instance:

===========================  ==================================================================
Build                        Array
===========================  ==================================================================
Flops (the default)          ``<instance>.g_flop.mem``
Macro tiles                  ``<instance>.g_macro.g_row[R].g_column[C].u_macro.g_<macro>.u_fakeram.mem``
1R1W macro tiles             ``<instance>.g_macro.g_row[R].g_column[C].u_macro.g_<macro>.u_fakeregfile.mem``
===========================  ==================================================================

Tile ``[R][C]`` holds rows ``R x depth`` onwards and bits ``C x width`` onwards of the
wrapper's row, where depth and width are those of the macro. ``dv/common/kn_ram_backdoor.h``
hides this. You construct a ``KnRamBackdoor`` with the context and the instance scope (for
example ``TOP.tb_ram.u_wide``), and then call ``get``, ``set`` or ``flip`` with a row and a bit
of the wrapper. The helper finds the flop array or every tile by itself, so the same test runs on
both builds. Add ``-CFLAGS -I<repository>/dv/common`` (already in ``KN_VERILATOR_FLAGS``) and
include ``verilated_syms.h`` through the header.

SECDED code
-----------

The encoder and decoder use a Hsiao (72,64) code. The codeword is the 64 data bits and 8 check
bits, and units store it as ``{check, data}``. Column ``i`` of the check matrix gives the check
bits that data bit ``i`` feeds:

* data bits 0 to 55 take the 56 eight-bit values of weight 3, in rising numeric order
  (8'h07, 8'h0b, 8'h0d, 8'h0e, 8'h13 and so on up to 8'he0);
* data bits 56 to 63 take 8'h1f rotated left by ``i - 56`` bits (8'h1f, 8'h3e, 8'h7c, 8'hf8,
  8'hf1, 8'he3, 8'hc7, 8'h8f);
* check bit ``j`` has the column ``1 << j``.

Check bit ``j`` is the XOR of the data bits whose column has bit ``j`` set. Every column is
distinct and of odd weight, and every check bit covers exactly 26 data bits, so each check bit
is a 26-input XOR.

The decoder recomputes the check bits from the received data and takes the syndrome as the
received check bits XOR the recomputed ones. Both modules are purely combinational, and the
units register around them.

=====================  ============================  ============  ==============
Syndrome               Meaning                       correctable   uncorrectable
=====================  ============================  ============  ==============
Zero                   No error                      0             0
Equal to column ``i``  Single error in bit ``i``     1             0
Any other value        Two or more bits in error     0             1
=====================  ============================  ============  ==============

``corrected`` carries the data with the bit flipped back for a single data-bit error. For a
single check-bit error the data passes unchanged. After an uncorrectable error ``corrected``
is the received data and must not be used. A double error always has a nonzero even-weight
syndrome, so it is always flagged uncorrectable. Three or more errors can alias to a single
error.

FIFO
----

``kn_fifo`` takes ``in_data`` when ``in_valid`` and ``in_ready`` are both high and presents
the oldest entry on ``out_data`` while ``out_valid`` is high. ``out_valid`` and ``out_data``
stay unchanged until ``out_ready`` takes the entry. ``count`` is the number of entries
accepted and not yet taken. ``in_ready`` is high whenever ``count`` is below DEPTH, except while
``rst_n`` is low and in the first cycle after it rises, so that no push is lost in reset.
``in_ready`` and ``out_valid`` depend on registers only, never on the other side's inputs.

=========  ====================================================================  =========
Parameter  Meaning                                                               Default
=========  ====================================================================  =========
WIDTH      Entry bits                                                            32
DEPTH      Entries, a power of two of at least 2                                 16
USE_RAM    Store entries in ``kn_ram_1r1w`` when WIDTH x DEPTH is over 4,096      1
COUNT_W    Width of ``count``                                                    log2 DEPTH + 1
=========  ====================================================================  =========

With flop storage an entry can be taken in the cycle after it is accepted. With RAM storage a
three-entry prefetch buffer in flops sits behind the RAM, and an entry can be taken three
cycles after it is accepted. Both forms sustain one entry per cycle. With RAM storage
``out_valid`` can be low while ``count`` is nonzero, because entries are still on their way to
the prefetch buffer.

Round-robin arbiter
-------------------

``kn_arb_rr`` grants the first requester at or after its pointer, in rising index order with
wrap-around. The grant is combinational from ``req``, and ``grant_index`` is its binary index.
When ``advance`` is high in a cycle with any request, the pointer moves to the index after the
granted one, so the requester that was just served has the lowest priority. While ``advance``
is low the pointer holds, and the grant stays unchanged as long as ``req`` does. After reset the
pointer is at index 0.

The pointer is kept as a mask of the indices above the last winner. The grant is the lowest
set bit of the masked requests, or of all requests if no masked request is set. Each lowest-bit
search is a parallel prefix OR of log2 N levels, so N = 64 costs six OR levels and a 2:1 select.

A request that is held until it is granted is passed over by at most N - 1 accepted grants.
The checker counts this for every requester.

Reset synchronizer
------------------

``kn_rst_sync`` drives ``rst_n_sync`` low as soon as ``rst_n`` falls and releases it on the
STAGES-th rising clock edge after ``rst_n`` rises (STAGES is 2 by default and must be at least
2). All its flops are reset asynchronously, so nothing depends on their initial values.

Checkers
--------

``dv/sva/common_sva.f`` lists the checkers and ``kn_common_bind.sv``, which binds them to every
instance of ``kn_fifo``, ``kn_arb_rr`` and ``kn_ram_sp``. Add ``-F dv/sva/common_sva.f`` to a
testbench build (``KN_COMMON_SVA`` in the makefiles) to turn them on. The checkers use only
``|->``, ``|=>``, ``$past`` and ``$stable``, and all but the RAM checker are disabled while
``rst_n`` is low.

==============  ===================================================================
Checker         Properties
==============  ===================================================================
kn_fifo_chk     ``count`` at most DEPTH; ``in_ready`` low when full; ``out_valid``
                low when empty; ``count`` steps by pushes less pops;
                ``out_valid`` and ``out_data`` held until ``out_ready``
kn_arb_rr_chk   Grant one-hot or zero; grant only to a requester; a grant whenever
                there is a request; ``grant_index`` matches; at most N - 1 accepted
                grants pass over a held request
kn_ram_sp_chk   No read and write in one cycle; address below DEPTH
==============  ===================================================================

Verilator reports ``SYNCASYNCNET`` when a checker samples ``rst_n`` in ``disable iff`` and the
RTL uses it as an asynchronous reset, so that warning is turned off in testbench builds.
A testbench must drive ``rst_n`` high before its first reset, because Verilator sees no falling
edge if ``rst_n`` starts low.

Tests
-----

The SECDED pair has its own test, and the RAM wrappers, the FIFO, the arbiter and the reset
synchronizer also have small harnesses. The other uses of these modules are tested through the
units. Every test runs from random initial state on a fixed seed, with the checkers bound.

==================  =========================================================================
Target              What it checks
==================  =========================================================================
test-secded         Encoder against a C++ encoder written from the definition above on 2,000
                    words; every single-bit error of the 72 bits corrected on each; all 2,556
                    double-bit errors flagged on 4 words, and 50,000 random double errors
test-ram-flop       Three RAMs (100 x 1,024 and 39 x 1,500 one-port, 80 x 200 1R1W) against
                    C++ arrays for 40,000 cycles of random traffic, read-during-write on the
                    1R1W, and bit flips planted through the backdoor
test-ram-macro      The same test on the tiled macro models
test-fifo-arb       A 16 x 8 flop FIFO and a 72 x 128 RAM FIFO against a queue model with
                    random backpressure, resets in mid-traffic, a push refused in the first
                    cycle after reset and taken in the second; streaming at one entry per cycle; arbiters of 16 and 64
                    against a reference round-robin; release timing of 2- and 3-stage
                    reset synchronizers
==================  =========================================================================

All four pass with no failing check. The run counts are 208,225 checks for test-secded,
about 55,900 for each RAM build and 655,660 for test-fifo-arb.
