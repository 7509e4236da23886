Receive and packet buffer
=========================

``kn_rx`` assembles frames from the MAC stream and from the host inject stream into
128-byte cells of the packet buffer, computes each frame's one's-complement sum, drops and
counts bad frames, gives every good frame a sequence number and hands its descriptor and
first 128 bytes to the parser. ``kn_pbuf`` holds the 2,048 cells with SECDED, their links
and the free cell list, and serves the transmit and reissue reads and the frees.

Receive
-------

``kn_rx`` takes at most one beat per cycle. A MAC beat always wins, and the inject stream
sees ``s_inj_tready`` low in every cycle where ``s_mac_tvalid`` is high. Each source has its
own assembly context, so a MAC frame may start and end while an injected frame is half
received. ``s_mac_tready`` is low only in reset and until the packet buffer has filled its
free list, which is reported by ``rx_init_done`` 2,049 cycles after reset ends.

Bytes outside ``tkeep`` are stored as zero. The first beat of a cell is staged and the cell
is written to the buffer in one access when its second beat or the frame's last beat
arrives. A frame takes its head cell at its first beat and the next cell when a cell is
written and the frame goes on, so the link of every cell is written together with the
cell.

The frame sum is the one's-complement sum of the frame's bytes, taken as big-endian 16-bit
words from byte 0 with an odd last byte padded with zero, added with end-around carry and
not inverted. For an IP frame it stops at the L3 end. ``kn_rx`` reads the EtherType after
up to two VLAN tags (TPID 0x8100 or 0x88A8) in the first beat. For IPv4 the L3 end is the
L3 offset plus the total length, and for IPv6 the L3 offset plus 40 plus the payload
length. Bytes at and past the L3 end are masked to zero before they are added. Other
frames, and frames whose L3 end lies past their last byte, are summed whole. An all-zero
sum range gives 0x0000, and a range with any non-zero byte never does.

The sum pipeline runs beside the cell path. The L3 end is registered one cycle after the
first beat, each source keeps the bytes left to its L3 end, and the masked beat is
registered before the adder tree (four-word groups, half beats, beat, per-source
accumulator). The carry fold is added in both carry cases at once and written straight
into the sum queue. A descriptor waits in its queue until its sum arrives, so every cycle
added to this pipeline holds one more descriptor in the queue at line rate.

At the last beat the frame is checked, and the first reason that applies in this table
decides its outcome. Injected frames are checked in the same way and their drops go to
the same counters.

.. list-table:: Drop reasons
   :header-rows: 1

   * - Order
     - Reason
     - Condition
     - Counter
   * - 1
     - Disabled
     - ``cfg_rx_enable`` was low in the cycle the frame's first beat was accepted
     - ``RX_DROP_DISABLED``
   * - 2
     - MAC error
     - ``tuser[4]`` is set on the last beat
     - ``RX_DROP_MAC_ERROR``
   * - 3
     - Runt
     - Length below ``cfg_min_frame``
     - ``RX_DROP_RUNT``
   * - 4
     - Oversize
     - Length above ``cfg_max_frame`` at a beat or at the end, or above 16,383 whatever
       ``cfg_max_frame`` says
     - ``RX_DROP_OVERSIZE``
   * - 5
     - No cell
     - The buffer had no free cell when the frame needed one, 512 sequence numbers are in
       flight, the descriptor queue holds 8 frames, or the frame started when the frames
       being received and the dropped frames still waiting to be freed numbered 8
     - ``RX_DROP_NO_CELL``

A good frame from the MAC raises ``RX_FRAMES`` and a good injected frame raises
``INJECT_FRAMES``. Both limits are registered inside ``kn_rx``, so a change takes effect
one cycle later. ``cfg_min_frame`` is compared when the frame ends. ``cfg_max_frame`` is
compared on every beat with the length of the beats before it, and when the frame ends with
its whole length. A frame that is disabled at its first beat stores no cell. A frame stops
storing cells once a comparison finds it longer than the maximum, and it is dropped as
oversize even if ``cfg_max_frame`` is raised before its last beat. A frame that finds no
free cell stores nothing more. The cells that a dropped frame did store are freed through
the free port of ``kn_pbuf`` and the frame never gets a sequence number.

Sequence numbers are 9 bits and are given to good frames of both sources in the order of
their last beats. A frame that ends while 512 are in flight is dropped, so you must pulse
``ord_rx_release`` once for every sequence number that the reorder buffer retires. A
release while none is in flight is an error that the checker reports.

Aging time
~~~~~~~~~~

``rx_age_now`` is the time base of aging. It holds bits 51:20 of the newest ingress
timestamp, taken from ``tuser[63:16]`` of the last beat of every frame of either source,
whatever the frame's outcome. The timestamp has 48 bits, so bits 31:28 of ``rx_age_now``
are zero. It is zero after reset until the first frame ends, and it follows the newest
frame even when that frame's timestamp is older than the one before. The ``age_now`` case of
``test-fe`` checks it.

Descriptor queue
~~~~~~~~~~~~~~~~

A good frame's descriptor and header wait in an 8-entry queue for the parser. The parser
accepts one frame per 3 cycles, and a 64-byte frame at 100 Gb/s arrives every 3.86
cycles, so at line rate the queue holds one or two entries. The other six absorb bursts
of back-to-back injected and MAC frames and short parser stalls. If the parser stalls for
longer, a good frame that ends while 8 are queued is dropped as no cell and counted in
``RX_DROP_NO_CELL``.

The descriptor uses the ``KN_DESC_*`` layout. The header holds byte 0 in bits 7:0 and is
zero past the frame's end.

.. list-table:: Descriptor fields
   :header-rows: 1

   * - Bits
     - Field
   * - 10:0
     - Head cell
   * - 24:11
     - Length in bytes
   * - 28:25
     - Port, 15 for injected frames
   * - 76:29
     - Timestamp from ``tuser[63:16]`` of the last beat
   * - 85:77
     - Sequence number
   * - 101:86
     - Frame sum
   * - 102
     - Host flag, set for injected frames

Packet buffer
-------------

The buffer has 2,048 rows of one 128-byte cell. A row holds 16 codewords of 72 bits, each
64 data bits (bytes 8w to 8w+7 of the cell) with 8 check bits of the project's Hsiao code.
Every cell also has an 11-bit link to the next cell of its frame, kept with 8 check bits
in two copies: one read together with the row, one read by the free walk. The free list
is a 2,048-entry ring of cell indices with 8 check bits each.

After reset ``kn_pbuf`` writes every row and both link copies with zero, which is a valid
codeword, and fills the free list with cells 0 to 2,047. This takes 2,048 cycles, and
``pbuf_init_done`` rises in the cycle after. No read, allocation or free is accepted
before then.

The cell array's port (enables, address, row and link) and the walk link array's write port
are registered, so both arrays work one cycle behind the arbitration that chooses their
access. This keeps every macro address pin behind a flop for 575 MHz. A read answers in 3
cycles, because the read row is decoded straight from the array output, and one access is
accepted per cycle.

Reads
~~~~~

The transmit and reissue read ports take a cell index and answer exactly 3 cycles after
the request is accepted, with no backpressure on the answer. If a read is accepted in
cycle ``t``, ``pbuf_tx_rd_valid`` (or ``pbuf_fex_rd_valid``) is high in cycle ``t + 3``
with the corrected cell, the link of that cell and two uncorrectable flags. Both answers
share one data bus and never come in the same cycle.

The row array has one port. Writes from ``kn_rx`` take it first, then a pending ECC
rewrite, then transmit reads, reissue reads and maintenance reads. A read request must
stay valid and unchanged until it is accepted. ``tx_pbuf_rd_ready`` is low only during
initialization and in cycles with a write or a pending rewrite, so a transmit read waits
about as long as ``kn_rx`` writes back to back.
``fex_pbuf_rd_ready`` is also low while ``tx_pbuf_rd_valid`` is high.

.. list-table:: Read answer
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``*_rd_data``
     - The cell after correction, byte 0 in bits 7:0
   * - ``*_rd_next``
     - The cell's link. For the last cell of a frame it is stale and must not be followed.
   * - ``*_rd_uncorr[0]``
     - Bytes 0 to 63 had an uncorrectable error
   * - ``*_rd_uncorr[1]``
     - Bytes 64 to 127 had an uncorrectable error

An uncorrectable link sets both flags, because the rest of the chain cannot be trusted.

Allocation and frees
~~~~~~~~~~~~~~~~~~~~

``kn_rx`` takes cells from a 4-entry buffer that is refilled from the free list at one
cell per cycle. A free request names the head cell and the number of cells of a frame.
The walker accepts a request when it is idle or on the frame's last cell, pushes one cell
per cycle onto the free list and reads the next link of the walk copy in the same cycle.
Requests from ``kn_rx`` (dropped frames) and from transmit alternate frame by frame. A
request with zero cells is accepted and has no effect.

``pbuf_free_count`` counts the cells that can be allocated, including those in the
allocation buffer. It reads 2,048 after initialization and again whenever every frame has
been freed, unless an uncorrectable error has lost cells.

ECC
~~~

Every read is decoded a cycle after the array, and each access counts at most one event:
``ECC_UNCORRECTED`` if any codeword of the access is uncorrectable, otherwise
``ECC_CORRECTED`` if any codeword was corrected. A row access covers the 16 words and the
link read with them.

.. list-table:: ECC handling
   :header-rows: 1

   * - Memory
     - Correctable error
     - Uncorrectable error
   * - Cell row, read by a port
     - Data corrected, row queued for rewrite
     - Flagged in ``*_rd_uncorr``, row left as it is
   * - Cell row, read for scrub
     - Row rewritten at once
     - Counted and reported only
   * - Walk link, read by the free walk
     - Corrected and followed, link rewritten
     - The walk stops and the rest of the frame's cells are lost
   * - Free list entry, read by the allocator
     - Corrected and allocated, entry rewritten
     - The entry is discarded and its cell is lost
   * - Walk link or free list entry, read for scrub
     - Rewritten
     - Counted and reported only

A rewrite reads the row again, corrects it and writes the corrected codewords and link back
to the row and to both link copies. The rewrite queue holds 4 row indices without
duplicates, and a request that finds it full is dropped for the scrub to find later.
Every write of a row removes that row from the queue, and a write that reaches the row
between the rewrite's read and its write-back cancels the write-back. The rewrite's own
read is not counted again.

A corrected walk link or free list entry is rewritten into the array it came from as soon
as that array's write port is free. Each link array has one such rewrite pending at a time,
and a second corrected read while it waits is not queued. A write of the row in the cycle
of the read, in the cycle after, or while the rewrite waits cancels it.

Scrub reads come from ``kn_age`` on ``age_pbuf_scrub_*``, one row per request: cell rows 0
to 2,047, then link rows 2,048 to 4,095. ``age_pbuf_scrub_ready`` depends on the row of the
request. For a cell row it is high only in a cycle with no write, no pending or queued
rewrite, no maintenance read in flight and no transmit or reissue read request. For a link
row it reads the walk copy and the free list at that index together, and it is high only
in a cycle in which neither the free walk nor the allocator reads them, no link rewrite is
pending and no other link scrub is in flight. A link scrub is accepted from one cycle after
``pbuf_init_done``, and not in the cycle in which a walk with cells left stops on an
uncorrectable link. A row with an uncorrectable error is counted
each time it is read, by a port or for scrub, until it is written again.

Error events
~~~~~~~~~~~~

Each event is reported on ``pbuf_err_*`` for one cycle, for the error manager's log. Three
sources (rows, walk links, free list) can report in one cycle, and each keeps one event
until it is sent. A newer event of a source that is still waiting is counted but not
reported.

A row read does not carry the packet it was made for, so ``kn_pbuf`` cannot name the
packet of an event. Its events are logged with sequence number zero, and you find the
packet from the row, the cell it names.

.. list-table:: Error event fields
   :header-rows: 1

   * - Signal
     - Bits
     - Meaning
   * - ``pbuf_err_code``
     - 4:0
     - ``KN_EV_ECC_CORR`` or ``KN_EV_ECC_UNCORR``
   * - ``pbuf_err_row``
     - 10:0
     - Cell row, the cell whose walk link was read, or the free list entry
   * - ``pbuf_err_syndrome``
     - 7:0
     - Syndrome of the lowest failing codeword of the reported kind
   * - ``pbuf_err_syndrome``
     - 12:8
     - Index of that codeword, 0 to 15 for data words and 16 for a link or list entry
   * - ``pbuf_err_syndrome``
     - 14:13
     - Memory: 0 cell row, 1 walk link, 2 free list
   * - ``pbuf_err_syndrome``
     - 31:16
     - Data words of the row with any error

Ports
-----

Every handshake transfers in a cycle where valid and ready are both high, and the sender
keeps valid and its data until then. ``cnt_event`` bits are one-cycle pulses indexed by
``KN_CNT_*``, and you combine the vectors of both blocks with an OR.

.. list-table:: ``kn_rx`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronized reset, active low
   * - ``cfg_rx_enable``, ``cfg_min_frame``, ``cfg_max_frame``
     - in
     - 1, 16, 16
     - ``CTRL.RX_ENABLE``, ``MIN_FRAME``, ``MAX_FRAME``
   * - ``s_mac_tvalid``, ``s_mac_tready``, ``s_mac_tdata``, ``s_mac_tkeep``, ``s_mac_tlast``, ``s_mac_tuser``
     - in, out, in, in, in, in
     - 1, 1, 512, 64, 1, 64
     - MAC receive stream
   * - ``s_inj_tvalid``, ``s_inj_tready``, ``s_inj_tdata``, ``s_inj_tkeep``, ``s_inj_tlast``, ``s_inj_tuser``
     - in, out, in, in, in, in
     - 1, 1, 512, 64, 1, 64
     - Injected frames from ``kn_hif``. ``tuser`` port bits are ignored.
   * - ``ord_rx_release``
     - in
     - 1
     - One sequence number is free again
   * - ``rx_fex_valid``, ``rx_fex_ready``
     - out, in
     - 1
     - Good frame for the parser
   * - ``rx_fex_desc``, ``rx_fex_hdr``
     - out
     - ``KN_DESC_W``, 1,024
     - Descriptor and first 128 bytes
   * - ``pbuf_init_done``
     - in
     - 1
     - From ``kn_pbuf``
   * - ``pbuf_rx_alloc_valid``, ``pbuf_rx_alloc_cell``, ``rx_pbuf_alloc_ready``
     - in, in, out
     - 1, 11, 1
     - Cell allocation
   * - ``rx_pbuf_wr_valid``, ``rx_pbuf_wr_cell``, ``rx_pbuf_wr_data``, ``rx_pbuf_wr_next``
     - out
     - 1, 11, 1,024, 11
     - Cell write with its link (zero for a frame's last cell)
   * - ``rx_pbuf_free_valid``, ``rx_pbuf_free_ready``, ``rx_pbuf_free_head``, ``rx_pbuf_free_cells``
     - out, in, out, out
     - 1, 1, 11, 8
     - Cells of a dropped frame
   * - ``rx_init_done``
     - out
     - 1
     - Receive is ready (``STATUS.INIT_DONE`` input)
   * - ``cnt_event``
     - out
     - 32
     - Frame and drop counter pulses

.. list-table:: ``kn_pbuf`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronized reset, active low
   * - ``rx_pbuf_wr_*``, ``pbuf_rx_alloc_*``, ``rx_pbuf_alloc_ready``, ``rx_pbuf_free_*``
     - 
     - as above
     - From and to ``kn_rx``
   * - ``tx_pbuf_rd_valid``, ``tx_pbuf_rd_ready``, ``tx_pbuf_rd_cell``
     - in, out, in
     - 1, 1, 11
     - Transmit read request
   * - ``pbuf_tx_rd_valid``, ``pbuf_tx_rd_data``, ``pbuf_tx_rd_next``, ``pbuf_tx_rd_uncorr``
     - out
     - 1, 1,024, 11, 2
     - Transmit read answer
   * - ``fex_pbuf_rd_valid``, ``fex_pbuf_rd_ready``, ``fex_pbuf_rd_cell``
     - in, out, in
     - 1, 1, 11
     - Reissue header read request
   * - ``pbuf_fex_rd_valid``, ``pbuf_fex_rd_data``, ``pbuf_fex_rd_next``, ``pbuf_fex_rd_uncorr``
     - out
     - 1, 1,024, 11, 2
     - Reissue read answer
   * - ``tx_pbuf_free_valid``, ``tx_pbuf_free_ready``, ``tx_pbuf_free_head``, ``tx_pbuf_free_cells``
     - in, out, in, in
     - 1, 1, 11, 8
     - Free a transmitted or dropped packet
   * - ``age_pbuf_scrub_valid``, ``age_pbuf_scrub_ready``, ``age_pbuf_scrub_row``
     - in, out, in
     - 1, 1, 12
     - Scrub read of a cell row (0 to 2,047) or a link row (2,048 to 4,095)
   * - ``pbuf_init_done``
     - out
     - 1
     - Initialization finished
   * - ``pbuf_free_count``
     - out
     - 12
     - Cells that can be allocated, for status and debug
   * - ``pbuf_err_valid``, ``pbuf_err_code``, ``pbuf_err_row``, ``pbuf_err_syndrome``
     - out
     - 1, 5, 11, 32
     - ECC event for the error manager, without backpressure
   * - ``cnt_event``
     - out
     - 32
     - ``ECC_CORRECTED`` and ``ECC_UNCORRECTED`` pulses

.. list-table:: Parameters
   :header-rows: 1

   * - Module
     - Parameter
     - Default
     - Meaning
   * - ``kn_rx``
     - ``DESC_DEPTH``
     - 8
     - Descriptor queue entries
   * - ``kn_rx``
     - ``DROP_DEPTH``
     - 8
     - Frames that may hold cells for a later free, counting those being received

Latencies
---------

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - Reset end to ``rx_init_done`` and ``s_mac_tready``
     - 2,049
   * - Last beat accepted to ``rx_fex_valid``
     - 8
   * - Last beat accepted to the frame's ``cnt_event`` pulse
     - 3
   * - Read request accepted to answer
     - 3
   * - Free request accepted to the last cell back on the free list
     - Number of cells plus 1

What the parser and transmit must know
--------------------------------------

* A read answer cannot be held back. Issue a read only when you have room for its answer
  3 cycles later, and keep the request valid and unchanged until it is accepted.
* Follow ``*_rd_next`` only for cells before the frame's last one. The frame has
  ceil(length / 128) cells.
* Free every frame exactly once, after its last read, with its head and cell count. A
  cell must not be read after its frame is freed.
* Treat ``*_rd_uncorr`` as the only sign of bad data. Corrected errors never show in the
  data.
* Pulse ``ord_rx_release`` once per retired sequence number, never ahead of the
  descriptor that carried it.

Checks and tests
----------------

The bound checkers ``kn_rx_chk`` and ``kn_pbuf_chk`` assert the handshakes of every port,
the fixed read latency, the priority of writes and transmit reads, that no queue
overflows, that at most 512 sequence numbers are in flight, and that every write of a row
cancels its queued rewrite. ``kn_pbuf_chk`` keeps a shadow map of the cells held outside
the free list, fails on a double allocation or a double free, and checks that held, free
and lost cells add up to 2,048 in every cycle.

``make test-rx-smoke`` runs a short self-checking test of both blocks together. It covers
initialization, spaced and back-to-back traffic on both sources, each drop reason, a full
descriptor queue, the sequence number and cell limits, corrected and uncorrectable reads,
a corrected walk link, the scrub port (see the aging and scrub guide), a scrub pass over a
block whose arrays held random bits before its reset, which must find no error, and a reset
in mid-traffic, and it prints
``N passed, N failed``. The unit's full tests are written separately from this document.

Synthesis
---------

``make synth-rx`` runs the reference flow's synthesis on ``kn_rx`` alone for ASAP7 and then
times the netlist at the slow corner with OpenSTA. The descriptor queue maps to 25
``fakeregfile_32x46`` macros. Clocks are ideal and the asynchronous reset is not timed
before placement. The synthesis guide gives the unit's figures under Results.
