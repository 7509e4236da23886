Aging and scrub
===============

``kn_age`` does two background jobs. The walk reads the flow table in DRAM bucket by bucket
and sends an age check for every valid slot to the dispatcher, which expires the flow by the
stamp rule of the specification (Interface specification, section "Stamps and aging"). The
scrubber asks the three SECDED-protected arrays (packet buffer, cache, meters) to read each
of their rows in turn, and each array corrects, counts, logs and rewrites what it finds. The
unit holds no state of the flows and makes no decision about them. It reads, paces, hashes
and counts.

Flow table walk
---------------

The walk visits buckets 0 to 2^``BUCKET_LOG2`` - 1 in order and then starts again at
bucket 0. If ``BUCKET_LOG2`` is lowered in mid-walk, the walk goes on at its bucket index
taken modulo the new bucket count. A visit is one bucket read on the aging read channel of ``kn_flk`` (kind 0). For
every slot of the answer with its valid bit set, the walk reads the entry line (kind 1),
in slot order. The poison bit and the signature of a slot are not looked at, so a poisoned
flow is checked like any other. The flow hash is computed from bytes 0 to 39 of the entry
line with the seeded CRC-64 of the parser (``kn_fex_hash`` with ``SEED``), and the age check
goes to ``kn_dsp`` with the hash, the key, the entry index and the current stamp. The
dispatcher takes the flow's lock, reads the stamp and class from the newest copy and deletes
the flow if it has been idle for longer than ``AGE_TIMEOUT`` of its class, as described in
the architecture under "Recovery, aging and scrub channels".

A bucket read that fails (``flk_age_rd_error``) skips the whole bucket, and an entry read
that fails skips that flow. In both cases the walk goes on with the next read. The flow is
checked again on the next walk.

Pacing
~~~~~~

A new bucket read may start ``AGE_CTRL[23:0]`` cycles after the previous one (a value of 0
acts as 1). The interval is counted from the start of one bucket read to the start of the
next, and entry reads in between do not delay it as long as they fit into the interval. A
new value applies at once, because the walk counts the cycles since the last bucket read.
Entry reads take the read channel ahead of bucket reads, so a full table is walked more
slowly than the interval alone gives.

The walk keeps reads in flight up to two credit limits, so answers never wait on the
dispatcher and ``flk_age_rd_ready`` is high whenever a read is outstanding.

.. list-table:: Walk limits
   :header-rows: 1

   * - Limit
     - Value
     - What it bounds
   * - Bucket credits
     - 16
     - Bucket reads in flight and buckets whose entry reads are not all issued
   * - Entry credits
     - 48
     - Entry reads in flight, keys being hashed, and age checks not yet taken by ``kn_dsp``
   * - Age checks waiting
     - 64 entries of 406 bits
     - FIFO in front of ``age_dsp_*`` (RAM storage)

With a DRAM read latency of 300 ns plus the path through ``kn_flk`` (about 190 cycles), the
bucket credits allow one bucket per 12 cycles and the entry credits one entry per 4 cycles.
Below those rates the interval is exact. The credits also bound how many of the 128 read
slots of ``kn_flk`` the walk can hold (64 at most).

Age checks are offered on ``age_dsp_*`` as soon as they are ready. ``kn_dsp`` takes one only
in a cycle in which no packet is offered to its lock stage, so the walk uses spare lock
capacity alone.

Enable, disable and table initialization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Aging runs while ``AGE_CTRL[31]`` is set and ``STATUS.TABLE_INIT_BUSY`` is clear. When either
stops it, no new bucket read starts. A bucket read that was already offered is still taken,
and every bucket already read is finished: its entry reads are issued and its age checks
sent and answered. ``age_busy`` (``STATUS.AGE_BUSY``) is high from the first read of a visit
until the outcome of its last age check has returned, so once it is low nothing of the walk
is in flight. Table initialization is refused while it is high. When aging is enabled
again, the walk continues at the bucket after the last one read. A reset starts the walk
over at bucket 0.

``rx_age_now`` is sampled while no age check is offered and held while one waits, so the
stamp of a check may be a few cycles older than ``rx_age_now``. Because ``rx_age_now`` follows
both receive sources, a flow's stored stamp can also be newer than the stamp of the check.
The dispatcher must treat such a flow as not idle.

Scrub
-----

The scrubber requests rows on three channels, one per array. Each channel requests its rows
in order, one at a time, and a new request is raised ``SCRUB_CTRL[23:0]`` cycles after the
previous one was raised (a value of 0 acts as 1), or as soon as the previous one is taken if
that is later. The array raises ``ready`` only in a cycle in which its port would otherwise
be idle, so a busy array slows its own channel only. When an array has been given its last
row it waits until the other two have been given theirs. A pass is then counted in
``SCRUB_PASSES`` and all three start again at row 0. Clearing ``SCRUB_CTRL[31]`` stops new
requests and keeps each channel's place in the pass.

.. list-table:: Scrub rows
   :header-rows: 1

   * - Channel
     - Rows
     - Meaning
   * - ``age_pbuf_scrub_*``
     - 4,096
     - Cell rows 0 to 2,047 (data and the cell's link), then link rows 2,048 to 4,095 (the
       link copy of the free walk and the free list)
   * - ``age_fsc_scrub_*``
     - 4,096
     - Cache line index, which also names the tag row of set ``row[11:3]`` when ``row[2:0]`` is 0
   * - ``age_mtr_scrub_*``
     - 16,384
     - Meter index

The meters have the most rows, so a pass takes 16,384 intervals.

Packet buffer side
~~~~~~~~~~~~~~~~~~

``kn_pbuf`` serves a cell row through the same maintenance read that re-reads queued
rewrites. It takes the request only when no receive write, rewrite, transmit read, reissue
read or queued rewrite wants the array in that cycle. A corrected row is rewritten as soon as
the write port is free, unless a write of that row came between the read and the rewrite.
A link row is read from both link arrays in a cycle in which neither the free walk nor the
free list reads them. A corrected link is rewritten into the array it came from, and a newer
write of that link (a cell write or a free-list push) cancels the rewrite. Demand reads of
the links by the free walk and the allocator queue their corrected links for the same
rewrite. Every corrected or uncorrectable read is counted in ``ECC_CORRECTED`` or
``ECC_UNCORRECTED`` and logged with unit ``PBUF``, the row and a syndrome whose bits 14:13
name the array (0 cells, 1 walk link copy, 2 free list). An uncorrectable row is not
rewritten. A frame that uses it is aborted on transmit, as the specification says.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronized reset, active low
   * - ``cfg_age_ctrl``, ``cfg_scrub_ctrl``
     - in
     - 32, 32
     - ``AGE_CTRL`` and ``SCRUB_CTRL``
   * - ``cfg_bucket_log2``, ``cfg_seed``
     - in
     - 5, 64
     - ``BUCKET_LOG2`` and the hash seed
   * - ``table_init_busy``
     - in
     - 1
     - Table initialization is running, so no bucket read starts
   * - ``rx_age_now``
     - in
     - 32
     - Current stamp from ``kn_rx``
   * - ``age_flk_rd_valid``, ``age_flk_rd_ready``, ``age_flk_rd_kind``, ``age_flk_rd_index``
     - out, in, out, out
     - 1, 1, 1, 22
     - Bucket (kind 0) or entry line (kind 1) read
   * - ``flk_age_rd_valid``, ``flk_age_rd_ready``, ``flk_age_rd_line``, ``flk_age_rd_error``
     - in, out, in, in
     - 1, 1, 512, 1
     - Answer, in the order of the reads
   * - ``age_dsp_valid``, ``age_dsp_ready``
     - out, in
     - 1
     - Age check
   * - ``age_dsp_hash``, ``age_dsp_key``, ``age_dsp_entry``, ``age_dsp_now``
     - out
     - 64, 320, 22, 32
     - Flow hash, key, entry index and current stamp
   * - ``dsp_age_valid``, ``dsp_age_result``
     - in
     - 1, 2
     - Outcome, without backpressure
   * - ``age_pbuf_scrub_valid``, ``age_pbuf_scrub_ready``, ``age_pbuf_scrub_row``
     - out, in, out
     - 1, 1, 12
     - Packet buffer scrub request
   * - ``age_fsc_scrub_valid``, ``age_fsc_scrub_ready``, ``age_fsc_scrub_row``
     - out, in, out
     - 1, 1, 12
     - Cache scrub request
   * - ``age_mtr_scrub_valid``, ``age_mtr_scrub_ready``, ``age_mtr_scrub_row``
     - out, in, out
     - 1, 1, 14
     - Meter scrub request
   * - ``age_busy``
     - out
     - 1
     - ``STATUS.AGE_BUSY``
   * - ``cnt_event``
     - out
     - 32
     - One bit per counter, a pulse per event

The read channel has no tag, so ``kn_flk`` must answer aging reads in the order in which it
took them.

Registers and counters
----------------------

.. list-table::
   :header-rows: 1

   * - Register
     - Use
   * - ``AGE_CTRL``
     - Bit 31 enables the walk. Bits 23:0 give the cycles between two bucket reads.
   * - ``SCRUB_CTRL``
     - Bit 31 enables scrub. Bits 23:0 give the cycles between two requests of one array.
       The reset value is 0x00000100 (off, 256 cycles).
   * - ``BUCKET_LOG2``, ``SEED_LO``, ``SEED_HI``
     - Size of the walk and the hash seed
   * - ``STATUS.AGE_BUSY``
     - ``age_busy``
   * - ``AGED``
     - Outcome ``KN_AGE_EXPIRED``
   * - ``AGE_CHECKS``
     - Outcomes ``KN_AGE_KEPT``, ``KN_AGE_EXPIRED`` and ``KN_AGE_GONE``
   * - ``AGE_SKIPPED``
     - Outcome ``KN_AGE_SKIPPED``
   * - ``SCRUB_PASSES``
     - A pass over every row of the three arrays

Each counter event is raised one cycle after the outcome or the end of the pass.

Periods
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Make target
   * - Walk of 524,288 buckets (4,194,304 entries) at interval 1, about 10,000 valid slots
     - 6,324,887 cycles, 11.0 ms
     - ``test-age-period``
   * - Walk of 524,288 buckets at interval 1, every slot valid
     - 17,301,089 cycles, 30.1 ms
     - ``test-age-period``
   * - Bucket visits per cycle at intervals 8, 25 and 100
     - 0.12500, 0.04000, 0.01000
     - ``test-age``
   * - Scrub pass at the reset value of ``SCRUB_CTRL`` (256 cycles), ready always high
     - 4,194,052 cycles, 7.29 ms
     - ``test-age``
   * - Scrub pass at interval 0, ready always high
     - 16,387 cycles
     - ``test-age``

The walk figures use a lookup model that answers every read 190 cycles after taking it and a
dispatcher model that takes every check at once. They measure the credit limits above, not
the spare capacity of the lock stage under traffic. Whether target (a) traffic keeps line
rate with aging at its highest rate has not been measured.

In the top level
----------------

``kn_top`` connects ``kn_age`` to ``kn_rx`` (``rx_age_now``), ``kn_flk``, ``kn_dsp``,
``kn_pbuf``, ``kn_fsc``, ``kn_mtr`` and the register file. In the top level the walk is
slower than its pacing allows, because ``kn_dsp`` handles one age check at a time
(``kn_flk`` serves up to eight aging reads at once). Scrub is off at reset, because the
cache's tag rows and the meters hold power-up content until table initialization writes
them. You enable it with ``SCRUB_CTRL`` after table initialization.

Verification
------------

``make test-age`` runs the unit testbench (``dv/age``) on ``kn_age`` with the bound checker
``kn_age_chk``. Its models stand in for ``kn_flk`` (a table of up to 524,288 buckets whose
slots and keys are a function of the index, random ready, in-order answers after 4 to 40
cycles, 5% read errors), ``kn_dsp`` (random ready, outcomes of every kind after 2 to 30
cycles) and the three scrub ports (random ready). The reference walk follows the answers
the models gave: every bucket in order, every valid slot of every bucket read without error
in slot order, one age check per entry read without error, with the key from the line and
the hash from its own bit-serial CRC-64.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
   * - ``walk``
     - Three whole walks of 64 buckets with backpressure and read errors: order, keys,
       hashes, stamps, counter events
   * - ``sizes``
     - Tables of one and eight buckets, and a table cut from 64 to 8 buckets in mid-walk
   * - ``enable``
     - Twelve stops by ``AGE_CTRL[31]`` or table initialization: no new bucket read,
       ``age_busy`` low within the bound with nothing in flight, quiet while off, the walk
       resumes at the next bucket
   * - ``rate``
     - Visits per cycle at intervals 8, 25 and 100, no two bucket reads closer than the
       interval, and a shorter walk or scrub interval taking effect at once
   * - ``scrub``
     - Every row of every array once per pass and in order, the pass count, the spacing of
       requests, the pass length, and the stop when disabled
   * - ``reset``
     - Reset in mid-walk and mid-pass, then a whole walk from bucket 0
   * - ``period`` (``make test-age-period`` only)
     - The two walk periods in the table above

``make test-rx-smoke`` drives the packet buffer's scrub port in row order, as ``kn_age``
does, and plants errors through the RAM backdoor. The directed phases check the ECC counters
exactly against their own count of the errors that a read can find. Under traffic a planted
error may be overwritten before any read finds it, so there the count is only bounded (at
least one, at most four per planted error) and the last pass must find nothing. The checker
``kn_pbuf_chk`` asserts that a scrub request is taken only while the port is idle and that
every write of a row cancels its queued rewrite.

.. list-table::
   :header-rows: 1

   * - Phase
     - What it checks
   * - ``scrub``
     - A flipped bit in a free cell row is corrected, rewritten, logged and counted once in
       two passes
   * - ``scrub links``
     - The same for the walk link copy and the free list, and for a cell row and its link
       copy scrubbed back to back, where the cell's rewrite cancels the link's
   * - ``scrub uncorrectable``
     - A double-bit error in a cell row and in the free list is logged and counted once per
       pass and not rewritten
   * - ``scrub race``
     - A receive write or a free-list push meets a scrub read of its row at each of 32 offsets
       around it. The write cancels the rewrite, the error is counted exactly when the read
       came first, and the frames and links read afterwards are intact.
   * - ``scrub under traffic``
     - Scrub at full rate while frames flow, with a single-bit error planted every 40 cycles.
       Every frame is read back intact, and a final pass finds no error left.
