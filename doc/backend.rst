Back end
========

The back end turns retire records into frames on the MAC and punt streams. ``kn_ord`` holds
each record in the reorder slot of its sequence number and releases the slots in sequence
order. ``kn_fmo`` reads the header cell of each released packet and edits one copy of it for
every output. ``kn_tx`` reads the rest of the frame from the packet buffer, realigns it behind
the edited header and streams it, then frees the frame's cells. You connect the three modules
in a row at the top level and give ``kn_tx`` the transmit read port and the free port of
``kn_pbuf``. ``kn_fmo`` reads its header cells through ``kn_tx``. The ``cnt_event`` outputs of
``kn_fmo`` and ``kn_tx`` are ORed into the counter vector, and ``ord_idle`` and ``tx_idle``
feed the drained status.

Reorder buffer
--------------

``kn_ord`` has 512 slots of 721 bits in one ``kn_ram_sp`` and a valid bit per slot in flops.
A record from the dispatcher is written in the cycle it arrives, and its slot becomes valid
in the next cycle. Retire never waits, so a write always takes the RAM port, and the read of
the head slot goes in the next cycle without a write. The head starts at sequence number 0
after reset and needs no initialization.

The head slot is read when it is valid and the two-entry output queue has room for the
answer. The read clears the valid bit, advances the head and, one cycle later, pulses
``ord_rx_release`` once, so ``kn_rx`` can give the sequence number out again. With no
retire writes the buffer releases one slot per cycle. ``ord_idle`` is high when no slot is
valid and nothing is queued, for the drained status.

``ord_free_slots`` counts the slots that hold no record: 512 less the records written and
not yet read at the head. A counter goes up with each write and down with each head read,
and the output is a register behind it, so it shows the buffer as it was two cycles
earlier. It reads 512 after reset and whenever the buffer has drained, and the register
file shows it in ``FREE_ORDER_SLOTS``. A sequence number that ``kn_rx`` has given out and
whose packet has not retired yet holds no slot, so it is not counted until its record is
written.

.. list-table:: ``kn_ord`` ports (``SEQ_W`` is 9 except in the proof)
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronized reset
   * - ``dsp_ord_valid``, ``dsp_ord_seq``
     - in
     - 1, ``SEQ_W``
     - A retire record and its slot, one per cycle at most, no ready
   * - ``dsp_ord_desc``
     - in
     - ``KN_DESC_W`` (103)
     - Descriptor of the packet
   * - ``dsp_ord_results``, ``dsp_ord_result0``, ``dsp_ord_result1``
     - in
     - 2, 32, 32
     - Number of result words and the words
   * - ``dsp_ord_edit``
     - in
     - 512
     - Bank words 8 to 23 at retire
   * - ``dsp_ord_hdr_info``
     - in
     - 32
     - Header info word (see below)
   * - ``dsp_ord_punt_reason``
     - in
     - 8
     - Non-zero for a hardware punt
   * - ``ord_rx_release``
     - out
     - 1
     - One pulse per released slot
   * - ``ord_fmo_valid``, ``ord_fmo_ready``
     - out, in
     - 1
     - Released record, in sequence order
   * - ``ord_fmo_desc`` and the other ``ord_fmo_*`` fields
     - out
     - as the ``dsp_ord_*`` fields
     - The record as written
   * - ``ord_idle``
     - out
     - 1
     - No record held
   * - ``ord_free_slots``
     - out
     - ``SEQ_W`` + 1
     - Slots that hold no record, two cycles late

You must only write a record to a slot that holds no record. The checker fails otherwise.

Header info word
~~~~~~~~~~~~~~~~

The dispatcher packs bank word 5 at dispatch, without the TCP flags, and bank word 0 bits
27:21 into ``dsp_ord_hdr_info``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - L4 protocol (word 5 bits 7:0)
   * - 15:8
     - L3 header offset (word 5 bits 23:16)
   * - 23:16
     - L4 header offset (word 5 bits 31:24)
   * - 24
     - Zero
   * - 31:25
     - Word 0 bits 27:21 (key type, VLAN count in bits 29:28, IPv4 options, IPv4 fragment)

Outputs of a packet
-------------------

``kn_fmo`` makes one or two jobs per packet and hands them to ``kn_tx`` in order.

* A record with a non-zero ``dsp_ord_punt_reason`` is a hardware punt. It makes one job
  that sends the frame unmodified to the host stream with that reason, and the result
  words are ignored.
* Otherwise each of the first ``results`` result words whose ``DEST`` is MAC or host makes
  one job, in emit order. A result word with ``DEST`` 0 or 3 sends nothing.
* A packet that sends nothing makes one job that only frees its cells, and is counted in
  ``OUT_DROPS``. Its header cell is not read.

The last job of a packet carries the free of the frame, so the cells are freed after the
packet's last output and both outputs of a packet leave before the next packet's first.

On the MAC stream ``tuser`` carries port 0, reason 0 and the ingress timestamp. On the punt
stream it carries the ingress port, the reason (the result word's ``REASON`` for a firmware
punt, ``dsp_ord_punt_reason`` for a hardware punt) and the ingress timestamp.

Edit pipeline
-------------

The header cell is read through ``kn_tx`` as soon as ``kn_fmo`` takes the record, with room
reserved for the answer in a four-entry queue. The edit pipeline takes one job per cycle and
has seven register stages: capture, header location, per-word checksum terms, two adder
stages, the fold, and the write-back with the VLAN change. The first beat of a one-output
packet leaves 18 cycles after its retire record reaches an idle back end.

The edits apply in the order of the interface specification to the original frame, so the
two outputs of a packet never see each other's edits. The editor decides what the frame
holds from the header info word and the frame itself:

* the IP header is at the L3 offset, which must be 14, 18 or 22, when the EtherType in front
  of it is 0x0800 or 0x86DD and the L4 offset is non-zero;
* a later fragment has a non-zero IPv4 fragment offset, or an IPv6 Fragment header with a
  non-zero offset as the last header before the L4 offset, and has no L4 header;
* a TCP header must have 20 bytes, and a UDP or ICMPv6 header 8 bytes, inside both the frame
  and its first 128 bytes.

.. list-table:: Edit rules
   :header-rows: 1

   * - Edit
     - Applies when
     - Checksums updated
   * - VLAN pop
     - The VLAN count is non-zero. Bytes 12 to 15 are removed.
     - None
   * - VLAN push
     - Always. TPID 0x8100 and the TCI from bank word 17 go in at byte 12. With a pop as well, the outer tag is replaced.
     - None
   * - Destination and source MAC
     - Always
     - None
   * - Source and destination address
     - IPv4 or IPv6
     - IPv4 header. TCP and UDP over IPv4, TCP, UDP and ICMPv6 over IPv6.
   * - Source and destination port
     - TCP or UDP with its header present
     - TCP or UDP
   * - TTL or hop limit decrement
     - IPv4 or IPv6, and the value is non-zero
     - IPv4 header
   * - DSCP
     - IPv4 or IPv6. The ECN bits are kept.
     - IPv4 header

Each checksum that an applied edit covers is updated once with equation 3 of RFC 1624,
HC' = ~(~HC + ~m + m'), summed over every 16-bit word that an applied edit writes, even
when the new value equals the old one. A checksum with no applied edit is left as it was.
A UDP checksum of zero over IPv4 is left at zero, and an updated UDP checksum that comes
out as zero is sent as 0xFFFF. A frame shorter than 60 bytes after a pop is not padded.

Realignment
-----------

A push or a pop changes the frame length by 4 bytes, and every beat after the first must
move. The editor places the change inside the header cell so that ``kn_tx`` only has to
shift the whole stream by 4 bytes:

* after a push, bytes 4 to 11 move to 0 to 7 and the tag follows at 8 to 11, and the
  original bytes 0 to 3 go ahead of the stream as a residue;
* after a pop, bytes 0 to 11 move to 4 to 15, and the first 4 bytes of the stream are
  dropped.

``kn_tx`` then builds every output beat from the current 64-byte half of the frame and the
previous one. An insert takes 4 bytes from the previous half and 60 from the current one and
may need one more beat at the end. A remove takes 60 bytes from the previous half and 4 from
the current one, so it waits for the second half and may end one beat early. ``tkeep`` comes
from the output length, which is the frame length plus or minus 4.

Transmit
--------

``kn_tx`` walks the cell chain of each job from the next pointer of its header cell. The
pointer of each answer goes straight into the next request, so one chain step costs one read
latency (``PBUF_RD_LATENCY``, 3 by default). A request goes out only when the four-cell body
queue has room for its answer, because the answer has no backpressure. Body reads have
priority over the editor's header reads, and a request that the buffer refuses is presented
again unchanged. A job is accepted while no chain walk is open, so the walk of one job runs
ahead of the streaming of the one before.

One beat register serves both streams, so only one stream is valid at a time and the output
order is the job order. Backpressure on either stream stops all output for as long as it lasts,
and nothing is lost.

Aborted frames
~~~~~~~~~~~~~~

An uncorrectable flag on a 64-byte half, in the header cell or a body cell, ends the output
at the beat that carries the first bytes of that half. That beat has ``tlast`` and
``tuser.error`` set and the ``tkeep`` it would have had. With a remove, a bad first half
gives a one-beat frame. Earlier beats of the frame carry ``tuser.error`` clear, because the
error is found while the frame is already on the stream. The rest of the job's body cells are
still read and then discarded, and the frame is counted in ``TX_ABORTED`` besides
``TX_FRAMES`` or ``PUNT_FRAMES``. The second output of the packet is read again and can abort
in the same way.

Each aborted frame is also reported to ``kn_err`` as a ``KN_EV_TX_ABORT`` event, one cycle
after its last beat leaves. The event carries the packet's sequence number, the head cell of
the frame as its address, and a syndrome that gives the 64-byte half of the stored frame at
which the output was cut (bits 8:0, counted from 0 at the first half of the header cell) and
the stream (bit 16 set for the punt stream). There is at most one event per cycle, so
``tx_ev_valid`` has no ready.

Cell freeing
~~~~~~~~~~~~

When the last job of a packet ends, its head cell and cell count (the frame length divided by
128, rounded up) go to a four-entry queue in front of the free port. Every read of the packet
has returned by then, so the cells can be reused at once. A dropped packet is freed without
any read.

.. list-table:: ``kn_fmo`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronized reset
   * - ``ord_fmo_*``
     - in, ready out
     - as ``kn_ord``
     - Released records
   * - ``fmo_tx_rd_valid``, ``fmo_tx_rd_ready``, ``fmo_tx_rd_cell``
     - out, in, out
     - 1, 1, 11
     - Header cell read through ``kn_tx``
   * - ``tx_fmo_rd_valid``, ``tx_fmo_rd_data``, ``tx_fmo_rd_next``, ``tx_fmo_rd_uncorr``
     - in
     - 1, 1,024, 11, 2
     - Its answer, without backpressure
   * - ``fmo_tx_valid``, ``fmo_tx_ready``
     - out, in
     - 1
     - One job
   * - ``fmo_tx_send``, ``fmo_tx_free``, ``fmo_tx_host``
     - out
     - 1
     - Send a frame, free the packet after the job, send to the punt stream
   * - ``fmo_tx_tuser``, ``fmo_tx_len``
     - out
     - 64, 14
     - ``tuser`` of the frame and the original frame length
   * - ``fmo_tx_head``, ``fmo_tx_next``, ``fmo_tx_cells``
     - out
     - 11, 11, 8
     - Head cell, second cell and cell count
   * - ``fmo_tx_uncorr``
     - out
     - 2
     - Uncorrectable flags of the header cell halves
   * - ``fmo_tx_seq``
     - out
     - 9
     - Sequence number of the packet
   * - ``fmo_tx_shift``
     - out
     - 2
     - 0 no length change, 1 insert 4 bytes, 2 remove 4 bytes
   * - ``fmo_tx_data``, ``fmo_tx_residue``
     - out
     - 1,024, 32
     - Edited header cell and the bytes that go ahead of it after a push
   * - ``cnt_event``
     - out
     - ``KN_CNT_NUM``
     - ``OUT_DROPS``

.. list-table:: ``kn_tx`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronized reset
   * - ``fmo_tx_*``
     - in, ready out
     - as ``kn_fmo``
     - Jobs and header reads from the editor
   * - ``tx_fmo_rd_*``
     - out
     - as ``kn_fmo``
     - Header read answers
   * - ``tx_pbuf_rd_valid``, ``tx_pbuf_rd_ready``, ``tx_pbuf_rd_cell``
     - out, in, out
     - 1, 1, 11
     - Transmit read port of ``kn_pbuf``
   * - ``pbuf_tx_rd_valid``, ``pbuf_tx_rd_data``, ``pbuf_tx_rd_next``, ``pbuf_tx_rd_uncorr``
     - in
     - 1, 1,024, 11, 2
     - Its answer, ``PBUF_RD_LATENCY`` cycles after the request
   * - ``tx_pbuf_free_valid``, ``tx_pbuf_free_ready``, ``tx_pbuf_free_head``, ``tx_pbuf_free_cells``
     - out, in, out, out
     - 1, 1, 11, 8
     - Free port of ``kn_pbuf``
   * - ``m_mac_tvalid``, ``m_mac_tready``, ``m_mac_tdata``, ``m_mac_tkeep``, ``m_mac_tlast``, ``m_mac_tuser``
     - out, in, out
     - 1, 1, 512, 64, 1, 64
     - MAC transmit stream
   * - ``tx_hif_tvalid``, ``tx_hif_tready``, ``tx_hif_tdata``, ``tx_hif_tkeep``, ``tx_hif_tlast``, ``tx_hif_tuser``
     - out, in, out
     - 1, 1, 512, 64, 1, 64
     - Punt stream to ``kn_hif``, whose ready comes straight from a flop
   * - ``tx_hif_tlen``
     - out
     - 14
     - Length in bytes of the punt frame on the stream, after any VLAN push or pop, held on every beat
   * - ``tx_idle``
     - out
     - 1
     - Nothing in flight
   * - ``cnt_event``
     - out
     - ``KN_CNT_NUM``
     - ``TX_FRAMES``, ``PUNT_FRAMES``, ``TX_ABORTED``
   * - ``tx_ev_valid``, ``tx_ev_code``, ``tx_ev_seq``, ``tx_ev_addr``, ``tx_ev_syndrome``
     - out
     - 1, 5, 9, 32, 32
     - Aborted-frame event for ``kn_err`` (source port 5)

Rates
-----

The smoke test measures the back end behind ``kn_rx`` and ``kn_pbuf`` with records retired in
random order, no backpressure and the default read latency of 3. The line rate of 100 Gb/s is
one 64-byte frame per 3.86 cycles and about 21.7 bytes per cycle for long frames.

.. list-table::
   :header-rows: 1

   * - Traffic
     - Measured
   * - 64-byte frames, no edit
     - 1.50 cycles per frame
   * - 64-byte frames with a push (two beats each)
     - 2.00 cycles per frame, one beat per cycle
   * - 1,500-byte frames
     - 32.0 cycles per frame, 0.75 beats per cycle
   * - 9,000-byte frames
     - 209 cycles per frame, 0.67 beats per cycle

A long frame streams at two beats per chain step, which is 0.67 beats per cycle at a read
latency of 3, or about twice the line rate. If you need one beat per cycle within a long frame,
the buffer must answer within 2 cycles.

Verification
------------

You run ``make test-ord-smoke`` to check ``kn_rx``, ``kn_pbuf`` and the three modules together
with the bound checkers. The testbench builds IPv4, IPv6 and ARP frames with up to two tags, IPv4
options, IPv6 extension headers and fragments, retires their records out of order with random
result words and edit values, and compares every output frame with an edit model written from
the interface specification. It also recomputes the checksums of the edited frames, plants
double-bit errors in header and body cells, holds the streams back for up to 20,000 cycles,
checks the counters and that every cell comes back, and measures the rates above.

``make formal`` proves the reorder buffer with SymbiYosys at 4 and 8 slots (``SEQ_W`` 2 and
3, proofs ``ord4`` and ``ord8``). Both proofs are unbounded, because ``abc pdr`` finds an
inductive invariant, and together they took one to two and a half minutes on a shared machine. A copy that released the head
slot without checking that it was written failed both. The environment writes a record only to a slot that holds
none, with its own sequence number in the descriptor. The properties are the ones of
``kn_ord_chk``:

* every release is of the next slot in order, and that slot was written;
* records leave in sequence order, and never before their release;
* the record that leaves a watched slot carries the data written to it (8 bits of
  ``result0`` stand for the record, since the storage treats every bit alike);
* a written head slot is released within two cycles in which the output is ready and no
  record is written.

In simulation the checker compares the whole ``result0`` of every record instead of a watched
slot.
