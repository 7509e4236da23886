Flow-state cache and flow lookup
================================

``kn_fsc`` keeps the newest copy of up to 4,096 flow lines on chip and answers the
dispatcher's ordered command stream. ``kn_flk`` owns the flow table in DRAM. It reads
buckets and entries through 128 read slots, decides every insert, and writes lines and
bucket slots through a 64-entry write buffer. The two units talk over four channels that
are described below, and ``kn_flk`` is the only master on the AXI4 DRAM port.

``kn_flk`` instantiates ``kn_flk_wbuf`` (the write buffer), ``kn_flk_flags`` (slot poison
flags and the answer of a poison write), ``kn_flk_ready`` (the two intake ready ports) and the
parser's ``kn_fex_hash``, which hashes the key of a poison write.

``kn_fsc`` holds the tag, data, stamp and class arrays and the fetch queue. It instantiates
``kn_fsc_tag`` (the issue and tag stages and the execute stage's command registers),
``kn_fsc_exec`` (the execute stage, with ``kn_fsc_victim`` for the victim choice and
``kn_fsc_poison`` for the poison writes of lines with a lost tag word), ``kn_fsc_state`` (the
line state, whose flops sit in 64 ``kn_fsc_sets`` groups of 8 sets), ``kn_fsc_wr`` (the miss queue, the
eviction pipe and the write queue), ``kn_fsc_answer`` (the answer stage, fills and insert
decisions, with ``kn_fsc_insbuf``), ``kn_fsc_ecc`` (ECC counts, rewrite queues and the error
log) and ``kn_fsc_fq`` (the fetch queue). The data, stamp and class arrays sit behind
``kn_fsc_ram`` and the tag array behind ``kn_fsc_tag_ram``. In synthesis each splits its array
into banks of one macro row, and every bank has its own enables, address and data, so that no
control net drives the pins of every macro of an array. In simulation each keeps one array of
flops, as the RAM wrappers do.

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
     - Read once per command on the read port, written whole at install on the write port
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
the poison flop, the class array and the stamp, and keep the reply marker (bit 5) of the
stored line. The stamp and class are written only at retire, so every answer carries the
stored stamp and class.

The dispatcher places the entry index in bytes 41 to 43 of the bank for firmware, so a retire
line can hold it there. The cache clears bytes 41 to 43 of every retire line and fill before
it stores them, and every line that it answers or writes to DRAM has them zero.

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
     - Checks the eight ways of the tag row. It forwards a tag row that the execute stage
       wrote in the cycle of the read or writes behind it.
   * - Execute
     - Searches the fetch queue and the tag row, takes the action of the command, writes the
       line state, and reads or writes the data, stamp and class arrays
   * - Answer
     - Corrects the data line, compares the key and drives ``fsc_dsp_*``. An uncorrectable
       data line sets the line's poison bit in the next cycle.

A lookup that hits is answered four cycles after the cycle in which ``dsp_fsc_valid`` and
``dsp_fsc_ready`` are both high. A command that misses leaves the execute stage as a miss
request, and its answer comes from the fill. Miss requests wait in a four-entry miss queue for
the miss channel, so the commands and installs behind them go on. The execute stage is held
when a miss finds the miss queue full or a write finds the write queue without room, and never
for an install.

The tag array has one read and one write port, so the tag write of an
install never holds the issue stage. A read in the cycle of a write to the same set returns
the old row, and the tag stage uses the row that was written instead.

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
     - Install the line, dirty, over an empty way or a clean victim, or else write it through
       the write buffer, to the entry that ``dsp_fsc_entry`` names. An ``insert`` goes to
       ``kn_flk`` for a decision instead, and its line is installed when the decision claims
       an entry.
   * - Retire ``discard``
     - Write the stamp and class
     - As for ``write``, with the line that the flow was dispatched with, so the flow keeps
       its new stamp
   * - Retire ``delete``
     - Invalidate the line without write-back and send a delete
     - Send a delete for the entry that ``dsp_fsc_entry`` names
   * - Age check
     - Answer the line with its stored stamp and class, without a pin
     - Send a miss request that keeps the DRAM stamp

A retire with ``dsp_fsc_unlock`` high clears the line's pin. A retire with
``dsp_fsc_unlock`` low, and every retire with ``dsp_fsc_partner`` set, is answered with a
retire outcome: ``HIT`` when the flow's entry exists afterwards and ``NOT_FOUND`` otherwise.
A lookup with ``dsp_fsc_partner`` set is never auto-inserted, because the cache clears
``syn`` in its miss request. The outcome of an ``insert`` that was not on
chip is sent when the decision returns from ``kn_flk``. The dispatcher sends such an insert
while it still holds the lock and releases the lock only after the outcome, so no later
packet of the flow can look up ahead of the new entry. After a lookup answered with
``LOOKUP_ERROR``, the cache treats every disposition of that context's retire as
``discard``.

Victims are chosen among empty ways first, then from the pseudo-LRU way onwards among the
unpinned ways. An install over an empty way or a clean victim writes the tag row, the data,
the stamp and the class in its execute cycle and leaves the fetch queue. An install over a
dirty victim writes the tag row, invalidates the victim and reads its data, stamp and class in
its execute cycle. The new line's data, stamp, class and line state are written later, in the
first cycle in which the execute stage uses none of the three arrays and does not update that
queue entry, and the entry is emptied then. A deferred write that has waited 15 cycles holds
the execute stage for one cycle, so a steady stream of hits cannot starve it. Until that write, the queue keeps answering and
updating the line, and the way looks empty to every command, so no other install or merge
(see "Fetch queue") starts while it is pending. The victim's line, with its stamp, class and
poison merged into the hardware byte, goes to the write queue two cycles after its read. An
install that needs the write queue and finds it without room, or meets a pending deferred
write, changes nothing and is issued again later.

Fetch queue
-----------

The fetch queue has 8 entries. A fill from ``kn_flk`` with a line (``HIT``, ``NEW`` or
``POISONED``) is answered to the dispatcher in the cycle after it is taken and is pushed
into the fetch queue, pinned (except for an age check) and clean, because DRAM holds the
same line. The queue is searched by
lock identity on every command and updated in place by retires.

A queued line reaches the cache in one of two ways. A lookup or a retire (other than
``delete``) that finds its line in the queue merges the install into its own execute cycle,
with the tag row that it has read, when the set has a victim, a dirty victim finds room in the
write queue, and no install of that entry or deferred write is under way. Over an empty way or
a clean victim the entry is emptied at once, and over a dirty victim the deferred write above
follows. Otherwise the head is installed through the command pipeline, one install at a time.
Such an install is issued only in a cycle in which no command is offered, so it never delays
a command, and a head that 127 commands have overtaken takes the next issue cycle, which
bounds its wait. An emptied entry leaves the head of the queue without an issue cycle. A SYN
that misses therefore costs two issue slots (its lookup and its retire) when its line is merged
and three when it waits for an idle slot, and at line rate with 5% new flows the install
always finds an idle slot.

An ``insert`` retire of a flow that is not on chip keeps its line, stamp, class and context
in one of four insert slots until the decision returns. When the decision has ``ok`` set (a
claimed entry, or the existing entry of the key), the line is pushed into the fetch queue with that entry index, clean because ``kn_flk`` writes the
same line to DRAM, and pinned when the retire kept the lock for a waiter. A decision with
``ok`` low frees the slot. An insert that finds every slot in use, or whose decision finds the
fetch queue full, is not installed, and the flow's next lookup reads the line from the write
buffer or DRAM.

A fill that finds every way of its set pinned is not installed. Its line is written through
the write buffer, and the packet runs from the answer. The flow's later retire then finds
the line off chip and writes through the write buffer as well, so retire never waits for
the fetch queue or a free way. A fill that finds the fetch queue full is handled in the same
way. Waiting for room would stall the read returns behind evictions that wait for those same
reads. The queue fills when misses hold the execute stage, because installs cannot be issued
then while fills go on arriving (see "Limitations").

Channels between the cache and the lookup
-----------------------------------------

Every channel is a valid/ready handshake. The cache first offers the miss at the head of its
miss queue only when its write queue and its eviction path are empty, and keeps offering it
from then on, and ``kn_flk`` takes
a miss only while no write is waiting, so a miss can never overtake the eviction of its own
line. Writes queued after the miss belong to other lines, because the missing flow is locked
and not on chip.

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
   * - ``seq``
     - 9
     - The command's sequence number (``dsp_fsc_seq``), for the log entry of a read error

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
     - The insert claimed entry ``entry`` or wrote over the existing entry ``entry`` of its
       key, or (``ok`` low) the bucket was full, a read failed, or the key's entry is poisoned

Dispatcher fields added at the end
----------------------------------

The fields below are added at the end of the dispatcher channels. The dispatcher keeps the
entry index of each context and returns it on retire, so that a retire of a line that is no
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
   * - ``dsp_fsc_partner``
     - 1
     - The lookup or retire is a partner command's
   * - ``dsp_fsc_seq``
     - 9
     - The packet's sequence number, with lookups and retires

Flow lookup
-----------

``kn_flk`` registers ``cfg_bucket_base``, ``cfg_entry_base``, ``cfg_bucket_log2`` and
``cfg_auto_insert``, so a change takes effect one cycle later. You change the table registers
only while the block is drained.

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
made on that read. An ``insert`` retire is looked up in the same way, with the key and line
that the write channel carried, and answers on the insert decision channel. When an entry
holds its key and is not poisoned, the retire's line (valid bit set) is queued as a whole-line
write of that entry and the decision is ``ok`` with that entry's index, so the cache installs
the line there. A poisoned entry of the key gives ``ok`` low and no write. The write over an
existing entry needs one free write-buffer entry besides those of the open claims, and without
it the bucket is read again.

Every decision is made in the last stage of the return pipeline, one per cycle, in the
order the bucket reads return. A claim queues the entry line in the write buffer at once and
the slot word (valid and signature, with byte strobes) at the next cycle in which the return
pipeline does not push. The pending-insert table holds a claim only for those few cycles, and
it has four places. From then on the slot word in the write buffer patches every returning
bucket read, and it keeps the slot from being claimed again until its B response. The slot
can never point at an old entry line, because the entry line is written first on the same
AXI ID and an entry line with a write in the buffer is served from the buffer.

A claim needs two free write-buffer entries besides one for the slot word of every earlier
claim still in the table. Write-channel pushes never come between a claim and its slot word,
so a delete can never meet an open claim. A claim that finds no room reads its bucket again,
as does a poison write that finds fewer than four free entries beyond those of the open claims.

.. list-table:: Return pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - Take
     - Accepts an R beat or a write-buffer line, frees the read slot, reads the context row
   * - Compare
     - Patches the bucket or compares the key, and forms the base of the bucket's entry
       addresses for the decide stage
   * - Decide
     - Queues an entry read, a bucket re-read, a claim, a fill or an insert decision

Each miss and each ``insert`` retire writes the context row of its context in the cycle after
``kn_flk`` takes it. The row holds the flow hash, the sequence number of the miss, and the
line (the retire's line, or for a miss the key with the valid bit and the packet's stamp). The
take stage reads the row of a returning lookup by the context that its read slot names, at the
earliest a few cycles after the write. The 256 rows of 585 bits sit in two RAMs of 320 and
265 bits, each with one read and one write port and a read select of its own, so a row read
never holds back intake, and ``fsc_flk_miss_ready`` and
``fsc_flk_wr_ready`` do not depend on the R channel. The two ports cannot meet on one row,
because a context is either being taken in or has a lookup in flight. ``kn_flk_ctx_chk``
asserts that intake takes only a context without a lookup, that a return reads only the row
of a context with one, that both RAMs read the same row, and that a read and a write of one
row never fall in the same cycle.

Intake takes one transfer per cycle, a write ahead of a miss. It is closed during table
initialization, while a poison write's bucket read waits for the bucket read queue, and while
the decide stage holds a poison write's lookup. A write also waits while a slot's flag byte is
still to follow its line write into the write buffer. A miss, an ``insert`` retire and a poison
write need a lookup below the limit given below, a miss and an ``insert`` need room in the
bucket read queue, and a poison write waits until the previous one has ended. A line write or a
delete needs more than eight free write-buffer entries, in a cycle in which the decide stage, a
claim's slot word and the flag writes do not push.

``fsc_flk_wr_ready`` is formed from one readiness per write kind, each complete without the
kind, and ``fsc_flk_wr_kind`` selects among them in ``kn_flk_ready``. ``fsc_flk_wr_valid``
reaches ``fsc_flk_miss_ready`` through one gate there. ``kn_flk_intake_chk`` rebuilds both
ready ports from the rules above and asserts in every cycle that they match, and that a write
is taken exactly on the port's handshake.

The request stage issues reads in this order: the entry reads and bucket re-reads that the
decide stage queued, then the bucket reads of new misses, insert retires and poison writes,
then aging reads. The entry reads and re-reads wait in the return request queue, which has a
row for every read slot. A lookup has at most one read request at a time, and at most 117
lookups are in flight (the limit below and a poison write's lookup), so this queue always has
room for the request of every read that can return. The bucket reads of new lookups wait in a
queue of four entries.

A read beat is taken only when the fill and insert queues have room for whatever the three
stages can push, so the pipeline never stalls once a beat is in. AXI4 lets a slave hold
``arready`` low until it sees an R beat taken, so ``m_axi_rready`` never waits on a queue that
only the AR channel empties. While a write in the buffer still waits for its B response, a read
beat is also taken only when the buffer has room for a claim from the new beat and from every
beat in the two later stages (two entries each beyond those of the open claims), so claims
seldom read their bucket again. A buffer
whose writes all have their B responses never holds back a read beat, because its entries may
wait for that very read. Reads use ``arid`` equal to the read slot, and the lowest free slot is
taken. ``flk_free_slots`` counts the free read slots (128 at rest) and changes in the cycle
after a slot is taken or freed.

A poison write (``FS_WR_POISON`` on the write channel) carries a dirty line whose cache tag
was lost. ``kn_flk`` takes one at a time, hashes the key in the line with ``cfg_seed`` in
two cycles, and looks the key up like a miss under a lookup identity of its own. When the
key matches an entry, the line is queued as a whole-line write of that entry with its poison
bit set, and then the slot's flag byte with the valid and poison bits. ``flk_fsc_poison_done``
pulses for one cycle when the flag byte is queued, or when the lookup ends without a match
or with a read error, in which case nothing is written. A matched poison write that finds
too little room in the write buffer reads the bucket again rather than stalling the return
pipeline.

An aging read (``age_flk_rd_*``) reads one bucket or entry line for ``kn_age``. ``kn_flk``
takes up to eight at once into a ring kept in request order. Each waits for a cycle in which
no lookup read waits at the request stage, so aging reads use only spare request cycles and
the read slots that the lookup limit below leaves free. The read passes the return pipeline
like a lookup's read. A bucket is answered patched with the newest slot words and flag bytes
in the write buffer and with the pending claims, and an entry line with a whole-line write in
the write buffer is served from there, with its poison bit set when that write failed.
``flk_age_rd_error`` is set when DRAM answered SLVERR or DECERR. Answers may return from DRAM
in any order. Each waits in its ring place (a RAM of eight rows) until every older answer has
left, and then passes a two-entry queue to ``flk_age_rd_valid``, so ``kn_age`` sees its
answers in request order.

At most 116 lookups and inserts are in flight in ``kn_flk``, 12 fewer than the read slots.
Each one holds at most one slot, so an entry read always finds a free slot. The poison write
and the eight aging reads fit in the other 12. The same limit keeps the return request queue
from filling.

A DRAM read error is logged with the sequence number that came with the miss
(``fsc_flk_miss_seq``), which ``kn_flk`` keeps in the lookup's context row beside its hash
and key. Read errors of an ``insert`` retire and of a poison write's lookup, and every write
error, are logged with sequence number zero, because ``kn_flk`` does not know the packet
then. A read error of an aging read is not logged. It is answered with ``flk_age_rd_error``.
Word 2 of a read or write error entry is the line address of the failed transfer (byte
address bits 37:6), both for bucket and for entry reads.

.. list-table:: Modules of ``kn_flk``
   :header-rows: 1

   * - Module
     - Contents
   * - ``kn_flk``
     - Intake of misses and the write channel, the request stage, the queues between the
       stages, the write-buffer push order, table initialization and events
   * - ``kn_flk_slots``
     - Read slots, the AR register and ``flk_free_slots``, with the lowest free slot picked by
       the common pick tree ``kn_pick``
   * - ``kn_flk_return``
     - The compare and decide stages of the return pipeline and the per-context lookup state
   * - ``kn_flk_claims``
     - The pending-insert table
   * - ``kn_flk_age``
     - The aging read ring and its answer RAM
   * - ``kn_flk_wbuf``
     - The write buffer, its issue and response queues and the count of outstanding reads of
       each entry's line, with ``kn_pick`` for the free, flag and retry entries
   * - ``kn_flk_count``
     - Population count tree for the used entries and the readers of a pushed line
   * - ``kn_flk_mux``
     - Multiplexer tree that reads one entry's slot word or flag byte for a patch
   * - ``kn_flk_match``
     - Compare of one line address with the lines of every entry or read slot
   * - ``kn_flk_flags``
     - Slot poison flags and the answer of a poison write
   * - ``kn_flk_ready``
     - The select of ``fsc_flk_wr_ready`` by write kind and the gate of ``fsc_flk_miss_ready``

The fill queue (8 rows of 610 bits) keeps its rows in a RAM behind the RAM wrapper. The line
addresses of the read slots (128 × 34 bits) stay in flops, because every write-buffer push
counts the outstanding reads of its line in one cycle to keep rule 4 of the hazard rules, and
a RAM cannot be searched that way.

Write buffer
------------

The write buffer has 64 entries. An entry is a whole-line write (eviction, write-through,
insert entry line, or zero line during table initialization), a slot word written with
byte strobes, or a slot flag byte (byte 4 of the slot, which holds the valid and poison
bits) written with a single byte strobe. Writes are issued in the order they were queued,
all with ``awid`` 0, so writes to one line complete in issue order.

A push waits one cycle in a stage register before it takes an entry, so the push decision
and its address sums never reach the entry compares or the data RAM address in the same
cycle. The staged push counts as an entry in every search. It patches a returning bucket,
keeps its slot from being claimed, counts against the free entries, keeps the buffer from
reading empty, and replaces older writes of its line in its own cycle. A read of an entry
line that the staged push writes or deletes waits one cycle at the request stage and is then
served from the buffer or sent to DRAM. A push that finds the issue queue empty enters the
issue stage straight from the push stage, with its line taken from the push stage rather than
the RAM, and a write that completes without error and that no read holds leaves the buffer in
the cycle of its B response. The push stage therefore adds no cycle to the time a write holds
an entry, and no cycle to a lookup except the wait above.

The entry of the next push is picked one cycle ahead, and the count of free entries that the
admission checks read is formed from the valid bits of the cycle before. Both take a push off
at once, and an entry that leaves the buffer counts as free one cycle later.

Every entry counts the outstanding reads of its line. A read that is issued adds one to every
entry of its line, and a read that returns takes one off them. A pushed entry starts with the
number of busy read slots that hold its line, found by comparing the staged push with every
slot. Every entry of a line therefore carries the same count, and no read has to remember which
entries it holds. The count of a returned read is taken off one cycle after the R beat, but the
entry is released as if it had already been taken off, so a read holds its entries exactly
until its return.

These rules hold for every entry:

* An entry stays until its B response has arrived and no read of its line is outstanding. A
  read issued after the B response also holds the entry.
* A returning bucket read is patched with the newest slot word of each slot in the buffer.
* No read is issued to an entry line with a whole-line write in the buffer.
* A returning bucket read takes the newest flag byte of each slot in the buffer over the
  slot word.
* A whole-line write of an existing entry without a claim whose write returned an error
  stays, and lines served from it are marked poisoned, until a later write of the same line
  replaces it or the response of its slot's poison flag write arrives.
* Every other write that returned an error is issued again from its own entry and stays
  pending until a retry succeeds or a later write of the same bytes replaces it.

A whole-line write of an existing entry (an eviction, a write-through, a poison write or an
``insert`` over an existing entry) that returns SLVERR or DECERR, that carries no claim (see
below), and that no later write of the line has replaced, queues the flag byte of its slot
with the valid and poison bits set.
The flag is queued only while no claim waits for its slot word, so the slot word of an
insert never lands after the flag of its own entry line. The failed entry leaves the buffer
when the response of that flag write arrives, whatever it is. From then on a lookup that
finds the flag set in the matched slot answers ``POISONED`` when the key of the entry line
matches, because the line in DRAM is older than the write that failed. A delete of the flow
before the flag is queued cancels the flag.

An insert's entry line, a slot word, a flag byte and a zero line of table initialization that
fail are put back into the issue queue in the first cycle in which the push stage holds no
push, from the same entry and with the same data, behind every write queued before. A push
that enters the issue stage straight from the push stage can therefore pass a retry that is
still waiting, which is allowed because the push is the newer write, but never one that is
already back in the queue. A retry whose entry a later write has replaced meanwhile is
dropped instead. A failed insert entry line is therefore not
poisoned: lookups go on being served from its entry while it waits. A flag byte queued for
a slot is also written into any older slot word of that slot that is still in the buffer, so
a retry of that word cannot undo the flag. A flag write that fails keeps its slot flagged in
every patched bucket read while it is retried.

Each entry of an insert line carries a claim bit. A whole-line write that is pushed while an
insert line of the same entry is in the buffer without a successful response takes the claim
over, so it is retried as the insert line would be and never flagged. Such a write is common
when the fill of a new flow finds its set pinned, because the flow's retire then writes its
line through a few cycles behind the insert line (the dispatched line itself after a
``discard`` or a killed thread). When such a write and the insert line both fail, the insert
line is dropped as replaced while DRAM may never have held the key, and a poison flag would
leave the slot valid over a line without it. The claim passes along any number of later
writes of the line.

A lookup answer of ``POISONED`` always has the poison bit set in the hardware byte of its
line, so the cache and the dispatcher keep the flow poisoned until a ``relearn`` retire.

``kn_flk`` marks each entry that a lookup answered ``POISONED`` because of a slot flag or a
failed line in the buffer, and each entry whose poison flag it queues, in 1,024 mark bits
indexed by entry index bits 9:0. When a whole-line write of a marked entry arrives with its
poison bit clear (a relearned line that is evicted or written through), the flag byte is
written again with only the valid bit set, right after the line. The marks are cleared only
by table initialization, so an entry that shares its low index bits with a poisoned one gets
a flag write that changes nothing, and a relearned flow is never missed, however many flows
are poisoned. The flag byte of a line write's slot is always the valid flow's own, because a
delete drops the cached line, so writing it valid never revives a deleted slot. If that line
write fails in turn, its own poison flag is queued after the clear, so DRAM ends flagged.
Table initialization
--------------------

``cfg_table_init_start`` starts the walk. The cache clears every valid, dirty and pin bit
and its fetch queue in the next cycle, without write-back, and starts its tag walk then. Each
module of the cache registers the pulse itself, so that no single net reaches every flop of
the line state. ``kn_flk`` queues a zero line for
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
     - Corrected in the answer or eviction, counted in ``ECC_CORRECTED``, logged, and the
       corrected row is queued for rewrite
   * - Uncorrectable error in a data row
     - The answer is ``POISONED`` and the line's poison bit is set. An evicted line is
       written with its poison bit set. The flow stays poisoned until a ``relearn`` retire.
   * - Uncorrectable error in a tag row
     - The way is invalidated, counted in ``ECC_UNCORRECTED`` and logged. A clean line is
       dropped. A dirty line is written to DRAM poisoned, as described below.
   * - SLVERR or DECERR on a read
     - That lookup ends with ``LOOKUP_ERROR`` (an insert decision with ``ok`` low), counted in
       ``LOOKUP_ERROR`` and ``AXI_ERRORS``, and logged with the sequence number of its miss
   * - SLVERR or DECERR on a write
     - The slot's poison flag is written for a failed line of an existing entry, and every
       other failed write is issued again, as described in "Write buffer". Counted in
       ``AXI_ERRORS`` and logged with the line address, once for each failed attempt

The tag word of a way holds its entry index, so a dirty line whose tag word is uncorrectable
cannot be written back by index. The cache holds the command that found the error in the
execute stage, and every command of that set behind it, from the tag error until
``flk_fsc_poison_done``. A command in the execute stage whose set has its tag row checked by a
scrub read in that cycle is held for the cycle, whatever the check finds, so that the hold
never waits for the decode of the tag word. In the first cycle in which the three arrays are idle and the write
queue has room, it reads the line's data, stamp and class and sends the line, with its poison
bit set, on the write channel as ``FS_WR_POISON``. ``kn_flk`` takes the key from the line,
finds the entry and writes it poisoned (see "Recovery, aging and scrub channels" in the
architecture specification). One poison write is in flight at a time. Every dirty line of the
row whose tag word is uncorrectable is written this way, one after another in way order, and
the set's commands wait until the last of them is decided. A dirty line whose tag word is
uncorrectable is never dropped. Sets found by a scrub read or a command while these writes go
on wait their turn in a queue of eight sets, in the order they were found (a command's set
ahead of a scrub read's set found in the same cycle), and the commands of every waiting set
wait as well. While four or more sets wait, the issue stage takes no command or install and
no scrub read is done, because the reads already in flight (the commands in the tag and
execute stages and one scrub read) can find three more sets. Every such tag row is counted in
``ECC_UNCORRECTED`` and logged as described below, and each of its dirty lines reaches DRAM
poisoned, so the next packet of each of these flows is answered ``POISONED`` until a
``relearn`` retire. ``kn_fsc_chk`` asserts that the queue never overflows.

Five sources report to the ``ECC_CORRECTED`` and ``ECC_UNCORRECTED`` backlogs, at most one
row each per cycle: the tag row of a command, the tag row of a scrub read, and the data, stamp
and class rows. Each row read with at least one corrected or uncorrectable word counts once.
Each backlog raises its event once per cycle until it is empty, so every report is counted.
When a backlog holds 32 or more reports, or the error-log queue below holds an event, the
issue stage takes no command or install and no scrub read is done. A backlog passes 31 by at
most 4 (five reports in one cycle less the one raised), and the reads already in flight then add at most 17 (four for the command in the tag
stage, three each for the execute stage, the answer or eviction read and the poison read, and
four for a scrub read), so a backlog stays below 53 and its 6-bit counter never overflows,
which ``kn_fsc_chk`` asserts.

Scrub reads arrive on ``age_fsc_scrub_*``. The cache takes one read into a buffer of one
entry, and raises ``age_fsc_scrub_ready`` while the buffer is empty, so the ready comes from
flops. The buffered read is done in the first cycle in which the execute stage, the deferred
install write and the poison read leave the data, stamp and class arrays idle, and, for a row
whose low three bits are zero, no command, install or tag write uses the tag array either.
The cache therefore takes at most one scrub read every two cycles. A scrub read reads the
line's data, stamp and class rows, and the set's tag row when the low three bits are zero. The data, stamp and
class rows of a valid line are corrected, counted, logged and queued for rewrite as a demand
read's would be. The data, stamp and class rows of an empty way hold no line and are not
checked. The tag row is checked in every way, whether or not the way holds a line. An uncorrectable data row poisons the line unless the line
is written in the same cycle. An uncorrectable tag word of a valid way is handled as for a
command's read, including the poison write of a dirty line. One of an empty way is counted and
logged, and the row is queued for rewrite with that way's word empty, so the next pass finds
it clean.

Because scrub checks the tag words of empty ways, the cache writes every tag row empty at table
initialization, one set per cycle (512 cycles). You must therefore run table initialization
before you enable scrub, or the power-up content of the tag rows is reported. The issue stage
takes no command or install and no scrub read is done during the walk, and an install's tag
write in flight takes the port ahead of it.

Each of the tag, data, stamp and class arrays has a rewrite queue of two rows. A queued row is written
back only in a cycle in which the pipeline leaves that array's port idle. Every write to a
queued row cancels its rewrite, and a row written in the cycle it would be queued is not
queued, because the corrected copy would otherwise put the older value back. The queue
applies both rules from the registered write in the next cycle, and it does not write the row
back in that cycle. A tag row is
not queued when any of its ways has an uncorrectable error. Table initialization empties
both queues. A row that finds its queue full is corrected again by its next read.

Both units raise bits of their own ``cnt_event`` vector (``CACHE_HITS``, ``CACHE_MISSES``,
``ECC_CORRECTED`` and ``ECC_UNCORRECTED`` from ``kn_fsc``, ``TABLE_FULL``, ``LOOKUP_ERROR``,
``INSERTS``, ``DELETES`` and ``AXI_ERRORS`` from ``kn_flk``) and drive one error-log event
per cycle on ``ev_valid``, ``ev_code``, ``ev_addr`` and ``ev_syndrome``.

The cache logs one event for each row it counts, so ``ECC_CORRECTED`` and ``ECC_UNCORRECTED``
together grow by the number of cache events, less one for each row that holds both a corrected
and an uncorrectable word (logged once, as uncorrectable). A data, stamp or class row is logged
with the line index in ``ev_addr`` and its syndrome in ``ev_syndrome``. A tag row is logged
with bit 31 and the set in ``ev_addr``. ``ev_seq`` carries ``dsp_fsc_seq`` of the lookup or
retire whose read found the error, and zero for a scrub, eviction or poison read, an install
and an age check.

The reports of one cycle (up to five rows) take one slot of an eight-slot log queue, and the
queue sends one event per cycle, the line's rows first, then the command's tag row, then the
scrub's tag row. While the queue holds a slot, the issue stage takes no command or install
and no scrub read is done. A slot is taken only in a cycle with a report, and the reads
already in flight when the first slot is taken report in at most six more cycles (two for the
command in the tag stage, its tag row and then its line, and one each for the execute stage,
the answer or eviction read, the poison read and a scrub read). The queue therefore holds at
most seven slots, and ``kn_fsc_chk`` asserts that it never overflows.

Limitations
-----------

The following parts of the specification are not built yet:

* A stamp or class write marks the line dirty even when it leaves both values unchanged,
  because the stamp and class arrays are written without a read. "Stamps and aging" in the
  interface specification asks for the dirty bit only on a change, so a line that has only
  been looked up and retired ``discard`` at the same stamp and class is written back
  needlessly when it is evicted.
* A write that DRAM keeps refusing is retried without end and holds its write-buffer entry,
  and a bucket whose delete keeps failing is read again by every insert into it until the
  delete succeeds.
* A lookup whose bucket read returned before a failed line's poison flag was queued, and
  whose entry read waits in the return request queue until the failed line has left the
  buffer, would read the older line from DRAM as found. The line stays for a whole write round
  trip of its flag, far longer than an entry read waits unless DRAM is slow to take reads,
  and no case forces this order.
* A retire write of a line that is not on chip is installed only over an empty way or a clean
  victim, and is otherwise written through. An ``insert`` retire is installed when its decision
  returns, as described under "Fetch queue".
* Installs cannot be issued while a miss that finds the miss queue full holds the execute
  stage, but fills go on arriving, so the fetch queue can fill and later fills are answered
  without being installed. With every packet a SYN of a new flow at line rate, 6,893 of 12,000
  fills were not installed (``test-fs``, ``cache_rate_new_100``, counted by a probe of the
  cache's events), because the miss channel then carries fewer misses than the line rate and
  misses hold the execute stage for 13,406 cycles. Their retires installed 733 of those lines
  over clean or empty ways and wrote the rest through.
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
   * - ``flk_free_slots``
     - ``kn_flk``
     - out
     - 8
     - Free read slots, for ``FREE_READ_SLOTS``
   * - ``fsc_flk_miss_seq``
     - ``kn_flk``
     - in
     - 9
     - Sequence number of the miss, for the log entry of a read error
   * - ``ev_seq``
     - ``kn_flk``
     - out
     - 9
     - Sequence number of the logged event, zero when ``kn_flk`` does not know the packet
   * - ``flk_fsc_poison_done``
     - ``kn_fsc``
     - in
     - 1
     - The poison write is decided (see "Recovery, aging and scrub channels" in the
       architecture specification)
   * - ``age_fsc_scrub_valid``, ``age_fsc_scrub_ready``, ``age_fsc_scrub_row``
     - ``kn_fsc``
     - in, out, in
     - 1, 1, 12
     - Scrub read of line ``row``, and of the tag row of set ``row[11:3]`` when ``row[2:0]`` is 0.
       ``kn_top`` holds ``age_fsc_scrub_valid`` low until ``kn_age`` is built.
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
   * - ``ev_seq``
     - ``kn_fsc``
     - out
     - 9
     - Sequence number of the error-log event

Tests
-----

``make test-fsc-smoke`` builds both units with their bound checkers (``kn_fsc_chk`` and
``kn_flk_chk``, in ``dv/sva``) and runs them against
a DRAM model with random latency (20 to 100 cycles), out-of-order read returns and random
backpressure. Each case below is checked against a reference map of the flows. In every case,
each lookup answer ``HIT``, ``NEW`` or ``POISONED`` and each retire outcome ``HIT`` must carry
``fsc_dsp_entry`` with its valid bit set, and each miss request must carry the sequence number
of the command that missed. Every third flow retires lines with the reply marker set and with
the entry index in bytes 41 to 43, and every answer must show the marker that the flow's
stored line holds, with bytes 41 to 43 zero.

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
     - A single-bit error in four cached lines is corrected, counted, logged with the line and
       the lookup's sequence number, and rewritten, a single-bit tag error is corrected and
       rewritten, a line written after a corrected read reads back clean, and a double-bit
       error gives ``POISONED`` until a ``relearn``
   * - Partner commands
     - A partner lookup with ``syn`` set is answered ``NOT_FOUND``, not ``NEW``, and every
       partner retire (``insert``, ``write``, ``discard``, ``delete``) with
       ``dsp_fsc_unlock`` high is answered with its retire outcome, while a packet's retire
       with ``dsp_fsc_unlock`` high is not
   * - Installs beside a steady command stream
     - Discard retires of a cached flow offered in every cycle. A new flow's line must wait in
       the fetch queue for exactly 127 commands and then take an offered command's slot. A
       retire that finds its line in the queue must install it with no install issued, over an
       empty way and over a dirty victim, and the queue must be empty before the stream ends.
       Every flow then reads back its newest state.
   * - Two uncorrectable tag words in one row
     - Three dirty lines in one set, two of them with a double-bit error in their tag word. A
       lookup of the third must be answered, the row counted once in ``ECC_UNCORRECTED``, and
       a poison write with the poison bit set must be sent for each of the two lines, in way
       order.
   * - All-miss rate
     - 2,000 lookups of flows that are only in DRAM, at 173 cycles of read latency, with up
       to 200 in flight. Each answer must carry the entry index where the flow was placed and
       the reply marker of its line, which half of the flows have set.

.. list-table:: Results
   :header-rows: 1

   * - Figure
     - Value
   * - Checks (``test-fsc-smoke``)
     - 55,227 passed, 0 failed
   * - All-miss lookup rate (``test-fsc-smoke``)
     - 2,000 lookups in 6,733 cycles, 170.8 Mpps at 575 MHz (target 75)
   * - All-miss lookup rate (``test-fs``, ``perf_all_miss``)
     - One lookup per 3.22 cycles, 178.5 Mpps (target 75)
   * - Inserts with every packet a SYN of a new flow at line rate, writes answered after 173
       cycles (``test-fs``, ``insert_rate``)
     - One insert per 5.79 cycles, 99.4 Mpps, with 2.00 DRAM writes per insert (a known
       failure against the line rate)
   * - The same with writes answered after 40 cycles (``test-fs``, ``insert_rate_fast_writes``)
     - One insert per 3.86 cycles, the offered line rate
   * - Aging reads of buckets beside all-miss lookups (``test-fs``, ``age_read_rate``)
     - 0.0442 per cycle beside the lookups and 0.0447 alone, with the lookups at 3.16 cycles
       each, as without aging reads
   * - Hit rate on the target (a) traffic shape (``test-fs``, ``cache_hit_rate_working_set``)
     - 0.9521 over 189,216 packets with 8,976 SYNs (target 0.95)
   * - Commands at line rate, 5% new flows (``test-fs``, ``cache_rate_new_5``)
     - 0.473 accepted per cycle, no offered command refused, 3.00 issue slots for each SYN
       that misses
   * - Commands at line rate, every packet a new flow (``test-fs``, ``cache_rate_new_100``)
     - 0.513 accepted per cycle, no offered command refused for an install, 2.43 issue slots
       for each SYN
