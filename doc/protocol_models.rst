Protocol models
===============

The flow lock, the state handoff and the three-way bypass are shared by ``kn_dsp``,
``kn_fsc`` and ``kn_flk``. Two Murphi models of that protocol are checked with rumur at the
smallest sizes at which requests collide. The message model (``dv/murphi/kn_protocol.m``)
treats the three units as processes that exchange messages. The pipeline model
(``dv/murphi/kn_pipeline.m``) steps the dispatch, retire and fill path one clock cycle at a
time, with every table that path reads and writes. A third run, ``kn_protocol_age``, is the
message model with age checks switched on and two packets instead of three, which
``run_models.sh`` derives from ``kn_protocol.m`` with ``sed``. Two more runs,
``kn_protocol_partner`` and ``kn_pipeline_partner``, switch on the partner commands of
translated flows in each model in the same way, and ``kn_protocol_poison`` adds poisoned
flows to the partner message model. ``kn_pipeline_slots`` and ``kn_pipeline_partner_slots``
let inserts at retire wait for their decisions in slots beside the retire queue. Both models follow the hazard rules of the
architecture specification (section "Flow state"), add no stall or bypass of their own, and
settle each question that the rules leave open as listed under "Decisions the specification
must record".

You run both models with ``make model``, which calls ``dv/murphi/run_models.sh`` with the
build folder ``build/model``. The target is not part of CI. It needs the Debian package
``rumur`` and a C compiler. The script copies each model and one variant per fix into the
build folder, generates and compiles every verifier (``cc -O2 -mcx16``, two at a time), runs
them one after another on four threads with state packing off, and ends with a line
``N passed, N failed``. A model with every fix passes when rumur finds no error. A variant
passes when rumur reports a violation. You can set ``KN_MODEL_THREADS`` and ``KN_MODEL_JOBS`` to change the thread count
and the number of parallel compiles, and ``KN_MODELS`` to a list of run names (for example
``kn_protocol_partner``) to check only those runs and their variants.

Each fix is a Boolean constant at the top of its model, for example ``FIX_DR1 : true;``. A
variant is made by ``sed`` on a copy in the build folder, so the shipped models always have
every fix on.

Message model
-------------

The dispatcher holds the lock table, the waiter lists, the ready list and the threads. A new
packet takes or joins its lock in one read-modify-write. The owner sends a lookup to the
cache. At retire, the dispatcher applies the disposition, sends any state write to the cache
and hands the lock to the head waiter or frees it. The cache searches its fetch queue and its
way, pins the owner's line, installs fills, evicts dirty victims and forwards misses, inserts
and deletes to flow lookup. Flow lookup reads the bucket and the entry through its read slots,
claims slots in the pending-insert table, and owns the write buffer. DRAM applies each write
and returns its B response in one step.

Two channels carry requests in order: dispatcher to cache and cache to flow lookup. Their
order matters, because a retire write, an unpin and the next packet's lookup must reach the
cache in the order the dispatcher sent them. Results travel back at once (a state or insert
result from the cache to the dispatcher, and a fill from flow lookup to the cache), because
each packet has at most one result outstanding and no order depends on them. A message that
the receiving state does not expect stops the check with an ``error`` statement.

.. list-table:: Message model sizes
   :header-rows: 1

   * - Item
     - Size
   * - Flows
     - 2 (A and B), sharing one cache set and one bucket, plus a third flow that only owns a
       bucket slot
   * - Packets
     - 3, each of either flow, each with or without TCP SYN
   * - Threads
     - 2, on two engines
   * - Lock table
     - 2 entries
   * - Cache
     - 1 set of 1 way, with dirty and pin bits
   * - Fetch queue
     - 1 entry
   * - Write buffer
     - 8 entries (never full, checked by an assertion)
   * - Bucket
     - 2 slots, each owning one entry line
   * - DRAM read slots
     - 2
   * - Channels
     - 6 messages each (never full, checked by an assertion)
   * - Errors
     - at most one per run: a watchdog kill, an engine parity error or a read SLVERR
   * - Age checks
     - only in ``kn_protocol_age``, which has 2 packets: at most one check per run, in place
       of the error
   * - Poison
     - only in ``kn_protocol_poison``, which has 2 packets and no errors: either flow may
       start poisoned

With ``AGE_CHECKS`` on, an age check of either flow may enter the lock stage whenever no
packet is offered, in place of the run's one error. A check whose flow's lock is held is
skipped. Otherwise it takes the lock, reads the flow's state with the lookup that a packet
sends, and either keeps the flow or, when the flow was found, deletes it as a ``delete``
retire would. The lock then passes on. After a delete the head waiter is given no entry (so
rule 1 below makes it look up and a SYN is inserted), and after a kept check, or a check that
found nothing, the head waiter does its own lookup. Whether a found flow has expired is a free
choice, because stamps and time are not modelled.

The initial state is chosen among 32 combinations: flows A and B can share the lock hash or
not, the third flow can hold the last slot or not, and each of A and B is absent, in DRAM, or
cached dirty over an older DRAM copy. Firmware chooses any disposition that the packet's
status allows (write, discard and delete after FOUND or INSERTED, insert and discard after
NOT_FOUND, and discard after TABLE_FULL or LOOKUP_ERROR).

Partner commands
~~~~~~~~~~~~~~~~

``kn_protocol_partner`` sets ``PARTNER``, so flow B is the reply key of flow A and the other
way round. One packet of each flow arrives, in either order, and no error is injected. Flow B
may start absent, in DRAM or cached dirty, and as either a stale reply entry or the original
entry of another connection. Every line and entry line carries the reply marker, and the
reference keeps each flow's marker beside its version.

Firmware may attach a ``pair`` to the ``done`` of a flow A packet and an ``unpair`` to the
``done`` of either flow, with any disposition that the packet's status allows. The retire
hands the packet's own lock on as usual. In the same step the context takes the partner key,
enters the lock stage on it and only then counts as recorded, after which the packet may
leave the block. The command waits behind the partner key's lock like a packet, looks up
without auto-insert, and then decides:

.. list-table:: Partner command outcomes in the model
   :header-rows: 1

   * - Command
     - Lookup
     - Update
   * - ``pair``
     - ``NOT_FOUND``
     - Insert of the pair line through the insert path at retire. A full bucket leaves no
       entry, and the head waiter looks up on its own.
   * - ``pair``
     - Found, reply marker set
     - Write of the pair line, with the marker set
   * - ``pair``
     - Found, no reply marker
     - None (the pair fails)
   * - ``unpair``
     - Found, marker differs from the retiring flow's
     - Delete
   * - either
     - Anything else
     - None

The command then hands the partner key's lock on and frees the context. The lock handoff
follows the same rules as a packet's retire, with the line that the command left.

Poisoned flows
~~~~~~~~~~~~~~

``kn_protocol_poison`` is ``kn_protocol_partner`` with ``POISON`` set and ``FAULTS``
cleared. Every line and entry line carries a poison bit, and the reference keeps each flow's
poison beside its version and marker. Either flow may start poisoned, in DRAM or in its
dirty cache line, and flow B may then be a stale reply entry or the original entry of
another connection. No poison arises during the run, and there are no kills, reissues or
read errors.

A lookup or a handoff that meets a line with its poison bit set answers ``POISONED`` with
that line. Firmware may retire a ``POISONED`` packet with ``relearn`` or ``discard``, with a
partner command as after any other status. A ``relearn`` writes the whole line
with the poison bit clear, as a ``write`` does otherwise, and hands the new line on. An
eviction writes the line to DRAM with its poison bit. The partner command decides as in
the table above, with these rows added:

.. list-table:: Partner command outcomes on a poisoned entry
   :header-rows: 1

   * - Command
     - Lookup
     - Update
   * - ``pair``
     - ``POISONED``, either marker
     - Relearn of the pair line, with the marker set and the poison bit clear
   * - ``unpair``
     - ``POISONED``, marker differs from the retiring flow's
     - Delete

With ``AGE_CHECKS`` also set, an age check treats a ``POISONED`` answer as found and
deletes only its own key's entry when it expires it. The run that ``make model`` makes
leaves age checks out (see "What the models leave out").

Pipeline model
--------------

One rule is one clock cycle. In each cycle the environment supplies at most one event: a
packet arrival, a thread's ``done`` with its disposition, a watchdog kill, an engine parity
error, a DRAM read return or a DRAM write completion. The stages then advance in this order.

1. The retire stage writes the line of a write or a decided insert into the fetch queue, the
   cache or a free way, or writes it through the write buffer when every way is pinned, and
   issues the release of the lock. An insert at the head of the retire queue is sent to the
   cache first and waits there for its decision (see "Insert decisions").
2. The state stage searches the retire bus, the fetch queue, the cache, the newest write-buffer
   entry of the line and DRAM, in that order, and pins the line it finds.
3. The fetch queue installs its head line in an unpinned way, evicting a dirty victim to the
   write buffer, or drops a fill that finds the set fully pinned.
4. The lock pipeline writes the operation in its second stage and reads the table for the
   operation entering its first stage. A release takes the first stage ahead of a new packet.
   The first stage sees the second stage's write through the bypass.
5. The ready list dispatches its head to the lowest free thread.

.. list-table:: Pipeline model sizes
   :header-rows: 1

   * - Item
     - Size
   * - Flows
     - 2, sharing one cache set, each with one DRAM entry line
   * - Packets
     - 3
   * - Threads
     - 2, on two engines
   * - Lock table
     - 3 entries in a two-stage read-modify-write pipeline
   * - Cache
     - 1 set of 1 way, with dirty and pin bits
   * - Fetch queue
     - 1 entry
   * - Write buffer
     - 3 entries, completing in issue order
   * - DRAM read slots
     - 2
   * - Errors
     - at most one per run: a watchdog kill or an engine parity error
   * - Bucket
     - 2 slots, shared by both flows or one bucket per flow
   * - Retire queue
     - 1 entry, the retire bus, with 2 decision slots in the ``_slots`` runs

The initial state has the same choices as in the message model. The third flow sends no
packets and only holds a slot of flow A's bucket, so in a shared bucket with the third flow
at most one of A and B starts with an entry.

Insert decisions
~~~~~~~~~~~~~~~~

An insert at retire (a packet's ``insert`` or a ``pair`` command's insert) is sent to the
cache from the head of the retire queue and decided later, in a cycle that the environment
chooses. The decision succeeds when the flow's bucket has a slot that no other flow holds.
Inserts that are in flight at the same time may be decided in either order, as in the
design, where bucket reads return out of order. The inserting packet keeps its lock until
the decision has entered the lock pipeline as its release. A successful insert then writes
its line through the normal retire write and hands the line on, and a failed one hands on
no entry. A delete frees its flow's slot when it leaves the retire stage. The model writes
an inserted line when the slot's release leaves the retire stage rather than when the cache
learns the decision. No other packet can read the flow's line in between, because the lock
is still held.

``DECISION_SLOTS`` sets where an insert waits. With 0 (``kn_pipeline`` and
``kn_pipeline_partner``) it waits at the head of the retire queue, and every retire behind it
waits too. With 2 (``kn_pipeline_slots`` and ``kn_pipeline_partner_slots``) it moves to a
free decision slot, so the next retire reaches the retire stage and may release its lock and
send its cache command before the insert is decided. That retire can be a write, a delete or
a write-through of the other flow in the same bucket, a kill, or a ``pair`` command's
release. A decided slot enters the lock pipeline ahead of the queue head, and when two slots
are decided in one cycle either may go first. An insert whose bucket already has an
undecided insert stays at the head until that one is decided (``FIX_BUCKET_HOLD``). The
design has four slots. The model has two, which is as many inserts as its two flows can have
in flight, so a full set of slots never holds the head in these runs.

``kn_pipeline_partner`` sets ``PARTNER``. A flow A packet's ``done`` may carry a ``pair``.
When its retire leaves the retire stage, the lock release takes the lock pipeline in that
cycle and the command waits in a partner queue. In a later cycle the command enters the lock
pipeline on flow B's hash after any release. Whether it or a new packet from the input queue
goes first in a cycle when both wait is an environment choice. The packet's reorder record is
written in the cycle that the command enters. After its state lookup the command waits for a
free retire bus and retires a ``write`` of the pair line when flow B was found and an
``insert`` of it otherwise, which then releases flow B's lock through the lock pipeline.

What the models check
---------------------

.. list-table::
   :header-rows: 1

   * - Property
     - How it is checked
   * - Ownership
     - Invariants: no two packets whose flows share a lock hash own a lock at once, every owner
       matches its lock entry, and a packet that looks up, waits on the ready list, runs or
       retires owns its lock.
   * - Data
     - Each flow has a reference state (exists, version). Every write, insert and delete
       updates it at retire (in the pipeline model an insert when it is decided), and an auto-insert updates it when the slot is claimed. When a
       packet becomes ready, its status and line must match the reference (key, existence and
       version). A SYN that is dispatched as NOT_FOUND is a violation.
   * - DRAM
     - Invariant: a valid slot always names the flow whose key its entry line holds. A slot
       claim in a bucket that the reference says is full is a violation.
   * - Bypass
     - Invariant: the cached copy of a line is never older than a write of it that is still in
       the write buffer.
   * - Order
     - At retire, every earlier packet of the same flow has retired, including across a
       reissue.
   * - Insert order
     - In the pipeline model, when an insert is decided, no insert into its bucket that left
       the retire queue earlier may still be undecided.
   * - Deadlock
     - The message model uses rumur's stuck check, and a rule that is enabled only when every
       packet has retired and every queue is empty. In the pipeline model the clock rule is
       always enabled, so rumur's stuttering check is used and a drained state toggles a bit.
       A hung packet then shows as a state whose every successor is itself.
   * - Leaks
     - Invariant: when every packet has retired and every queue is empty, no lock entry is
       valid, no line is pinned and no thread is busy.
   * - Partner lock
     - Every retire write, insert and delete sent to the cache, a partner command's included,
       must come from the owner of the lock of the key it updates. Invariant: no context owns
       two lock entries.
   * - Partner order
     - A packet notes at arrival every partner command on its key whose packet has been
       recorded. When it becomes ready, each of those commands must have ended, so that its
       state check sees the command's result.
   * - Reply marker
     - The marker of every dispatched line must match the reference. A ``pair`` may change only
       a reply entry, and an ``unpair`` may delete only an entry whose marker differs from the
       retiring flow's.
   * - One entry per key
     - Invariant: no two slots of the bucket hold one key, counting a live claim and the newest
       queued slot write as the slot's value.
   * - Poison
     - A packet or command is dispatched ``POISONED`` exactly when the reference has its flow
       poisoned, and never ``FOUND`` then. A flow B packet that arrives after a flow A packet
       whose ``done`` asked for a ``pair`` has left the block must not be dispatched
       ``POISONED``.
   * - Table at the end
     - In the pipeline model, invariant: when every packet has retired and every queue is
       empty, each flow's newest copy (its cache line, else its DRAM entry line) exists
       exactly when the reference says so and has the reference's version. In
       ``kn_protocol_poison``, invariant: when every packet has retired and every queue is
       empty, each flow's newest copy (its cache line, else the DRAM entry that its slot names)
       exists exactly when the reference says so, has the reference's poison bit, and, unless
       poisoned, the reference's version and marker.

Every rule either advances a packet, drains a queue or, in the pipeline model, is an idle
cycle, so the models have no cycles of states other than idle ones. The models have no rumur
``liveness`` property, because proving one on the message model takes far longer than the five
minutes allowed.

Results
-------

The runs below were measured with ``make model`` on an eight-core machine that was running
other builds at the same time, so their check times depend on the load.

.. list-table:: Message models
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Check time
     - Result
   * - ``kn_protocol``
     - 12,843,807
     - 46,856,267
     - 145 s
     - No error
   * - ``kn_protocol_age``
     - 2,516,659
     - 8,421,568
     - 81 s
     - No error
   * - ``kn_protocol_partner``
     - 1,167,370
     - 3,397,320
     - 107 s
     - No error
   * - ``kn_protocol_poison``
     - 2,024,046
     - 5,771,239
     - 64 s
     - No error

At a load average near 30 ``kn_protocol`` takes 664 s for the same states. With state packing
on (rumur's default) the message model takes 230 to 340 seconds, depending on the load, so
the script turns packing off. Its state vector is 774 bits. The partner and poison constants
are off in ``kn_protocol``. With the poison constants in the model, ``kn_protocol``,
``kn_protocol_age`` and ``kn_protocol_partner`` explore exactly the same states as above.

``kn_protocol_poison`` was measured with ``make model`` and ``KN_MODELS=kn_protocol_poison``
on two threads (``KN_MODEL_THREADS=2``). It reported 4 passed, 0 failed, and took 64 s at a
load average near 7 and 312 s at a load average between 20 and 25. Its three variants
stopped within 9 seconds and 81,000 states.

The whole target was run with ``KN_MODEL_THREADS=2`` and ``KN_MODEL_JOBS=1`` without
``kn_protocol_poison`` and with the pipeline model without insert decisions. It reported 36
passed, 0 failed after 134 minutes, of which generating and compiling the 36 verifiers took
120 minutes at a load average between 10 and 36. The checks ran at a load average near 10.

.. list-table:: Message models in the whole target on two threads
   :header-rows: 1

   * - Model
     - States
     - Check time
   * - ``kn_protocol``
     - 12,843,807
     - 547 s
   * - ``kn_protocol_age``
     - 2,516,659
     - 88 s
   * - ``kn_protocol_partner``
     - 1,167,370
     - 40 s

Every variant stopped within 64 seconds. ``kn_protocol_no_dr12`` needed the most states
(1,897,741), and the others fewer than 620,000. The first violation depends on the thread
count, so ``kn_protocol_no_delete_claim`` stopped at the invariant "one entry per key", not
at the violation given in the table below.

The four pipeline runs were measured with ``make model``, ``KN_MODEL_THREADS=2`` and
``KN_MODELS="kn_pipeline kn_pipeline_slots kn_pipeline_partner kn_pipeline_partner_slots"``,
at a load average that rose from 4 to 17 during the run. The target reported 14 passed,
0 failed after 16 minutes, of which generating and compiling the 14 verifiers took about
four.

.. list-table:: Pipeline runs with insert decisions, on two threads
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Check time
     - Result
   * - ``kn_pipeline``
     - 704,908
     - 3,362,922
     - 76 s
     - No error
   * - ``kn_pipeline_slots``
     - 737,258
     - 3,532,354
     - 169 s
     - No error
   * - ``kn_pipeline_partner``
     - 2,409,067
     - 13,373,954
     - 219 s
     - No error
   * - ``kn_pipeline_partner_slots``
     - 2,571,143
     - 14,405,876
     - 207 s
     - No error

The variants of ``kn_pipeline`` stopped within 59 seconds and 252,000 states, and
``kn_pipeline_partner_no_partner_early`` within 7 seconds and 182,000 states.
``kn_pipeline_slots_no_bucket_hold`` stopped after 160,200 states in 11 seconds and
``kn_pipeline_partner_slots_no_bucket_hold`` after 262,539 states in 12 seconds. The slot
runs pass more states than their head-of-queue runs by only about 5%, because with one
retire bus and two threads little else can happen while an insert is undecided.

To show that the slot runs reach the passes they are meant to check, copies of them were
run by hand, each with an ``error`` placed where one kind of retire leaves the retire stage
while an insert is undecided. A write and a delete of the other flow in the same bucket, a
kill, a handoff to a waiter, and (in the partner run) a ``pair`` command's release were all
reached within 386,000 states. A write-through of another flow while an insert is undecided
was not reached in 737,258 states. It needs the only way to be pinned by a third flow with
packets, which the model does not have (see "What the models leave out"). A decided
insert's own write-through was reached.

Because two slots never fill in these runs, ``kn_pipeline_slots`` was also run by hand with
``DECISION_SLOTS`` set to 1 on two threads. It explored 735,622 states in 58 seconds with no
error, and a copy with an ``error`` placed where an insert of the other bucket waits at the
head for the one slot reached it after 61,694 states. This run is not part of ``make model``.

Each variant stops at the first violation that rumur's breadth-first search meets, so the
counterexample is the shortest one and not always the case in the design review.

.. list-table:: Variants with one fix off
   :header-rows: 1

   * - Constant
     - Rule it switches off
     - Message model reports
     - Pipeline model reports
   * - ``FIX_DR1``
     - Lock lookups, joins, handoffs and frees are one read-modify-write with a bypass
     - Deadlock: a packet joins a lock entry freed between its read and its update
     - Two owners of one lock: two packets of a flow on consecutive cycles both allocate
   * - ``FIX_DR2``
     - Every write retire writes the cache, and a discard hands on the unchanged line
     - Stale state: a discard hands on state words used as scratch
     - Stale state, the same case
   * - ``FIX_DR3``
     - After a delete the waiter gets no entry
     - State of a deleted flow: the waiter gets the deleted line as found
     - State of a deleted flow, the same case
   * - ``FIX_DR4``
     - Search order puts the cache ahead of the write buffer
     - State of a deleted flow: a write buffer searched by key ahead of the cache returns the
       entry line of a deleted insert
     - Stale state: flow B's evicted line in the write buffer hides the newer line that B's
       ``write`` put back in the cache
   * - ``FIX_DR7``
     - Returning reads are patched, and writes to one line complete in order
     - State of a deleted flow: an unpatched bucket read misses the pending slot invalidate
     - Not modelled
   * - ``FIX_DR9``
     - A reissued packet keeps its lock
     - Order: the waiter runs and retires ahead of the reissued packet
     - Order, the same case
   * - ``FIX_DR12``
     - A fully pinned set drops the fill, and retire writes through the write buffer
     - Deadlock: an insert's retire write waits for a way while the pin holder's release is
       queued behind it
     - Deadlock: the retire stage waits for a way while the pin holder waits for the retire
       stage
   * - ``FIX_CLAIM_VISIBLE``
     - A lookup counts a claimed slot as valid until its slot write is queued
     - Existing flow as NOT_FOUND after its auto-insert
     - Not modelled
   * - ``FIX_DELETE_HOLD``
     - An insert skips a slot whose invalidate has not completed
     - DRAM pairs a valid slot of the deleted flow with the new flow's entry line
     - Not modelled
   * - ``FIX_DELETE_CLAIM``
     - A delete cancels the slot write of an insert whose entry line has not landed
     - State of a deleted flow: the claimed slot still leads to the entry line
     - Not modelled
   * - ``FIX_RELOOKUP``
     - After a retire that leaves no entry, the head waiter does its own lookup
     - A SYN behind a delete is dispatched as NOT_FOUND and never inserted
     - Not modelled
   * - ``FIX_KEY_COMPARE``
     - At handoff a waiter of another key does its own lookup
     - Another flow's state: a waiter of flow B receives flow A's line
     - Another flow's state, the same case
   * - ``FIX_AGE_LOCK`` (``kn_protocol_age``)
     - An age check takes its flow's lock, or is skipped when the lock is held
     - State read without the lock: the check reads the flow's state with no lock held
     - Not modelled
   * - ``FIX_AGE_HANDOFF`` (``kn_protocol_age``)
     - After an age-check delete the head waiter is given no entry
     - State of a deleted flow: a packet that waited behind the check gets the deleted line as
       found
     - Not modelled
   * - ``FIX_RELOOKUP`` (``kn_protocol_age``)
     - As above
     - A SYN behind an age-check delete is dispatched as NOT_FOUND and never inserted
     - Not modelled

The partner runs switch off the fixes below. Every variant of ``kn_protocol_partner`` stopped
within 2 seconds and 20,000 states, and ``kn_pipeline_partner_no_partner_early`` within 2 seconds
and 64,000 states.

.. list-table:: Partner-command variants
   :header-rows: 1

   * - Constant
     - Rule it switches off
     - ``kn_protocol_partner`` reports
     - ``kn_pipeline_partner`` reports
   * - ``FIX_PARTNER_LOCK``
     - The command looks up and updates under the partner key's lock
     - State read without the lock: the command's lookup holds no lock
     - Not modelled
   * - ``FIX_PARTNER_EARLY``
     - The command enters the lock stage before its packet's reorder record is written
     - Missed partner command: a reply that arrived after its packet was recorded took flow B's
       lock ahead of the command
     - Missed partner command: a new reply packet went into the lock pipeline ahead of the
       waiting command
   * - ``FIX_PARTNER_CONTEXT``
     - The packet's context becomes the command's and stays allocated until the command ends
     - Another flow's state: a new packet wrote its key into the freed context, and the
       command's lookup was answered for that key
     - Not modelled
   * - ``FIX_ONE_LOCK``
     - The packet's own lock is handed on before the command takes the partner key's lock
     - Two locks: one context owns its packet's lock and the partner key's lock at once
     - Not modelled
   * - ``FIX_MARKER_CHECK``
     - A ``pair`` changes only a reply entry, and an ``unpair`` deletes only an entry whose
       marker differs from its own flow's
     - A ``pair`` replaced an original-direction entry, or an ``unpair`` deleted an entry of its
       own direction (the first one found depends on the thread count)
     - Not modelled
   * - ``FIX_MARKER_KEEP``
     - The retire line keeps the dispatched line's reply marker
     - Reply marker changed: flow B's packet retires ``write`` with an unmarked line, and the
       ``pair`` queued behind it is handed that line
     - Not modelled
   * - ``FIX_KEY_COMPARE``
     - As above
     - Another flow's state, as in the message model
     - Not modelled
   * - ``FIX_RELOOKUP``
     - As above
     - A SYN dispatched as ``NOT_FOUND``, as in the message model
     - Not modelled

``kn_protocol_poison`` switches off the fixes below, one per variant. Each counterexample is
the shortest one and is given as a case in "Directed tests".

.. list-table:: Poison variants
   :header-rows: 1

   * - Constant
     - Rule it switches off
     - ``kn_protocol_poison`` reports
   * - ``FIX_POISON_PAIR``
     - A ``pair`` whose lookup answers ``POISONED`` relearns the entry, whatever its marker
     - Flow dispatched as ``POISONED`` after it was relearned: the ``pair`` read the marker of
       the lost line, found it clear and failed
   * - ``FIX_RELEARN_PAIR``
     - A ``relearn`` may carry a ``pair``
     - Reply entry still poisoned after a ``pair`` onto it had left: the ``relearn`` of the
       poisoned original made no command
   * - ``FIX_POISON_KEEP``
     - An evicted line is written to DRAM with its poison bit
     - Lost line of a poisoned flow received as found: the eviction dropped the poison bit, and
       the next lookup was served from the write buffer

The slot runs switch off ``FIX_BUCKET_HOLD``, which holds an insert at the head of the
retire queue while an earlier insert into its bucket is undecided. Without it both report
"inserts of one bucket decided out of retire order". The shortest counterexample takes nine
cycles. Flows A and B share a bucket and are both absent. P0 (A) and P1 (B) miss and are
dispatched NOT_FOUND. P0 retires ``insert`` and moves to a decision slot, P1 runs on the
thread that P0 left and retires ``insert``, and P1's insert moves to the second slot while
P0's is undecided. P1's insert is then decided first. The trace that rumur prints has both
slots of the bucket free, so both inserts succeed and only their slots differ. Run with the
third flow holding one slot, the same nine cycles give B the last slot and leave A's insert
to fail. That is the case under "Directed tests".

With ``FIX_DR2`` off and the scratch case removed, the pipeline model also finds the lost
write of the design review. P1 hands its written line only to the waiter P2, P2's engine
fails, and the reissued P2 reads the older line from the cache.

Decisions the specification must record
---------------------------------------

The architecture specification leaves the following open. The models implement each choice
as stated here, and the specification must record them.

1. After a retire that leaves no entry (a delete, a failed insert, an age-check delete, or a
   discard or kill of a packet that had no entry), the head waiter does its own lookup while
   holding the lock, and that lookup auto-inserts a SYN. The specification's rule that such
   a waiter is dispatched as NOT_FOUND is replaced, because a SYN behind a delete would
   otherwise never be inserted.
2. At every handoff the head waiter's full key is compared with the retiring packet's key.
   If they differ, the waiter does its own lookup and the retiring flow's line is unpinned.
   Two flows with equal lock-hash bits otherwise pass state to each other.
3. A returning read is patched with every write to its line that was in the write buffer at
   any time while the read was outstanding, oldest first, and that write stays in the write
   buffer until all such reads have returned. Writes queued after the read was issued are
   included, because a slot claimed after a bucket read was issued can otherwise complete,
   leave the pending-insert table and be claimed again from the stale bucket.
4. An insert claims the lowest slot that the patched bucket shows free, that is not in the
   pending-insert table, and whose invalidate is not still waiting for its B response. The
   new entry line could otherwise reach DRAM while the slot still names the deleted flow.
5. A lookup counts every slot in the pending-insert table whose slot write is not yet queued
   as valid with its signature. Otherwise a flow whose auto-inserted line is evicted clean
   before its entry write completes is reported as NOT_FOUND.
6. A delete of a slot whose insert has not yet written its entry line marks the claim, and
   the claim then ends without its slot write. The delete's invalidate could otherwise be
   overtaken by the insert's slot write and bring the deleted flow back.
7. The write buffer is searched only for the entry line that the bucket read points to,
   after the fetch queue and the cache have missed. A search by key ahead of the cache
   returns lines of deleted flows.
8. A NOT_FOUND or TABLE_FULL lookup puts nothing in the fetch queue. An auto-insert
   dispatches the packet as INSERTED with the new line, which is installed clean because its
   entry write is already queued.
9. An insert at retire reads the bucket again in ``kn_flk``. The retire stage does not wait
   for it. The context keeps the lock, and the handoff happens when the insert result
   returns. A successful insert then writes its line through the normal retire write.
10. A retire write of a line that is neither in the fetch queue nor in the cache installs it
    pinned in an unpinned way, evicting the victim, or writes it through the write buffer
    when every way is pinned. A fill dropped from a fully pinned set writes its data to the
    write buffer if a retire wrote into it while it was queued.
11. A line is pinned when its owner's lookup finds it or its fill is queued. It is unpinned
    when the lock is freed or passes to a waiter of another key. The unpin request travels
    to ``kn_fsc`` in order with retire writes and lookups.
12. A delete invalidates the cache line and any fetch-queue entry of the flow without
    writing them back, and queues the slot invalidate.
13. A packet dispatched with LOOKUP_ERROR can only retire as discard, and its head waiter
    does its own lookup. The models let firmware choose only the dispositions listed under
    "Message model". The specification must state what the hardware does with any other.
14. A reissued packet keeps its lock, enters ahead of new packets and looks its state up
    again. A kill frees the thread at once and hands the lock on through the retire stage.
15. Victims are chosen among invalid ways first, then unpinned ways.
16. An age check takes its flow's lock only when the lock is free and is skipped otherwise,
    so it never waits behind a packet and spends only spare lock-stage cycles. A packet that
    meets the check's lock waits behind it. A check reads the newest copy as a lookup does,
    and an expired flow is deleted through the delete retire path before the lock passes on.

17. A partner command enters the lock stage only after the retiring packet's own lock has
    been freed or handed on, so a context never holds two locks, and a command whose partner
    key shares the retiring flow's lock identity queues behind that lock's waiters.
18. A partner command has as its context the retiring packet's context, so the lock table
    can never be full when a command asks for an entry. Every valid entry has an owner
    context, a waiting command's context owns none, and the pool and the table both have 256
    entries. The partner run has as many lock entries as packet contexts, so its "lock table
    full" assertion checks this at that size.
19. A packet's reorder record waits until its command has entered the lock stage. A new
    packet may go into the lock stage ahead of a waiting command, and the record then waits
    longer. It must never be written first, because a reply that arrives after the packet has
    left would then take the partner key's lock ahead of the command.
20. A partner lookup never auto-inserts. A ``pair`` that finds ``NOT_FOUND`` inserts through
    the insert path of a retire, and when the bucket is full its head waiter looks up on its
    own, as after a failed insert.
21. An ``unpair`` takes the retiring flow's marker from the line its packet was dispatched
    with. A packet dispatched without an entry counts as original-direction. An ``unpair``
    whose partner key is ``NOT_FOUND`` changes nothing.
22. A partner command whose lookup ends with ``LOOKUP_ERROR`` fails, and its head waiter looks
    up on its own. The model has this path, but the partner run injects no errors.
23. A ``relearn`` that carries a ``pair`` is a partner command like any other. Its own lock
    passes on with the relearned line, and its reorder record waits until the command has
    entered the lock stage.
24. An ``unpair`` whose partner lookup answers ``POISONED`` deletes the entry when the marker
    of the poisoned line differs from the retiring flow's, as for a found entry, and a
    ``relearn`` of a ``POISONED`` line keeps the marker that the line was dispatched with. The
    specification states both, and that the marker may be wrong when the error hit the
    hardware byte. The model keeps the marker of a poisoned line intact, so it does not check
    a wrong marker.

The pipeline model also found that, with the lock release passing through the lock pipeline
before the next owner's state lookup, a state lookup never meets a retire of its own flow on
the retire bus in the same cycle. The model stops with an error if it does. The retire bus is
still searched first, because a different retire timing in the RTL would need it.

The slot runs settle one more question. Inserts into one bucket are decided in retire order
only because the dispatcher holds a second insert of the bucket at the head of the retire
queue while one is undecided. The order in which the cache and flow lookup decide inserts
that are in flight together is free, and the table stays consistent either way (the message
model sends every insert at once and finds no lost or duplicated entry). Without the hold,
the later insert can take the last free slot and the earlier one fail. A delete of another
flow that retires after an undecided insert of its bucket may free its slot before that
insert is decided, so the insert can succeed where retire order would have failed it. The
slot runs allow this, because only inserts into one bucket are ordered.

What the models leave out
-------------------------

* Poison outside ``kn_protocol_poison``, and in that run poison that arises during the run
  (a flow is poisoned only in the initial state), a ``write`` or ``delete`` of a
  ``POISONED`` packet, and a poisoned line whose reply marker is unreadable. ECC errors and
  scrub rewrites (hazard rule 7) are not modelled.
* The ALIAS status. Flows have distinct cache tags and bucket signatures.
* Meters, the reorder buffer and the retire read.
* Age checks in the three-packet message model and in the pipeline model. Checking them with
  three packets took longer than the five minutes allowed, so ``kn_protocol_age`` runs them
  with two packets, one check per run and no other error. Its check's read pins the line as a
  packet's lookup does, while the design's age-check command reads without a pin, and expiry
  is chosen freely instead of from stamps.
* DRAM write errors. Reads sample DRAM when they are issued, and the patch covers any write
  that lands later.
* A full write buffer, a full lock table and full channels in the message model. Assertions
  show that none of them fills at these sizes.
* A second way. With two flows a second way removes every eviction, and a third flow with
  packets would multiply a state count that already takes about four minutes to check.
* In the pipeline model, slot claims, slot writes, SYN auto-insert and read errors, which the
  message model covers. A bucket is a count of the slots its flows hold, and a delete frees
  its slot when it leaves the retire stage instead of when its slot write completes. A miss
  is one DRAM read of the flow's entry line, and at most one environment event happens per
  cycle.
* Decision slots and the insert order in the message model. It has no retire queue, so each
  retire is one step and an insert's lock waits only for its own result. It therefore
  already lets other retires pass an undecided insert and sends a second insert into a
  bucket at once, as the ``_slots`` runs do with the hold off, and it has no insert order
  property.
* A write-through of another flow's retire while an insert is undecided. With two flows and
  one way, the only flow other than the retiring one that can pin the way is the one whose
  insert is undecided, and that flow has no line on chip.
* A retire queue deeper than the retire bus. A ``done`` waits while the bus is busy, which the
  design avoids by keeping room in its queue, so the model has fewer retires in flight than
  the design can have.
* More than one error per run.
* In the partner runs, errors, kills, reissues and age checks, two packets of one flow in
  the message model, the counting and logging of a failed ``pair``, and a packet that emits
  no result word. Poison, and with it a ``relearn`` that carries a ``pair`` (design review
  row T-9), is only in ``kn_protocol_poison``. A fourth flow of the partner key's bucket is
  not modelled either, so a full bucket is only the third flow's slot beside flow A's. With
  each packet free to be of either flow and one error per run, the partner message model
  passes 6,800,000 states in nine minutes with its search still growing, so it is cut to this
  size. With age checks and one error per run in the cut model (and channels of 10 messages,
  which they need), it passes 8,800,000 states in six and a half minutes on two threads with
  its queue still growing, so the partner run leaves age checks out as well.
  ``kn_protocol_poison`` with age checks (one check per run, channels of 10 messages) has
  11,170,000 states explored and 560,000 still queued after 31 minutes on two threads at a
  load average near 35. That is far past the five minutes allowed even on an idle machine, so
  it leaves them out too. Neither the aging class of a reply entry nor an
  age check racing a partner command is therefore checked by a model.

Directed tests
--------------

Each counterexample becomes a directed test. Flows A and B share a cache set and a bucket,
and P0, P1 and P2 arrive in that order. Every expected outcome is the one with the fix in
place.

.. list-table::
   :header-rows: 1

   * - Unit
     - Case
     - Initial state
     - Events
     - Expected outcome
   * - ``kn_dsp``
     - DR-1 lookup against a free in flight
     - A cached dirty (v1), lock table empty
     - P0 (A) takes the lock and retires ``write`` v2 while P1 (A) is between its lock-table
       read and its update
     - P1 takes a new lock and reads v2, and never waits on the freed entry
   * - ``kn_dsp``
     - DR-1 back-to-back lookups
     - A absent, lock table empty
     - P0 (A) and P1 (A) reach the lock stage on consecutive cycles
     - P0 owns the lock, P1 joins it as a waiter
   * - ``kn_dsp``
     - DR-2 lost write
     - A cached dirty (v1)
     - P0 (A) retires ``write`` v2 with P1 (A) waiting, P1's engine has a parity error
     - The reissued P1 reads v2
   * - ``kn_dsp``
     - DR-2 scratch discard
     - A in DRAM (v0)
     - P0 (A) changes its state words and retires ``discard`` with P1 (A) waiting
     - P1 receives v0
   * - ``kn_dsp``
     - DR-3 delete with a waiter
     - B cached dirty (v1)
     - P0 (B) retires ``delete`` with P1 (B, no SYN) waiting
     - P1 looks up again and is dispatched NOT_FOUND
   * - ``kn_dsp``
     - SYN behind a delete
     - A cached dirty, the third flow in slot 1
     - P0 (A) retires ``delete`` with P1 (A, SYN) waiting
     - P1 is auto-inserted in slot 0 and dispatched INSERTED
   * - ``kn_dsp``
     - Lock-hash alias
     - A and B share the lock hash, A cached dirty (v1)
     - P0 (A) retires ``write`` v2 with P1 (B) waiting
     - P1 does its own lookup and gets B's state (NOT_FOUND here), never A's line
   * - ``kn_dsp``
     - DR-9 reissue
     - B cached dirty
     - P0 (B) runs with P1 (B) waiting, P0's engine has a parity error
     - P0 keeps the lock and retires before P1, and P1 sees P0's result
   * - ``kn_fsc``
     - DR-4 search order
     - A cached dirty (v1)
     - P0 (A) retires ``delete`` with P1 (A) waiting, P1 retires ``insert`` (v2) into the
       cache, P2 (A) looks up while the delete's write is still in the write buffer
     - P2 hits the cache and reads v2
   * - ``kn_fsc``
     - DR-4 write buffer by key
     - B in DRAM, A absent
     - P0 (A, SYN) is auto-inserted and retires ``delete`` with P1 (A) waiting, while the
       insert's entry write is still in the write buffer
     - P1 is dispatched NOT_FOUND
   * - ``kn_fsc``
     - DR-12 fully pinned set
     - A cached dirty, B absent
     - P0 (A) runs, P2 (B) misses and retires ``insert`` before P0 retires
     - B's line is written through the write buffer, P0 retires, nothing hangs
   * - ``kn_flk``
     - DR-7 unpatched bucket read
     - A cached dirty
     - P0 (A) retires ``delete`` with P1 (A) waiting, P1's bucket read is issued before the
       invalidate completes and returns after it
     - P1 is dispatched NOT_FOUND
   * - ``kn_flk``
     - Claimed slot visible to lookups
     - A cached dirty, B absent
     - P0 (B, SYN) is auto-inserted and killed with P2 (B) waiting, P1 (A) hits and pins A's
       line, so B's fill is dropped from the fully pinned set, and P2 looks up before B's
       entry write completes
     - P2 finds B in the claimed slot and reads its line from the write buffer
   * - ``kn_flk``
     - Insert into a slot being deleted
     - A in slot 0 cached dirty, the third flow in slot 1
     - P0 (A) retires ``delete``, P1 (B, SYN) reads the bucket before the invalidate completes
     - P1 gets TABLE_FULL if its read returns before the invalidate completes, and slot 0
       otherwise. DRAM never holds slot 0 valid for A with B's entry line.
   * - ``kn_flk``
     - Delete during an insert
     - A and B share the lock hash, B cached dirty, A absent
     - P0 (A, SYN) is auto-inserted and retires ``delete`` before its entry write completes,
       P1 (A) waits
     - P1 is dispatched NOT_FOUND, and slot 1 stays invalid in DRAM
   * - ``kn_dsp``
     - Partner command ahead of a later reply (T-10)
     - A in DRAM, B absent
     - P0 (A) retires ``discard`` with a ``pair``, and P1 (B) arrives once P0's reorder record
       is written
     - P1 queues behind the ``pair`` and is dispatched with the pair line
   * - ``kn_dsp``
     - Command context (T-6)
     - A in DRAM, B absent
     - P0 (A) retires with a ``pair`` while a new packet waits for a context
     - The new packet gets a context only after the ``pair`` ends, and the ``pair`` inserts
       under B's key
   * - ``kn_dsp``
     - One lock per context (T-5)
     - A and B share the lock hash, A in DRAM
     - P0 (A) retires with a ``pair``
     - P0's lock is freed before the ``pair`` takes B's lock, and nothing hangs
   * - ``kn_dsp``, ``kn_fsc``
     - Reply marker at a write retire (T-8)
     - B a stale reply entry cached dirty
     - P1 (B) retires ``write`` while P0 (A) retires with a ``pair`` that waits for B's lock
     - The ``pair`` is handed B's line with the marker set and writes the pair line over it
   * - ``kn_dsp``
     - ``pair`` onto an original-direction entry (T-7)
     - B an original-direction entry in DRAM
     - P0 (A) retires with a ``pair``
     - B's entry is unchanged and the ``pair`` is counted as failed
   * - ``kn_dsp``
     - ``pair`` onto a poisoned entry
     - A absent, B an original-direction entry cached dirty and poisoned
     - P0 (A, no SYN) is dispatched NOT_FOUND and retires ``discard`` with a ``pair``, and
       P1 (B) arrives once P0's reorder record is written
     - The ``pair`` relearns B, and P1 is dispatched ``HIT`` with the pair line, the reply
       marker set and the poison bit clear. The ``pair`` is not counted as failed.
   * - ``kn_dsp``
     - ``relearn`` with a ``pair`` (T-9)
     - A poisoned in DRAM, B an original-direction entry cached dirty and poisoned
     - P0 (A) is dispatched ``POISONED`` and retires ``relearn`` with a ``pair``, and P1 (B)
       arrives once P0's reorder record is written
     - P1 queues behind the ``pair`` and is dispatched ``HIT`` with the pair line, the reply
       marker set and the poison bit clear
   * - ``kn_fsc``
     - Poison kept through an eviction
     - A absent, B cached dirty and poisoned
     - P0 (A, SYN) is auto-inserted, and its line evicts B's to the write buffer. P1 (B)
       misses, and its entry read is served from the write buffer.
     - P1 is dispatched ``POISONED``
   * - ``kn_dsp``
     - Inserts of one bucket in retire order
     - A and B absent, the third flow in one of the two slots of their shared bucket
     - P0 (A) and P1 (B) are dispatched NOT_FOUND and retire ``insert`` one after the other,
       and the bucket read of P1's insert would return first
     - P1's insert waits at the head of the retire queue until P0's is decided. A takes the
       last slot and B's insert fails. The flow-state case ``insert_retire_order`` is this
       case with eight slots, seven of them preloaded, and DRAM latency jitter to reorder the
       bucket reads.
