Kalocsa-NPU architecture
========================

Kalocsa-NPU sits between one 100 GbE MAC and the host DMA engine. Every frame is stored
whole in the on-chip packet buffer and its first 128 bytes are parsed. The packet then
takes the lock of its flow, its flow state is found on chip or fetched from DRAM, and a
firmware thread is woken with the parsed fields and the state already in its I/O bank.
When the thread executes ``done``, its result words tell the editor what to send, and a
reorder buffer releases packets in ingress order.

.. code-block:: text

    MAC rx --> kn_rx --> kn_fex --> kn_dsp <--> kn_fsc <--> kn_flk <--> AXI4 master (DRAM)
    host inject -^ |                |  ^                      ^
    (via kn_hif)   v                v  | retire               |
                kn_pbuf        kn_cluster (16 x kn_eng) <--> kn_mtr
                   ^                |                       kn_age (aging, scrub)
                   |                v
    MAC tx <-- kn_tx <-- kn_fmo <-- kn_ord
    host punt <- kn_hif <-/
    kn_csr (AXI4-Lite slave)    kn_err (log, counters, irq)

Rates and budgets
-----------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - 64-byte frame interval at 100 Gb/s (84 bytes on the wire)
     - 6.72 ns, 3.86 cycles
   * - Issue slots per packet per thread at 148.8 Mpps
     - 64 × 3.86 / 4 = 61.8
   * - Firmware budget per packet
     - 48 instructions on average, a mean meter wait of 4 slots, and 2 slots from the retire read to the next wake
   * - Cluster capacity at that budget
     - One packet per 3.4 cycles, and one per 3.6 cycles with one engine quarantined
   * - Sustained acceptance of every unit outside the cluster
     - One packet per 3 cycles
   * - 64-byte cache-hit latency at low load
     - About 300 cycles (receive 10, parse 20, dispatch 25, firmware 210, retire and release 35). The limit is 700.
   * - DRAM read latency
     - 300 ns, which is 173 cycles, and two dependent reads per miss
   * - Outstanding DRAM reads
     - 128, with the read-slot index as ARID

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Job
   * - Receive and packet buffer
     - ``kn_rx``, ``kn_pbuf``
     - Assembles MAC and injected frames into 128-byte cells, computes the frame's one's-complement sum, drops and counts by reason, assigns sequence numbers, and passes a descriptor and the first 128 bytes to the parser
   * - Field extraction engine
     - ``kn_fex``
     - Microcoded parser, field vector, flow key, flow hash, checksum and length checks, malformed codes
   * - Flow lookup
     - ``kn_flk``
     - Bucket and entry reads, signature and key compare, insert, delete, AXI4 master, write buffer
   * - Flow-state cache
     - ``kn_fsc``
     - 4,096 lines in 512 sets of 8 ways, write-back, SECDED, poison, fetch queue, last-seen stamps
   * - Flow-ordered dispatcher
     - ``kn_dsp``
     - Lock table, waiter lists, context pool, ready list, thread assignment, bank load, retire, handoff, reissue
   * - Engine cluster
     - ``kn_cluster``, ``kn_eng``
     - 16 RV32IM four-thread barrel engines, I/O banks, dispatch and retire buses, meter request network
   * - Meter unit
     - ``kn_mtr``
     - 16,384 srTCM meters, pipelined read-modify-write with bypass
   * - Field modification engine
     - ``kn_fmo``
     - Header edits, incremental checksums, VLAN push and pop, up to two outputs
   * - Order restorer and transmit
     - ``kn_ord``, ``kn_tx``
     - 512-slot reorder buffer, cell reads, realignment, MAC and punt streams, cell freeing
   * - Error manager
     - ``kn_err``
     - Error log, interrupt causes, quarantine on parity error
   * - Host path and control
     - ``kn_hif``, ``kn_csr``
     - Punt and inject queues, AXI4-Lite register file, load windows, counters
   * - Aging and scrub
     - ``kn_age``
     - Bucket table walk for idle flows, rewrite of corrected ECC rows

Common modules (``kn_ram_sp``, ``kn_ram_1r1w``, ``kn_secded_enc``, ``kn_secded_dec``,
``kn_fifo``, ``kn_arb_rr``, ``kn_rst_sync``) are shared by every unit. Arrays over 4,096
bits sit behind the RAM wrappers, which map them to the ASAP7 fakeram macros in synthesis.
The macros have one port and no write mask, so every large memory writes whole rows.

Unit interfaces
---------------

Every interface below is a valid/ready handshake unless it says otherwise. A transfer
happens in a cycle where both are high. Field layouts are the ones of the include files
(``kn_fields.vh``).

Receive to parser
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``rx_fex_valid``, ``rx_fex_ready``
     - 1
     - Handshake, one transfer per good frame
   * - ``rx_fex_desc``
     - ``KN_DESC_W``
     - Head cell, length, port, timestamp, sequence number, frame sum, host flag
   * - ``rx_fex_hdr``
     - 1,024
     - First 128 bytes of the frame, byte 0 in bits 7:0, zero past the frame's end

The frame sum in the descriptor is the 16-bit one's-complement sum (end-around carry, not
inverted) of the frame's bytes taken as big-endian 16-bit words from byte 0, with an odd
last byte padded with zero. It stops at the L3 end when the frame is IP: ``kn_rx`` reads
the EtherType after up to two VLAN tags (0x8100 or 0x88A8) in the first beat and, for
IPv4, ends the sum at the L3 offset plus the total length, and for IPv6 at the L3 offset
plus 40 plus the payload length, when that point is inside the frame. For other frames,
and when the length points past the frame's end, the sum covers the whole frame. This lets
the parser check the L4 checksum of any frame, whatever follows the L3 end.

``kn_rx`` holds a frame's descriptor until the parser takes it. The buffer has room for
the descriptors of at least four frames, so that back-to-back minimum frames never wait
for the parser at its sustained rate.

Context pool, parser and dispatcher
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``dsp_fex_ctx_valid``, ``dsp_fex_ctx_ready``, ``dsp_fex_ctx``
     - 1, 1, 8
     - A free context. The parser takes one before it accepts a new frame.
   * - ``dsp_fex_rei_valid``, ``dsp_fex_rei_ready``
     - 1
     - A reissued packet, which enters ahead of new frames
   * - ``dsp_fex_rei_ctx``, ``dsp_fex_rei_desc``
     - 8, ``KN_DESC_W``
     - Its own context and its descriptor. The parser reads the header cell itself.
   * - ``fex_dsp_valid``, ``fex_dsp_ready``
     - 1
     - A parsed packet
   * - ``fex_dsp_ctx``, ``fex_dsp_desc``
     - 8, ``KN_DESC_W``
     - Context and descriptor
   * - ``fex_dsp_fields``
     - 512
     - Bank words 0 to 15 as dispatched, with the status field zero
   * - ``fex_dsp_key``, ``fex_dsp_hash``
     - 320, 64
     - Flow key and flow hash
   * - ``fex_dsp_reissue``
     - 1
     - The packet is a reissue and keeps its lock

New packets leave the parser in sequence-number order, whatever their header depths, so
packets of one flow reach the lock table in ingress order. Reissued packets are not held
back by this rule.

Packet buffer ports
~~~~~~~~~~~~~~~~~~~

``kn_pbuf`` has one write port for ``kn_rx``, two read ports and a free port. Each read
port takes a cell index and answers with the corrected cell after a fixed latency, with no
backpressure on the answer, so a requester issues only when it has room.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``tx_pbuf_rd_valid``, ``tx_pbuf_rd_ready``, ``tx_pbuf_rd_cell``
     - 1, 1, 11
     - Transmit read request
   * - ``pbuf_tx_rd_valid``, ``pbuf_tx_rd_data``, ``pbuf_tx_rd_next``, ``pbuf_tx_rd_uncorr``
     - 1, 1,024, 11, 2
     - Answer: the cell, the next cell of its chain, an uncorrectable flag for each 64-byte half
   * - ``fex_pbuf_rd_*``, ``pbuf_fex_rd_*``
     - as above
     - Reissue header read port, same form
   * - ``tx_pbuf_free_valid``, ``tx_pbuf_free_ready``
     - 1
     - Free a whole frame
   * - ``tx_pbuf_free_head``, ``tx_pbuf_free_cells``
     - 11, 8
     - Head cell and number of cells of the frame

The free port walks the link list at one cell per cycle. Transmit reads have priority over
reissue reads, and writes from ``kn_rx`` have priority over both, so the receive path never
waits.

Dispatch bus
~~~~~~~~~~~~

The dispatcher writes a free thread's bank in two beats and then starts it. There is no
ready signal. The dispatcher only addresses a thread that it knows is free.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``dsp_cl_valid``
     - 1
     - A beat
   * - ``dsp_cl_thread``
     - 6
     - Engine (bits 5:2) and thread (bits 1:0)
   * - ``dsp_cl_beat``
     - 1
     - 0 for bank words 0 to 15, 1 for words 16 to 31
   * - ``dsp_cl_data``
     - 512
     - Bank words
   * - ``dsp_cl_entry``
     - 13
     - Entry byte address, valid with beat 1, which also starts the thread

Beat 0 and beat 1 of one thread are sent in consecutive cycles.

Retire bus
~~~~~~~~~~

The cluster collects threads that have executed ``done`` or were killed, reads their banks
and sends them to the dispatcher in two consecutive beats. There is no ready signal,
because retire never waits.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``cl_dsp_valid``
     - 1
     - A beat
   * - ``cl_dsp_thread``
     - 6
     - The retiring thread
   * - ``cl_dsp_beat``
     - 1
     - 0 for words 0 to 15, 1 for words 16 to 31
   * - ``cl_dsp_data``
     - 512
     - Bank words
   * - ``cl_dsp_done``
     - 32
     - The ``done`` operand, valid with beat 0
   * - ``cl_dsp_result0``, ``cl_dsp_result1``, ``cl_dsp_results``
     - 32, 32, 2
     - The result words and how many were emitted, valid with beat 0
   * - ``cl_dsp_fault``
     - 4
     - The fault code, zero after a normal ``done``, valid with beat 0

A thread becomes free in the cycle after its beat 1 is sent. The cluster also reports
``cl_dsp_idle`` (one bit per thread, high when free) and ``cl_dsp_failed`` (one bit per
engine that had an imem parity error and whose threads must be reissued).

Meter network
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``cl_mtr_valid``, ``cl_mtr_ready``
     - 1
     - One request from the round-robin arbiter over the 16 engines
   * - ``cl_mtr_thread``, ``cl_mtr_index``
     - 6, 14
     - Requesting thread and meter
   * - ``cl_mtr_bytes``, ``cl_mtr_color``, ``cl_mtr_ts``
     - 16, 2, 48
     - Byte count, pre-color, ingress timestamp
   * - ``mtr_cl_valid``, ``mtr_cl_thread``, ``mtr_cl_color``
     - 1, 6, 2
     - The result, without backpressure

Retire to reorder buffer
~~~~~~~~~~~~~~~~~~~~~~~~

The dispatcher writes one record into the reorder slot of the packet's sequence number at
retire, and for packets that the dispatcher ends itself (malformed drop and punt actions).
The reorder buffer accepts one record every cycle, so there is no ready signal.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``dsp_ord_valid``, ``dsp_ord_seq``
     - 1, 9
     - Record and its slot
   * - ``dsp_ord_desc``
     - ``KN_DESC_W``
     - The packet's descriptor
   * - ``dsp_ord_results``, ``dsp_ord_result0``, ``dsp_ord_result1``
     - 2, 32, 32
     - Number of outputs and their result words
   * - ``dsp_ord_edit``
     - 512
     - Bank words 8 to 23 at retire (addresses, ports, VLAN, MACs)
   * - ``dsp_ord_hdr_info``
     - 32
     - From the context: protocol (bits 7:0), L3 offset (15:8), L4 offset (23:16), and bank word 0 bits 27:21 at dispatch in bits 31:25 (key type, VLAN count, IPv4 options, fragment). Key type is 0 for non-first fragments.
   * - ``dsp_ord_punt_reason``
     - 8
     - For a hardware punt, the reason, and the packet is sent unmodified

Control and counters
~~~~~~~~~~~~~~~~~~~~

``kn_csr`` owns every register of the map and drives each configuration value to its unit
as a plain wire named ``cfg_*``. Counters live in ``kn_csr`` too. A unit raises one bit of
the ``cnt_event`` vector (``KN_CNT_NUM`` bits, indexed by the ``KN_CNT_*`` localparams) for
one cycle per event. A unit that can see two events of one kind in a cycle raises them in
consecutive cycles through its own small counter. Load windows are served by write and read
ports that ``kn_csr`` drives into the unit that owns the memory (``csr_imem_*``,
``csr_dmem_*``, ``csr_ucode_*``, ``csr_mtr_*``), each a request with a one-cycle or longer
answer and a SLVERR flag.

Engine ports
~~~~~~~~~~~~

``kn_cluster`` instantiates 16 ``kn_eng``. The engine's own testbench drives these ports
directly, so they are part of the specification.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronized reset
   * - ``cfg_watchdog``
     - in
     - 16
     - Instruction limit per packet
   * - ``eng_quarantine``
     - in
     - 1
     - While high, threads that are free stay free and the load windows may write imem and dmem
   * - ``disp_valid``, ``disp_tid``, ``disp_beat``, ``disp_data``, ``disp_entry``
     - in
     - 1, 2, 1, 512, 13
     - Dispatch beats for thread ``disp_tid``, as on the dispatch bus. Beat 1 starts the thread at ``disp_entry``.
   * - ``ret_valid``, ``ret_ready``
     - out, in
     - 1
     - Retire beats. The engine offers one thread at a time, beat 0 then beat 1.
   * - ``ret_tid``, ``ret_beat``, ``ret_data``
     - out
     - 2, 1, 512
     - Thread, beat and bank words
   * - ``ret_done``, ``ret_result0``, ``ret_result1``, ``ret_results``, ``ret_fault``
     - out
     - 32, 32, 32, 2, 4
     - Valid with beat 0, as on the retire bus
   * - ``idle``
     - out
     - 4
     - One bit per thread, high when free. A thread is freed in the cycle after its beat 1 is taken.
   * - ``mtr_req_valid``, ``mtr_req_ready``
     - out, in
     - 1
     - Meter request
   * - ``mtr_req_tid``, ``mtr_req_index``, ``mtr_req_bytes``, ``mtr_req_color``, ``mtr_req_ts``
     - out
     - 2, 14, 16, 2, 48
     - Thread, meter, byte count, pre-color and timestamp (from bank words 2 and 3 at dispatch)
   * - ``mtr_rsp_valid``, ``mtr_rsp_tid``, ``mtr_rsp_color``
     - in
     - 1, 2, 2
     - Meter result for a thread of this engine
   * - ``csr_imem_we``, ``csr_imem_re``, ``csr_imem_addr``, ``csr_imem_wdata``
     - in
     - 1, 1, 11, 32
     - imem load window (word address)
   * - ``csr_dmem_we``, ``csr_dmem_re``, ``csr_dmem_addr``, ``csr_dmem_wdata``
     - in
     - 1, 1, 11, 32
     - dmem load window (bits 10:9 thread, bits 8:0 word)
   * - ``csr_rdata``, ``csr_rvalid``
     - out
     - 32, 1
     - Read answer, one or more cycles after a read
   * - ``parity_error``
     - out
     - 1
     - Pulses when a fetch finds an imem parity error. The thread that fetched stops.
   * - ``trace_valid``, ``trace_tid``, ``trace_pc``, ``trace_insn``
     - out
     - 1, 2, 32, 32
     - One retired instruction per pulse, in each thread's program order
   * - ``trace_rd``, ``trace_rd_data``
     - out
     - 5, 32
     - Destination register and value written (``trace_rd`` is zero when none)
   * - ``trace_mem_we``, ``trace_mem_addr``, ``trace_mem_data``, ``trace_mem_size``
     - out
     - 1, 32, 32, 2
     - A store, its byte address, data (aligned to bit 0) and size (0 byte, 1 half, 2 word)

The trace ports report an instruction when it writes back. An instruction that kills the
thread is not reported. The dispatch writes must not be sent to a thread that is not
free, and the imem and dmem windows must not write while the engine is in service.

Flow-state path
~~~~~~~~~~~~~~~

``kn_dsp`` sends the cache one ordered command stream. Lookups and retire writes travel
in it in the order that the lock stage produced them, so a lookup that follows the retire
which freed a lock always sees that retire's line. ``kn_dsp`` queues retire commands in
front of this channel (at most one per thread), so a busy cache never stalls the retire
bus.

.. list-table:: Dispatcher to cache
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``dsp_fsc_valid``, ``dsp_fsc_ready``
     - 1
     - One command
   * - ``dsp_fsc_op``
     - 2
     - 0 lookup, 1 retire, 2 age check
   * - ``dsp_fsc_ctx``
     - 8
     - The packet's context
   * - ``dsp_fsc_hash``, ``dsp_fsc_key``
     - 64, 320
     - Flow hash and key
   * - ``dsp_fsc_stamp``, ``dsp_fsc_class``
     - 32, 3
     - Last-seen stamp and, for a retire, the aging class
   * - ``dsp_fsc_syn``
     - 1
     - Lookup: the packet may be auto-inserted
   * - ``dsp_fsc_disp``
     - 3
     - Retire: the disposition after the alias rule (an ``ALIAS`` packet's write becomes discard)
   * - ``dsp_fsc_line``
     - 512
     - Retire: the whole new line (key from the context, hardware word, state words)
   * - ``dsp_fsc_unlock``
     - 1
     - Retire: the lock is freed by this retire, so the line is unpinned

.. list-table:: Cache to dispatcher
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``fsc_dsp_valid``
     - 1
     - One answer, without backpressure
   * - ``fsc_dsp_op``
     - 2
     - 0 lookup answer, 1 retire outcome
   * - ``fsc_dsp_ctx``
     - 8
     - The packet's context
   * - ``fsc_dsp_status``
     - 4
     - Lookup status, or for a retire outcome ``HIT`` when the flow's entry exists afterwards and ``NOT_FOUND`` when it does not
   * - ``fsc_dsp_line``
     - 512
     - The newest line of the flow (lookup answers)

Lookup answers may come in any order across contexts. A retire outcome is sent for every
retire whose lock has a waiter (``dsp_fsc_unlock`` low). An ``insert`` outcome waits for the
insert decision in ``kn_flk``, and the head waiter is made ready only after it, with the
retired line if the entry exists and the keys match, and otherwise through its own lookup.

``kn_fsc`` and ``kn_flk`` talk over three channels: a miss request (context, hash, key,
auto-insert flag, stamp) answered by a fill (context, status, line, entry index), a write
channel for evictions, retire write-throughs, inserts and deletes (entry index, line,
kind), and an insert decision answer (context, entry index or full). The write buffer,
read slots and pending-insert table sit in ``kn_flk``. The fetch queue, pin bits and
stamps sit in ``kn_fsc``. The entry index of each cached line is kept beside its tag, so
an eviction needs no lookup.

Recovery, aging and scrub channels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The channels below join the units for the meter journal, the poison write of a line whose
tag was lost, aging and scrub. Each is a valid/ready handshake unless it says otherwise.

.. list-table:: Additions to the dispatch bus and the meter network
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``dsp_cl_ctx``, ``dsp_cl_seq``
     - 8, 9
     - The packet's context and sequence number, valid with beat 0
   * - ``cl_mtr_ctx``, ``cl_mtr_seq``
     - 8, 9
     - The requesting packet's context and sequence number
   * - ``cl_mtr_call``
     - 3
     - The number of meter calls that the thread has made for this packet before this one, stopping at ``KN_METER_CALLS``
   * - ``cl_mtr_reissue``
     - 1
     - The packet was reissued (bank word 0 bit 28)

``kn_mtr`` keeps the meter journal. Each context has ``KN_METER_CALLS`` rows of a color,
and the sequence number and call count of the packet that wrote them. ``kn_mtr`` also watches
the dispatch bus (``dsp_cl_valid``, ``dsp_cl_beat``, ``dsp_cl_ctx`` and bank word 0 bit 28 of
beat 0) and drops a context's journal at every first-run dispatch, so the journal belongs to
one packet. A reissued request whose context, sequence number and call are in the journal
is answered with the journaled color and changes no meter. A call past ``KN_METER_CALLS`` is
refused with color 3 and changes nothing. Every other request is charged as usual and its
color is journaled.

.. list-table:: Poison write of a line whose tag was lost
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``fsc_flk_wr_kind``
     - 2
     - 3 (``FS_WR_POISON``): ``line`` is the dirty line with its poison bit set
   * - ``flk_fsc_poison_done``
     - 1
     - Pulse without handshake: the poison write is decided and its writes are in the write
       buffer, or the key was not found in DRAM

``kn_flk`` computes the flow hash from the key in the line, looks the key up in DRAM as a
miss does, and queues the line write and a slot word with the poison bit set. ``kn_fsc``
holds every command of the line's set from the tag error until ``flk_fsc_poison_done``, and
has one poison write in flight at a time.

.. list-table:: Aging reads of the flow table (``age_flk_rd_*``, ``flk_age_rd_*``)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``age_flk_rd_valid``, ``age_flk_rd_ready``
     - 1
     - One read
   * - ``age_flk_rd_kind``
     - 1
     - 0 bucket, 1 entry line
   * - ``age_flk_rd_index``
     - 22
     - Bucket index or entry index
   * - ``flk_age_rd_valid``, ``flk_age_rd_ready``
     - 1
     - The answer
   * - ``flk_age_rd_line``
     - 512
     - The line, patched with the write buffer as a lookup's read is
   * - ``flk_age_rd_error``
     - 1
     - The read returned SLVERR or DECERR

.. list-table:: Age checks (``age_dsp_*``, ``dsp_age_*``)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``age_dsp_valid``, ``age_dsp_ready``
     - 1
     - One age check
   * - ``age_dsp_hash``, ``age_dsp_key``
     - 64, 320
     - The flow's hash, computed by ``kn_age`` from the entry's key, and the key
   * - ``age_dsp_entry``
     - 22
     - The entry index that the walk read
   * - ``age_dsp_now``
     - 32
     - The current stamp (``rx_age_now``)
   * - ``dsp_age_valid``
     - 1
     - The outcome, without backpressure
   * - ``dsp_age_result``
     - 2
     - ``KN_AGE_KEPT``, ``KN_AGE_EXPIRED`` (deleted), ``KN_AGE_SKIPPED`` (the lock was held)
       or ``KN_AGE_GONE`` (the key is no longer in the table, or the read failed)
   * - ``rx_age_now``
     - 32
     - Plain wire from ``kn_rx``: bits 51:20 of the newest ingress timestamp

``kn_dsp`` takes an age check into the lock stage only in a cycle in which no packet is
offered, so age checks use spare capacity alone. A check whose lock is held is skipped.
Otherwise it takes the lock, reads the stamp and class from the newest copy (an age-check
command to ``kn_fsc``), deletes the flow when ``now`` less the stamp exceeds
``AGE_TIMEOUT`` of the class, and frees the lock. A packet that meets the lock of an age
check waits behind it as behind any packet.

.. list-table:: Scrub requests (``age_pbuf_scrub_*``, ``age_fsc_scrub_*``, ``age_mtr_scrub_*``)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``valid``, ``ready``
     - 1
     - One scrub read. The packet buffer and the meter unit raise ``ready`` only in a cycle
       in which the array's port would otherwise be idle. The cache takes one read into a
       buffer and does it in such a cycle later, with ``ready`` low until then.
   * - ``row``
     - 12, 12, 14
     - Packet buffer: cell rows 0 to 2,047, then link rows 2,048 to 4,095. Cache: line
       index, which also names the tag row of set ``row[11:3]`` when ``row[2:0]`` is 0.
       Meters: meter index.

A unit that takes a scrub read corrects, counts and logs it as a demand read, and queues a
corrected row for rewrite through its own rewrite path, which a newer write of the row
cancels. An uncorrectable row is handled as the "Errors" section of the interface
specification says for that memory. ``kn_age`` counts a pass in ``SCRUB_PASSES`` when every
row of every array has been read.

Partner command and sequence-number channels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The signals below carry the partner commands of "Translated flows" in the interface
specification and the packet's sequence number to the units that log errors. The entry index
that firmware reads in bank word 26 comes from ``fsc_dsp_entry``. ``kn_dsp`` writes its
entry bits there at dispatch when the status is ``HIT``, ``NEW`` or ``POISONED`` and the valid
bit is set, so lines in the cache and in DRAM keep bytes 41 to 43 zero.

.. list-table:: Additions to the flow-state path and the error sources
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``dsp_fsc_partner``
     - 1
     - With a lookup or a retire: the command is a partner command's, not a packet's. A
       partner lookup is never auto-inserted. The cache sends a retire outcome for every
       partner retire, whatever ``dsp_fsc_unlock`` says.
   * - ``dsp_fsc_seq``
     - 9
     - With a lookup or a retire: the packet's sequence number (for a partner command, that
       of the retiring packet that made it), for the cache's log entries
   * - ``fsc_flk_miss_seq``
     - 9
     - With a miss request: the sequence number of the command that missed, which ``kn_flk``
       keeps with the lookup and writes into the log entry of a DRAM read error
   * - ``dsp cnt_event``, ``dsp ev_*``
     - 32, as the other sources
     - ``kn_dsp`` counts ``PAIR_FAILED`` and logs ``KN_EV_PAIR_FAILED`` with the partner key's
       bucket index in log word 2 and the retiring packet's sequence number

``kn_dsp`` builds the partner key from the retiring packet's key and bank words 8 to 16,
computes its hash with the parser's hash function and seed, and turns the retiring packet's
context into the command's context. The command is a lookup under the partner key's lock,
then a retire built by ``kn_dsp`` itself: an ``insert`` of the partner line when the key was
``NOT_FOUND``, a ``write`` of it when the key was ``HIT`` with the reply marker set, a
``relearn`` of it when the key was ``POISONED``, a ``delete`` for an ``unpair`` whose entry's
reply marker differs from the retiring flow's, and a ``discard`` otherwise. A ``pair`` that
met an entry without the reply marker, a ``pair`` whose ``insert`` outcome is ``NOT_FOUND``
(bucket full), and a partner command of a packet that emitted no result word fail and are
counted. ``kn_fsc`` keeps bit 5 of the hardware byte (the reply marker) of every line
through every path, and ``kn_dsp`` keeps it from the dispatched line in the retire line.

.. list-table:: Free counts for the ``FREE_*`` registers (plain wires into ``kn_csr``, no handshake)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``pbuf_free_count``
     - 12
     - Free cells
   * - ``dsp_free_contexts``, ``dsp_free_locks``
     - 9, 9
     - Free contexts and free lock-table entries
   * - ``flk_free_slots``
     - 8
     - Free read slots
   * - ``cl_dsp_idle``
     - 64
     - Idle threads, counted by ``kn_csr``
   * - ``ord_free_slots``
     - 10
     - Sequence numbers not in flight

Each count may lag its unit by a few cycles. Software reads them after ``STATUS.DRAINED``
to check that nothing has leaked.
