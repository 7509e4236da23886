Flow-ordered dispatcher
=======================

``kn_dsp`` gives each parsed packet the lock of its flow, asks the flow-state cache for the
flow's line, and loads the packet into a free thread once its state is known. At retire it
writes the packet's record into the reorder buffer, sends the line that the retire leaves to
the cache, and passes the lock and the same line to the next packet of the flow. The unit
holds 256 contexts, a 256-entry lock table and the waiter and ready lists, which are linked
through the contexts so that no queue between them can fill.

The RTL is in ``rtl/dsp`` and you compile it with ``rtl/dsp/dsp.f``. It contains eleven
modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kn_dsp``
     - Context arrays, retire queue, lock stage glue and cache command queue
   * - ``kn_dsp_entry``
     - Entry from the parser
   * - ``kn_dsp_lock``
     - Lock table
   * - ``kn_dsp_handoff``
     - Handoff to the head waiter and the ready list
   * - ``kn_dsp_dispatch``
     - Thread assignment and bank load
   * - ``kn_dsp_retire``
     - Retire bus and reorder records
   * - ``kn_dsp_insert``
     - Insert decisions in flight
   * - ``kn_dsp_partner``
     - Partner commands
   * - ``kn_dsp_age``
     - Age checks
   * - ``kn_dsp_pool``
     - Context pool, per-context flags and free counts
   * - ``kn_pick`` (common)
     - Priority pick over a flag vector, built as a tree

``kn_dsp_partner`` uses the parser's hash module ``kn_fex_hash``, which the file list names.
Layouts private to the unit are in ``kn_dsp_defs.vh``.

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
     - Clock and synchronized reset
   * - ``cfg_dispatch``
     - in
     - 208
     - Entry byte address of class k in bits 13k+12:13k
   * - ``cfg_mal_action``
     - in
     - 64
     - Two bits per malformed code
   * - ``cfg_quarantine``
     - in
     - 16
     - Engines that receive no new packet
   * - ``cfg_auto_insert``
     - in
     - 1
     - ``CTRL.AUTO_INSERT``, folded into ``dsp_fsc_syn``
   * - ``cfg_age_timeout``
     - in
     - 256
     - ``AGE_TIMEOUT`` of class k in bits 32k+31:32k
   * - ``cfg_seed``, ``cfg_bucket_log2``
     - in
     - 64, 5
     - Hash seed for partner keys, and the bucket count for the log entry of a failed pair
   * - ``dsp_fex_ctx_*``
     - out, in, out
     - 1, 1, 8
     - Free contexts offered to the parser
   * - ``dsp_fex_rei_*``
     - out, in, out, out
     - 1, 1, 8, ``KN_DESC_W``
     - Reissued packets with their own context and descriptor
   * - ``fex_dsp_*``
     - in, out, in
     - as in the architecture
     - Parsed packets
   * - ``dsp_fsc_*``
     - out, in
     - as in the architecture
     - Ordered command stream to the cache (lookup, retire and age check), with
       ``dsp_fsc_partner`` and ``dsp_fsc_seq``
   * - ``fsc_dsp_*``
     - in
     - as in the architecture
     - Lookup answers and retire outcomes, without backpressure
   * - ``dsp_cl_*``
     - out
     - 1, 6, 1, 512, 13, 8, 9
     - Dispatch bus, with the context (``dsp_cl_ctx``) and sequence number (``dsp_cl_seq``)
       of the packet valid with beat 0
   * - ``cl_dsp_*``
     - in
     - as in the architecture
     - Retire bus, ``cl_dsp_idle`` (64) and ``cl_dsp_failed`` (16)
   * - ``dsp_ord_*``
     - out
     - as in the architecture
     - One record per packet into the reorder buffer
   * - ``age_dsp_*``
     - in, out, in
     - 1, 1, 64, 320, 22, 32
     - Age checks from ``kn_age``
   * - ``dsp_age_*``
     - out
     - 1, 2
     - Age check outcome, without backpressure
   * - ``cnt_event``
     - out
     - 32
     - Counter events, of which only ``PAIR_FAILED`` is raised
   * - ``ev_valid``, ``ev_code``, ``ev_seq``, ``ev_addr``, ``ev_syndrome``
     - out
     - 1, 5, 9, 32, 32
     - Error log source: ``KN_EV_PAIR_FAILED`` with the retiring packet's sequence number and
       the partner key's bucket index, syndrome zero
   * - ``dsp_free_contexts``, ``dsp_free_locks``
     - out
     - 9, 9
     - Free contexts (the one on offer to the parser included, the one that the idle parser
       holds not) and free lock entries, one cycle behind the pool and the table
   * - ``status_drained``
     - out
     - 1
     - High when every context is free, offered to the parser, or the one that the parser
       took last. The top level raises ``STATUS.DRAINED`` only while the parser and receive
       are idle too.

No channel has a field beyond those of the architecture. The unit counts only failed pairs,
because every other counter that its packets touch is counted by the parser, the cache, flow
lookup, the cluster or the back end. ``kn_age`` counts the age checks from their outcomes.

Context life
------------

A context is offered to the parser from a bitmap of free contexts, lowest index first, and
the parser holds it from the frame's entry to the end of the packet. The pool picks the next
offer and the context of the next age check (the highest free index) one cycle ahead from the
free bits alone, so that the pick is not in the loop that clears a free bit. Because a pick is
one cycle old, neither the parser's offer nor an age check takes a context in the cycle after
a take. A context that returns to the pool can be offered from the second cycle after its
return. When a parsed packet is taken, its context is written into
four one-port arrays, each of which sees at most two accesses per pass of a packet.

.. list-table::
   :header-rows: 1

   * - Array
     - Contents
     - Written
     - Read
   * - Fields
     - Bank words 0 to 15, the packet's key and its sequence number
     - Entry
     - Dispatch
   * - Line
     - Lookup status, entry index and the 64-byte line
     - Lookup answer or handoff
     - Dispatch, partner retire
   * - Retire view
     - Key, hash and descriptor
     - Entry
     - Retire
   * - Waiter view
     - Key, hash, stamp, auto-insert flag, sequence number and partner flag
     - Entry, or a partner command's entry into the lock stage
     - Release of the lock owner ahead of this packet

A thread record (context, status, header information and bank words 26 to 31 as dispatched)
is written at dispatch into a 64-entry 1R1W array and read at retire. The context returns to
the pool when the packet has ended. That is at retire when the packet holds no lock, when
its retire frees the lock, or when the cache's retire outcome arrives when the lock passed
to a waiter of the same key. A malformed packet that is dropped or punted frees its context
as soon as its record is written.

Entry
-----

Each packet is sorted by its malformed code and key type.

.. list-table::
   :header-rows: 1

   * - Packet
     - Handling
   * - Code with action 2
     - Record with no result word (drop), no dispatch
   * - Code with action 3
     - Record with ``dsp_ord_punt_reason`` 0xC0 + code, no dispatch
   * - Key type 0, or code with action 1
     - Dispatched with ``NO_FLOW``, words 16 to 31 zero, no lock
   * - Flow key
     - Lock stage, then lookup or wait
   * - Reissue of a lock owner
     - Ready list at once with its saved status and line
   * - Reissue of a packet without a lock
     - Handled as a new packet, but never takes a lock

The entry accepts one packet every second cycle.

Lock stage
----------

The lock table is a CAM in flops. An entry holds the lock hash (flow-hash bits 40:0) and the
head and tail of the flow's list, whose head is the owner. Operations pass through three
stages, one operation per cycle. The first compares the hash with all 256 entries. Its match
is registered with the update that the second stage makes in the same cycle already applied
(an entry just freed is dropped, and an entry just allocated for the same hash is taken). The
second stage reads the matching entry through that registered match and writes it back, and
the table is updated when the operation leaves it. The third holds the result in registers
until the unit takes it, so the result stage never holds an operation whose table change is
still to come.

The result stage keeps the table's match out of every handshake. The unit's ready for a result
depends only on the registered result and its own queues, and the lock stage's ready for a new
operation depends on that ready and the stage valid bits, so the parser entry, the retire
queue, the partner commands and the age checks that wait for it never see the CAM. The
synthesis guide describes these paths under "Synthesis of kn_dsp".

.. list-table::
   :header-rows: 1

   * - Operation
     - Table
     - Result
   * - Arrival, hash found
     - The packet is linked at the tail
     - It waits
   * - Arrival, hash not found
     - A free entry is allocated
     - Lookup command to the cache
   * - Release, no waiter
     - The entry is freed
     - Retire command with ``dsp_fsc_unlock`` set
   * - Release with a waiter
     - The head moves to the next context
     - Retire command, then the handoff below

A release enters the stage ahead of a new packet. Arrivals are held back while every entry is
either valid or claimed by an arrival in the first two stages, so a full table stalls new
lookups and never a release. Because the pool and the table both have 256 entries, the stall
cannot occur with a full pool. For the same reason an arrival that needs a new entry always
finds one in the second stage, and it never waits there for the free pick. The free pick is a
register, formed one cycle ahead from the valid bits both with and without the entry that the
second stage allocates, and the allocation only selects one of the two.

Handoff
-------

While a release is in the second stage, the head waiter's key is read from the waiter view,
and the result stage compares it with the retiring packet's key. The outcome depends on the
retiring packet's status, its disposition after the rules in the table below, and that
comparison.

.. list-table::
   :header-rows: 1

   * - Case
     - ``dsp_fsc_unlock``
     - Head waiter
   * - Waiter of another key
     - 1
     - Own lookup at once
   * - HIT, NEW or POISONED, retired ``write``, ``insert``, ``relearn`` or ``discard``
     - 0
     - Ready with the retired line, status ``POISONED`` when the line's poison bit stays set,
       otherwise ``HIT``
   * - NOT_FOUND or TABLE_FULL, retired ``insert`` that succeeded
     - 0
     - Ready with the inserted line and its entry index, status ``HIT``
   * - NOT_FOUND or TABLE_FULL, retired ``insert`` that failed
     - 0
     - Own lookup at once
   * - ``delete``, a fault, ``LOOKUP_ERROR``, ``ALIAS``, or no entry left
     - 0
     - Own lookup at once

An insert of a flow that was dispatched without a line is decided before its lock is
released. When such a retire reaches the head of the retire queue, the ``insert`` is sent to
the cache and the retire moves to one of four decision slots (``kn_dsp_insert``), so the
retires behind it go on. Four is the number of insert retires that the cache holds while
their decisions are pending. A slot waits for the retire outcome of its context, and the lock
is then released as a ``write`` of the inserted line when the outcome is ``HIT``, or as a
``discard`` when it is ``NOT_FOUND``. An insert is held at the head while an earlier insert of
its bucket waits for its decision, so inserts into one bucket are decided in retire order.
Decided slots enter the lock stage ahead of the retire queue head, lowest slot first. Only the order of releases of different locks changes, so
every packet of the inserted flow still waits for the decision behind the held lock. With
all four slots waiting, a fifth insert waits at the head of the queue, which is sized so
that a retire never waits at the cluster.

The disposition that reaches the cache in ``dsp_fsc_disp`` follows these rules:

* values 5 to 7, a fault (``cl_dsp_fault`` non-zero), and every disposition of a packet
  dispatched ``LOOKUP_ERROR`` or ``ALIAS`` become ``discard``;
* ``insert`` of a packet dispatched ``HIT``, ``NEW`` or ``POISONED`` becomes ``write``.

Note that an ``ALIAS`` packet's ``delete`` also becomes ``discard``, because the line it
was given belongs to another flow.

The retire line carries the key from the context, the hardware byte (valid, poison cleared
by ``relearn``, the aging class from ``done``), the stamp (ingress timestamp bits 51:20) and
the state words. The state words come from the retire bank for ``write``, ``insert`` and
``relearn``, and from the dispatched line for ``discard``. A retire command is sent for every
packet that held a lock, so the cache always learns the new stamp and class. A lookup does
not stamp the line. The flow's entry index (``dsp_fsc_entry``) is the one that the lookup
answer or the insert outcome returned, and the cache uses it to write an off-chip line
through the write buffer.

Dispatch
--------

The ready list is served in order. Free threads are taken round-robin in engine-interleaved
order (thread t of engine e is slot t × 16 + e), skipping engines that are quarantined or
failed and threads that are not idle. Beat 0 carries bank words 0 to 15 with the status in
word 0 bits 3:0 and bit 28 set for a reissue, and ``dsp_cl_ctx`` and ``dsp_cl_seq`` give the
packet's context and sequence number for the meter journal. Beat 1 carries the line for ``HIT``, ``NEW``,
``POISONED`` and ``ALIAS``, and otherwise the packet's own key with words 26 to 31 zero. The
entry address is ``DISPATCH`` of the packet's class. If the engine is quarantined in the
cycle that beat 0 is on the bus, the beat is withdrawn and sent again to another thread.

Beat 1 carries the flow's entry index in word 26 bits 29:8 when the status is ``HIT``,
``NEW`` or ``POISONED`` and the valid bit of the entry kept with the line is set, and zero
there otherwise. The entry is the one in ``fsc_dsp_entry`` of the lookup answer, or for a
waiter handed the line, the entry of the retire that handed it on. The dispatch stage
applies this rule when it reads the line, and nowhere else.

A packet is dispatched only while the running threads plus the entries of the 128-deep
retire queue, the partner commands that wait for the lock stage (and an age check that has
yet to push its release) are fewer than 126, so a retire never finds that queue full. The
queue is twice the thread count so that this room never holds a packet back while a thread
is free, which a 64-deep queue would do for two of the 64 threads.

Age checks
----------

``age_dsp_ready`` is a register. It is raised after a cycle in which no packet was offered
by the parser or held in the entry, no retire waited in the retire queue and no partner
command waited for the lock stage, so no path runs from the parser or the cache to
``kn_age``. A taken check is held until the lock stage is free of releases and partner
commands, and it enters ahead of a packet that the parser offered in the cycle of the take.
It also needs a free context, which it takes from the top of the pool while the parser's
offers come from the bottom. One check is handled at a time.

The check goes through the lock table as a probe. A probe that finds the lock held changes
nothing in the table and is answered ``KN_AGE_SKIPPED`` at once. Otherwise it takes the lock
like a packet and sends an age-check command (``dsp_fsc_op`` 2) with the check's hash and
key. The cache answers it on ``fsc_dsp_*`` as a lookup answer, which goes to the check and
not to the ready list. The outcome follows from that answer:

.. list-table::
   :header-rows: 1

   * - Answer
     - Outcome
     - Release
   * - ``HIT`` or ``POISONED`` with the check's key, ``now`` less the stamp greater than
       ``AGE_TIMEOUT`` of the line's class
     - ``KN_AGE_EXPIRED``
     - ``delete`` retire of the answered entry
   * - ``HIT`` or ``POISONED`` with the check's key, otherwise
     - ``KN_AGE_KEPT``
     - No cache command
   * - Any other status, or a line with another key
     - ``KN_AGE_GONE``
     - No cache command

The difference is taken modulo 2^32 and read as a signed number. A negative difference
means that the flow's stamp is newer than the check's own, because a packet of the flow
arrived after ``kn_age`` queued the check, so the flow is kept. A flow can therefore be
expired only while it has been idle for less than 2^31 stamps. A kept check writes nothing, so the flow's stamp and
class stay as its last packet left them. From its entry until its release is pushed, a check
counts as one more entry of the retire queue in the dispatch limit below, so its release
finds room in the queue and is pushed in the first cycle in which no packet retires. It is
then released as a packet's retire is, and a packet that arrived behind the check is handed
the lock in relookup mode and looks its flow up again. A SYN behind an expired flow
therefore inserts it anew. The outcome is sent when the release leaves
the lock stage, and the context returns to the pool then, or at the retire outcome when an
expiry passes the lock to a packet of the same flow.

Partner commands
----------------

A retire whose ``done`` bits 9:8 are ``pair`` (1) or ``unpair`` (2) makes a partner command,
unless the packet faulted, is being reissued or has no lock (``NO_FLOW``). A packet without
a result word has no partner key. Its command fails at once and is counted and logged with
bucket index zero.

The command keeps the retiring packet's context. Its own lock is released as usual, but that
release neither frees the context nor waits for the retire outcome. The partner key is built
in five pipelined cycles: the addresses and ports that the first result word's
``SRC_ADDR``, ``DST_ADDR``, ``SRC_PORT`` and ``DST_PORT`` rewrite (ports only for TCP and
UDP) replace the packet's own, the two 18-byte strings are ordered as the parser orders
them, and ``kn_fex_hash`` hashes the key with ``cfg_seed``. The command then waits in a
64-deep queue with the packet's reorder record. It enters the lock stage as an arrival once
its packet's own release has passed the lock stage, with priority over new packets and age
checks, and the held record is written in the next cycle. The release check is registered
from the head of the held records, which is ready before the key, so a command enters at the
earliest in the second cycle after its release leaves the lock stage. A command that is ready
to enter claims the waiter view's port for its write, so the entry's write of that array
waits in such a cycle even when the lock stage refuses the command. A partner arrival that
meets a held lock waits like a packet.

The partner lookup (``dsp_fsc_partner`` set, never auto-inserted) is answered into the line
array, and the context joins the ready list. At the head of the list the partner stage
takes it instead of the dispatcher, reads the answer, and pushes a retire that it builds
itself into the retire queue:

.. list-table::
   :header-rows: 1

   * - Command
     - Answer
     - Retire
     - Counted as failed
   * - ``pair``
     - ``NOT_FOUND``
     - ``insert`` of the partner line
     - When the insert outcome is ``NOT_FOUND`` (bucket full)
   * - ``pair``
     - ``HIT`` with the reply marker
     - ``write`` of the partner line
     - No
   * - ``pair``
     - ``POISONED``
     - ``relearn`` of the partner line
     - No
   * - ``pair``
     - ``HIT`` without the reply marker, ``LOOKUP_ERROR`` or ``ALIAS``
     - ``discard``
     - Yes
   * - ``unpair``
     - ``HIT`` or ``POISONED`` whose reply marker differs from the retiring flow's
     - ``delete``
     - No
   * - ``unpair``
     - Any other
     - ``discard``
     - No

The partner line holds the partner key, the hardware byte with valid, the reply marker and
the class from ``done`` bits 14:12, the packet's stamp and bank words 22 to 25 at retire as
its state words. A ``discard`` keeps the answered line with the packet's stamp. The
retiring flow's reply marker is bit 5 of the hardware byte of its dispatched line, and zero
for a flow dispatched without a line. The partner retire then releases the partner key's
lock by the rules of the handoff table, and frees the context. A failed pair is counted in
``cnt_event`` bit ``PAIR_FAILED`` and logged once.

The retire line of every packet keeps the reply marker of its dispatched line.

Retire and reissue
------------------

The retire bus is read without backpressure. The reorder record is written two cycles after
beat 1, with bank words 8 to 23 as the edit words and the header information saved at
dispatch, except that a packet with a partner command writes it once the command has entered
the lock stage (at least seven cycles after beat 1). A fault gives a record with no result word and reason 0x80 + fault code.

A packet is reissued when its thread retires with fault code 8 or was running on an engine
whose ``cl_dsp_failed`` bit rose. It keeps its context, its lock and its waiters, writes no
record, and goes to ``dsp_fex_rei_*``. On its return from the parser it skips the lock stage
and the lookup, and it is dispatched with the status and line of its first run and bank word
0 bit 28 set.

Latencies
---------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - Packet taken from the parser
     - Lookup command offered to the cache
     - 5
   * - Lookup answer
     - Beat 0 on the dispatch bus, with a free thread and an empty ready list
     - 4
   * - Beat 1 of the retire bus
     - Reorder record
     - 2
   * - Beat 1 of the retire bus
     - Retire command offered to the cache, with an idle lock stage
     - About 9
   * - Beat 1 of the retire bus
     - Head waiter on the ready list after a direct handoff
     - About 11

The dispatch bus carries one packet every three cycles.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``make test-dsp-smoke``
     - 3,000 packets over 12 flows that share 5 lock hashes, against models of the parser,
       the cache (random delays, answers out of order) and the cluster (random run times),
       with the bound checkers. Every dispatched packet is checked for its status, for its
       context and sequence number on beat 0, and for the state that the previous packet of
       its flow left, the lock for one packet in service at
       a time and for sequence order, and every packet for exactly one correct record. Drops,
       punts, ``NO_FLOW`` packets, faults, deletes, inserts and parity-error reissues are
       mixed in, and the test ends drained with every flow unpinned.
   * - ``make formal`` (proof ``lock``)
     - ``kn_dsp_lock`` at reduced size against a reference of every context's lock state, an
       unbounded proof (see below).

Formal proof of the lock table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make formal`` proves ``kn_dsp_lock`` with SymbiYosys at 2 entries, 4 contexts and 2-bit
hashes (``dv/formal/dsp``). The engine is smtbmc with yices in k-induction, and the
induction closes at k = 1, so the proof is unbounded. It takes about a minute. The harness
drives arrivals (probes included) only from idle contexts and releases only from the owner
of their hash, with any hash and any ``res_ready``. The payload input is tied to zero. The
proved properties are:

* exclusive ownership: at most one context owns or releases each hash, and the count of
  valid entries equals the count of owners;
* no context lost or duplicated: an allocation or a join answers an arriving context, a
  free or a pass answers a releasing one and carries its hash, an allocation finds no holder
  and no waiter of its hash, a join finds a holder, a free finds no waiter, and a pass names
  a waiting context of the same hash;
* arrival order: a pass never names a waiter while another waiter of the hash that arrived
  before it is still waiting (checked for a free pair of contexts held for the whole run);
* progress: every taken operation, a release included, waits at most two cycles in which
  ``res_ready`` is high and is answered in the next such cycle, so a released lock is handed
  on or freed in the third cycle with ``res_ready`` high after the release is taken.
  A bound of one fails.

To close the induction the harness also proves invariants that tie the table to the
reference: each pipeline stage holds the context that is arriving or releasing, the update
stage's corrected match is the set of valid entries of its hash, valid entries hold
distinct hashes, each entry's waiter chain runs from its owner through its waiters in
arrival order to its tail, and the free pick names a free entry other than the one freed in
the last cycle whenever there is one. The reference changes when a result is taken, so these
invariants count the result stage's allocation, join, free or pass as made in the table
already. An arrival that needs the freed entry is taken after the free and reaches the update
stage two cycles later, so an allocation never waits for the free pick, and the update stage
takes no free-entry check.

The proof leaves out the context pool (``kn_dsp_pool`` has no size parameters), the ready
list, the cache commands and the way ``kn_dsp`` routes results, as well as the peek outputs
and the payload. Nothing above 2 entries and 4 contexts is proved. In simulation the checker
``kn_dsp_lock_chk`` holds the same properties at full size for every context: the result
checks, ``a_one_owner``, ``a_pass_alone``, ``a_pass_oldest`` (arrival counters stand for the
watched pair), ``a_no_leak`` and ``a_answer_bound``.

The proof fails on each of seven copies with a planted fault: the correction of the
registered match for a free removed, the same for an allocation, the lock passed to the newest
waiter, the update stage held for a cycle while a free waits in the result stage, the free
pick held in that cycle, the free pick not skipping the entry that is allocated, and the
result stage keeping a stale waiter for some passes. k-induction leaves each undecided, which
fails the target, and a bounded run of the harness to depth 14 found a counterexample for
each, at steps 4 to 9. With the invariants left out, the bounded run found one at step 9 on a
join without a holder for the first, and at step 10 on the progress property for the fourth.

The bound checkers are ``kn_dsp_chk`` for the ports and queues, ``kn_dsp_lock_chk`` for
the lock table and ``kn_dsp_insert_chk`` for the decision slots (a slot is taken only when
one is free and never twice for a context, an outcome decides at most one waiting slot, and
a failed pair is released only while its log entry can be taken), all in
``dv/sva/kn_dsp_chk.sv``. ``kn_dsp_chk`` also checks that the free count equals the pool,
that the contexts picked a cycle ahead are still free when the offer or the age check takes
them, that the partner queues never overflow and that a held record follows its command's
entry. The dispatcher testbench ties the age check port off, so the pick of an age check's
context is exercised only by the flow-state and system tests. The flow-state testbench
(``make test-fs``) runs the dispatcher together with ``kn_fsc`` and ``kn_flk`` against a
reference of the flow table, including the age checks, the partner commands (``partner_*`` cases), the entry index
in bank word 26, the sequence number and partner flag of every cache command, the
``PAIR_FAILED`` events and log entries, and the free counts of a drained block. Three of its
cases check the decision slots and the retire queue room: ``partner_insert_not_held`` (a
late release behind a waiting insert hands its lock on before the insert is decided),
``insert_retire_order`` (two inserts into one bucket are decided in retire order) and
``dispatch_every_thread`` (80 long-running packets keep all 64 threads busy at once).

Limitations
-----------

* A packet behind a kept check looks its flow up again instead of taking the line from the
  check, because an age-check answer does not pin the line.
* At most four inserts wait for their decisions at a time, partner inserts included. Each
  waits for a bucket read in ``kn_flk``, so a burst of more than four pairs into flows that
  are not on chip holds the retire queue head until a slot is free
  (``partner_lock_table_full`` runs about 17,500 cycles for 300 packets, 240 of which pair
  new reply entries, against about 52,600 with one decision at a time).
* A partner lookup stamps an existing entry of the partner key with the retiring packet's
  stamp, also when the pair then fails on an original-direction entry.
* A reissued packet's new parse replaces its fields and key in the fields array. When the
  reissue read has an uncorrectable error, a packet that was dispatched without a line shows
  the new (zero) key in words 16 to 25.
