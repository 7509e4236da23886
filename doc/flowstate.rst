Flow-state cache and flow lookup
================================

``kn_fsc`` keeps the newest copy of up to 4,096 flow lines on chip and answers the
dispatcher's ordered command stream. ``kn_flk`` owns the flow table in DRAM. It reads
buckets and entries through 128 read slots, decides every insert, and writes lines and
bucket slots through a 64-entry write buffer. The two units talk over four channels that
are described below, and ``kn_flk`` is the only master on the AXI4 DRAM port.

Cache organization
------------------

The cache has 512 sets of 8 ways. A flow's set is hash bits 8:0 and its tag is hash bits
40:9, so a tag match means that the line belongs to the same lock identity. Every hit is
confirmed by a compare of the full 40-byte key, and a line with another key is answered
with ``ALIAS``.

.. list-table:: Cache storage
   :header-rows: 1

   * - Array
     - Rows
     - Row contents
     - Protection
     - Access
   * - Tags
     - 512 sets
     - For each way, the 32-bit tag and the 22-bit entry index
     - SECDED for each way (zero-padded to 64 bits)
     - Read once per command, written whole at install
   * - Data
     - 4,096 lines
     - The 64-byte line
     - SECDED for each 64 bits
     - Read for a hit answer and for a dirty victim, written whole at retire and install
   * - Stamps
     - 4,096 lines
     - Last-seen stamp (32 bits)
     - SECDED
     - Written at every hit and retire, read at eviction and age check
   * - Classes
     - 4,096 lines
     - Aging class (3 bits)
     - SECDED
     - Written at retire, read at every hit, eviction and age check
   * - Line state
     - Flops
     - Valid, dirty, pin and poison bits for each line, 7 pseudo-LRU bits for each set
     - None
     - Every cycle

The data array holds the line as the retire or fill wrote it. The hardware byte and the
stamp that you see in an answer, and that is written to DRAM at eviction, are rebuilt from
the poison flop, the class array and the stamp. The stamp and class are written only at
retire, so every answer carries the stored stamp and class.

Every stamp or class write sets the dirty bit. The stamp array is written without a read,
so the old stamp is not known and the line is marked dirty even when the stamp is
unchanged. A line that has been looked up is therefore always written back when it is
evicted.

Command pipeline
----------------

A command passes four stages, and the cache accepts one command per cycle when nothing
stalls.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Issue
     - Accepts a command, or the head of the fetch queue for install, and reads the tag row
   * - Tag
     - Checks the eight ways of the tag row. It forwards a tag row written by the execute
       stage behind the read.
   * - Execute
     - Searches the fetch queue and the tag row, takes the action of the command, writes the
       line state, and reads or writes the data, stamp and class arrays
   * - Answer
     - Corrects the data line, compares the key and drives ``fsc_dsp_*``

A lookup that hits is answered four cycles after the cycle in which ``dsp_fsc_valid`` and
``dsp_fsc_ready`` are both high. A command that misses leaves the execute stage as a miss
request, and its answer comes from the fill. The issue stage is held for one cycle when an
install writes the tag row, because the tag array has one port. The execute stage is held
while the miss channel or the write queue has no room.

The search order of a lookup is the fetch queue, then the cache. A retire reaches the
cache in the same command stream ahead of any later lookup, so the retire bus needs no
separate search. The write buffer is searched by ``kn_flk`` for the entry line that the
bucket read points to, after both on-chip searches have missed.

.. list-table:: Command actions
   :header-rows: 1

   * - Command
     - On chip (fetch queue or cache)
     - Not on chip
   * - Lookup
     - Pin the line, answer ``HIT``, ``ALIAS`` or ``POISONED``
     - Send a miss request
   * - Retire ``write``, ``relearn``, ``insert``
     - Write the whole line, stamp and class, mark it dirty. ``relearn`` clears the poison
       bit.
     - Write the line through the write buffer to the entry that ``dsp_fsc_entry`` names.
       An ``insert`` goes to ``kn_flk`` for a decision instead.
   * - Retire ``discard``
     - Write the stamp and class
     - Nothing
   * - Retire ``delete``
     - Invalidate the line without write-back and send a delete
     - Send a delete for the entry that ``dsp_fsc_entry`` names
   * - Age check
     - Answer the line with its stored stamp and class, without a pin
     - Send a miss request that keeps the DRAM stamp

A retire with ``dsp_fsc_unlock`` high clears the line's pin. A retire with
``dsp_fsc_unlock`` low is answered with a retire outcome: ``HIT`` when the flow's entry
exists afterwards and ``NOT_FOUND`` otherwise. The outcome of an ``insert`` that was not on
chip is sent when the decision returns from ``kn_flk``. The dispatcher sends such an insert
while it still holds the lock and releases the lock only after the outcome, so no later
packet of the flow can look up ahead of the new entry. After a lookup answered with
``LOOKUP_ERROR``, the cache treats every disposition of that context's retire as
``discard``.

Victims are chosen among empty ways first, then from the pseudo-LRU way onwards among the
unpinned ways. A dirty victim is read out (data, stamp and class) in one cycle, and the
new line is written in the next. The victim's line, with its stamp, class and poison
merged into the hardware byte, goes to the write queue two cycles later.

Fetch queue
-----------

The fetch queue has 8 entries. A fill from ``kn_flk`` with a line (``HIT``, ``NEW`` or
``POISONED``) is answered to the dispatcher in the cycle after it is taken and is pushed
into the fetch queue, pinned (except for an age check) and clean, because DRAM holds the
same line. The queue is searched by
lock identity on every command and updated in place by retires. Its head is installed
through the command pipeline, ahead of new commands when six or more entries are in use and
otherwise only when no command is waiting.

A fill that finds every way of its set pinned is not installed. Its line is written through
the write buffer, and the packet runs from the answer. The flow's later retire then finds
the line off chip and writes through the write buffer as well, so retire never waits for
the fetch queue or a free way. A fill that finds the fetch queue full is handled in the same
way. Waiting for room would stall the read returns behind evictions that wait for those same
reads.

Channels between the cache and the lookup
-----------------------------------------

Every channel is a valid/ready handshake. The cache sends a miss only when its write queue
and its eviction path are empty, and ``kn_flk`` takes a miss only while no write is waiting,
so a miss can never overtake the eviction of its own line.

.. list-table:: Miss request (``fsc_flk_miss_*``)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``valid``, ``ready``
     - 1
     - Handshake
   * - ``ctx``
     - 8
     - The packet's context, which names the lookup until its fill
   * - ``hash``, ``key``
     - 64, 320
     - Flow hash and key
   * - ``syn``
     - 1
     - The flow may be auto-inserted
   * - ``age``
     - 1
     - An age check, which keeps the stamp read from DRAM
   * - ``stamp``
     - 32
     - The packet's stamp, placed in the answered line

.. list-table:: Write channel (``fsc_flk_wr_*``)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``valid``, ``ready``
     - 1
     - Handshake
   * - ``kind``
     - 2
     - 0 line write (eviction or write-through), 1 insert, 2 delete, 3 poison write (see "Flow lookup")
   * - ``ctx``
     - 8
     - Insert: the retiring context
   * - ``entry``
     - 22
     - Line write and delete: the entry index
   * - ``hash``
     - 64
     - Insert: the flow hash
   * - ``line``
     - 512
     - Line write and insert: the whole line with its hardware byte and stamp

.. list-table:: Fill (``flk_fsc_fill_*``)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``valid``, ``ready``
     - 1
     - Handshake
   * - ``ctx``, ``status``
     - 8, 4
     - The lookup's context and its status (``HIT``, ``NEW``, ``NOT_FOUND``, ``TABLE_FULL``,
       ``LOOKUP_ERROR`` or ``POISONED``)
   * - ``entry``
     - 22
     - Entry index of the line
   * - ``hash``, ``line``
     - 64, 512
     - Flow hash and line

.. list-table:: Insert decision (``flk_fsc_ins_*``)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``valid``, ``ready``
     - 1
     - Handshake
   * - ``ctx``
     - 8
     - The retiring context
   * - ``ok``, ``entry``
     - 1, 22
     - The insert claimed entry ``entry``, or (``ok`` low) the bucket was full or its read
       failed

Dispatcher fields added at the end
----------------------------------

Two fields are added at the end of the dispatcher channels. The dispatcher keeps the entry
index of each context and returns it on retire, so that a retire of a line that is no
longer on chip can still be written through.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``fsc_dsp_entry``
     - 23
     - Bit 22 valid, bits 21:0 the flow's entry index, on lookup answers and retire outcomes
   * - ``dsp_fsc_entry``
     - 23
     - The same value on retire, as last answered for the context or handed over with the
       line

Flow lookup
-----------

A miss reads the bucket at ``BUCKET_BASE`` + 64 × (hash & (2^BUCKET_LOG2 − 1)). The
returning bucket is patched with the newest slot writes of that line in the write buffer,
and every claim in the pending-insert table whose slot write is not yet queued is shown
valid with its signature. The signatures of the valid slots are compared with hash bits
63:32, and the entries of the matching slots are read in slot order until the key matches.
An entry line with a whole-line write in the write buffer is not read from DRAM. It is
served from the newest such write instead.

When no slot matches and the lookup may auto-insert (``cfg_auto_insert`` and ``syn``), the
lowest slot is claimed that is free in the patched bucket, not in the pending-insert table,
and not waiting for the B response of a slot write. The lookup is answered ``NEW`` with a
line that holds the key, the valid bit and the stamp, and ``TABLE_FULL`` when no slot
is free in the patched bucket. A slot that is free only because a delete's slot write is
still waiting for its B response is not claimed, and it does not make the bucket full. The
bucket is read again instead, until that write has completed. When slots matched but no key did, the bucket is read again and the decision is
made on that read. An ``insert`` retire reads the bucket again in the same way and answers
on the insert decision channel.

Every decision is made in the last stage of the return pipeline, one per cycle, in the
order the bucket reads return. A claim writes the entry line first. When its B response
arrives, the slot word (valid and signature) is queued with byte strobes, and the claim
leaves the table when that write completes. A delete queues the zeroed slot word and
cancels a claim whose slot word is not yet queued.

.. list-table:: Return pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - Take
     - Accepts an R beat or a write-buffer line, frees the read slot, reads the context row
   * - Compare
     - Patches the bucket or compares the key
   * - Decide
     - Queues an entry read, a bucket re-read, a claim, a fill or an insert decision

A read beat is taken only when every queue behind the pipeline has room for the three
stages, so the pipeline never stalls once a beat is in. Reads use ``arid`` equal to the read
slot, and the lowest free slot is taken.

A poison write (``FS_WR_POISON`` on the write channel) carries a dirty line whose cache tag
was lost. ``kn_flk`` takes one at a time, hashes the key in the line with ``cfg_seed`` in
two cycles, and looks the key up like a miss under a lookup identity of its own. When the
key matches an entry, the line is queued as a whole-line write of that entry with its poison
bit set, and then the slot's flag byte with the valid and poison bits. ``flk_fsc_poison_done``
pulses for one cycle when the flag byte is queued, or when the lookup ends without a match
or with a read error, in which case nothing is written. A matched poison write that finds
fewer than four free write-buffer entries reads the bucket again rather than stalling the
return pipeline.

An aging read (``age_flk_rd_*``) reads one bucket or entry line for ``kn_age``. ``kn_flk``
takes one at a time and gives it the request stage only in a cycle in which no lookup read
waits there, so it uses one of the read slots that the lookup limit below leaves free. The
read passes the return pipeline like a lookup's read. A bucket is answered patched with the
newest slot words and flag bytes in the write buffer and with the pending claims, and an
entry line with a whole-line write in the write buffer is served from there, with its poison
bit set when that write failed. ``flk_age_rd_error`` is set when DRAM answered SLVERR or
DECERR. The answer waits in a two-entry queue for ``flk_age_rd_ready``.

At most 116 lookups and inserts are in flight in ``kn_flk``, 12 fewer than the read slots.
Each one holds at most one slot, so an entry read always finds a free slot. Without the
limit, 128 bucket reads can hold every slot while their returns wait for room in the entry
read queue, and the lookup stops.

Write buffer
------------

The write buffer has 64 entries. An entry is a whole-line write (eviction, write-through,
insert entry line, or zero line during table initialization), a slot word written with
byte strobes, or a slot flag byte (byte 4 of the slot, which holds the valid and poison
bits) written with a single byte strobe. Writes are issued in the order they were queued,
all with ``awid`` 0, so writes to one line complete in issue order.

These rules hold for every entry:

* An entry stays until its B response has arrived and every read of its line that was
  outstanding at any time while it was in the buffer has returned.
* A returning bucket read is patched with the newest slot word of each slot in the buffer.
* No read is issued to an entry line with a whole-line write in the buffer.
* A returning bucket read takes the newest flag byte of each slot in the buffer over the
  slot word.
* An entry whose write returned an error stays, and lines served from it are marked
  poisoned, until a later write of the same line replaces it or the poison flag of its slot
  has been written.

A whole-line write of an entry that returns SLVERR or DECERR, and that no later write of the
line has replaced, queues the flag byte of its slot with the valid and poison bits set. The
failed entry leaves the buffer when that flag write completes without error. From then on a
lookup that finds the flag set in the matched slot answers ``POISONED`` when the key of the
entry line matches, because the line in DRAM is older than the write that failed. A delete
of the flow before the flag is queued cancels the flag, and a flag write that fails itself
leaves the failed line in the buffer. An insert's entry line that fails keeps its claim and
stays in the buffer as before, because its slot points at a line that holds no key of the
flow.

A lookup answer of ``POISONED`` always has the poison bit set in the hardware byte of its
line, so the cache and the dispatcher keep the flow poisoned until a ``relearn`` retire.

``kn_flk`` remembers the entry index of the last 16 lookups that answered ``POISONED``
because of a slot flag or a failed line in the buffer. When a whole-line write of one of
these entries arrives with its poison bit clear (a relearned line that is evicted or
written through), the flag byte is written again with only the valid bit set, right after
the line, and the entry is forgotten. A later line write with the poison bit set, or a
delete, also forgets it. If that line write fails in turn, its own poison flag is queued
after the clear, so DRAM ends flagged.
Table initialization
--------------------

``cfg_table_init_start`` starts the walk. The cache clears every valid, dirty and pin bit
and its fetch queue in that cycle, without write-back. ``kn_flk`` queues a zero line for
every bucket and holds ``flk_init_busy`` high until the last of them has completed. You must
start initialization only when the block has drained, because neither unit checks it.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Behavior
   * - Correctable error in a tag or data row
     - Corrected in the answer or eviction, counted in ``ECC_CORRECTED``, logged, and the
       corrected row is queued for rewrite
   * - Correctable error in a stamp or class row
     - Corrected in the answer or eviction, counted in ``ECC_CORRECTED``. The row is not
       rewritten, because the next retire of the line writes it.
   * - Uncorrectable error in a data row
     - The answer is ``POISONED`` and the line's poison bit is set. An evicted line is
       written with its poison bit set. The flow stays poisoned until a ``relearn`` retire.
   * - Uncorrectable error in a tag row
     - The way is invalidated without write-back, counted in ``ECC_UNCORRECTED`` and logged
   * - SLVERR or DECERR on a read
     - That lookup ends with ``LOOKUP_ERROR`` (an insert decision with ``ok`` low), counted in
       ``LOOKUP_ERROR`` and ``AXI_ERRORS``, and logged
   * - SLVERR or DECERR on a write
     - The entry stays in the write buffer, and the slot's poison flag is written, as
       described in "Write buffer". Counted in ``AXI_ERRORS`` and logged with the line
       address

Each of the tag and data arrays has a rewrite queue of two rows. A queued row is written
back only in a cycle in which the pipeline leaves that array's port idle. Every write to a
queued row cancels its rewrite, and a row written in the cycle it would be queued is not
queued, because the corrected copy would otherwise put the older value back. A tag row is
not queued when any of its ways has an uncorrectable error. Table initialization empties
both queues. A row that finds its queue full is corrected again by its next read.

Both units raise bits of their own ``cnt_event`` vector (``CACHE_HITS``, ``CACHE_MISSES``,
``ECC_CORRECTED`` and ``ECC_UNCORRECTED`` from ``kn_fsc``, ``TABLE_FULL``, ``LOOKUP_ERROR``,
``INSERTS``, ``DELETES`` and ``AXI_ERRORS`` from ``kn_flk``) and drive one error-log event
per cycle on ``ev_valid``, ``ev_code``, ``ev_addr`` and ``ev_syndrome``.

Limitations
-----------

The following parts of the specification are not built yet:

* A dirty line with an uncorrectable tag error is dropped. The flow's entry is not written
  back poisoned, so the flow reads its older DRAM state.
* Corrected rows are not queued for rewrite, so the cancellation of hazard rule 7 has
  nothing to cancel yet.
* Only the last 16 entries that were answered ``POISONED`` because of a slot flag are
  remembered. When more poisoned flows are relearned while on chip, the flag of an older one
  is not cleared by its write, and its next lookup from DRAM answers ``POISONED`` again, so
  it must be relearned once more.
* An insert's entry line that fails stays in the write buffer until a later write of the
  line, and a flag write that fails leaves its failed line there too, so each such failure
  holds one of the 64 entries.
* A retire write of a line that is not on chip is written through and not installed.
* An ``insert`` retire of a flow that exists in DRAM but is not on chip inserts a second
  entry.
* Inserts into one bucket are decided in the order their bucket reads return, which can
  differ from retire order.

Other ports
-----------

.. list-table::
   :header-rows: 1

   * - Port
     - Unit
     - Direction
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - both
     - in
     - 1
     - Clock and synchronized reset
   * - ``cfg_table_init_start``
     - both
     - in
     - 1
     - Table initialization pulse
   * - ``cfg_bucket_base``, ``cfg_entry_base``
     - ``kn_flk``
     - in
     - 40
     - Table bases, 64-byte aligned
   * - ``cfg_bucket_log2``, ``cfg_auto_insert``
     - ``kn_flk``
     - in
     - 5, 1
     - Bucket count and auto-insert enable
   * - ``cfg_seed``
     - ``kn_flk``
     - in
     - 64
     - Flow hash seed, for the key of a poison write
   * - ``flk_fsc_poison_done``
     - ``kn_flk``
     - out
     - 1
     - Pulse: the poison write is decided and its writes are in the write buffer
   * - ``age_flk_rd_*``, ``flk_age_rd_*``
     - ``kn_flk``
     - in, out
     - as in the architecture
     - Aging reads of buckets and entry lines
   * - ``flk_init_busy``
     - ``kn_flk``
     - out
     - 1
     - Table initialization is running
   * - ``flk_idle``
     - ``kn_flk``
     - out
     - 1
     - No read, write, claim or return is in flight
   * - ``cnt_event``
     - both
     - out
     - ``KN_CNT_NUM``
     - Counter events
   * - ``ev_valid``, ``ev_code``, ``ev_addr``, ``ev_syndrome``
     - both
     - out
     - 1, 5, 32, 32
     - Error-log event

Tests
-----

``make test-fsc-smoke`` builds both units with their bound checkers (``kn_fsc_chk`` and
``kn_flk_chk``, in ``dv/sva``) and runs them against
a DRAM model with random latency (20 to 100 cycles), out-of-order read returns and random
backpressure. Each case below is checked against a reference map of the flows.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
   * - Table initialization
     - Every bucket line is written with zeros
   * - Auto-insert of 64 flows
     - 64 flows over four cache sets, so every set evicts, all answered ``NEW``
   * - Random traffic
     - 4,000 lookups and retires (write, discard, delete, insert, and writes with a waiter)
       with up to 12 flows locked at once
   * - Full bucket
     - Nine flows of one bucket, the ninth answered ``TABLE_FULL``
   * - Bucket read error
     - SLVERR on a bucket read gives ``LOOKUP_ERROR``
   * - Data array errors
     - A single-bit error in four cached lines is corrected, counted and rewritten, a
       single-bit tag error is corrected and rewritten, a line written after a corrected read
       reads back clean, and a double-bit error gives ``POISONED`` until a ``relearn``
   * - All-miss rate
     - 2,000 lookups of flows that are only in DRAM, at 173 cycles of read latency, with up
       to 200 in flight

.. list-table:: Results
   :header-rows: 1

   * - Figure
     - Value
   * - Checks
     - 32,403 passed, 0 failed
   * - All-miss lookup rate
     - 2,000 lookups in 12,085 cycles, 95.2 Mpps at 575 MHz (target 75)
