Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported the faults
they could show. A second reading of the plan added the cases R-1 to R-6, the protocol
models found M-1 to M-3, and the review of the translated-flow rules added T-1 to T-10, and
the insert decisions of the dispatcher T-11. D-1 to D-3 are faults of the flow table that
were found after its RTL was written. Each row gives the failing case, its severity, the fix
that the architecture and this specification carry, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - P2 of flow F reads F's lock as held, P1 retires with no waiters and frees the lock, then P2 links onto the freed entry, which may belong to another flow by then. P2 is never dispatched and the reorder buffer stops.
     - Serious
     - Lookups, joins, handoffs and frees are read-modify-writes in one pipeline stage that owns the lock table, with a bypass from updates in flight.
     - ``make model`` (variants ``kn_protocol_no_dr1``, ``kn_pipeline_no_dr1`` fail). ``make test-fs`` case ``dr1_adjacent_retire``, the lock-table checker in ``test-dsp-smoke``, and ``make formal`` (proof ``lock``, unbounded).
   * - DR-2
     - P1 retires ``write`` straight to waiter P2 and the cache keeps the old line. P2 retires ``discard`` or is killed, and P3 reads the old line.
     - Serious
     - Every write, insert or relearn retire writes the whole line to the cache or fetch queue and hands the waiter the same line. A discard hands the unchanged line.
     - ``make model`` (variants ``kn_protocol_no_dr2``, ``kn_pipeline_no_dr2`` fail). ``make test-fs`` cases ``dr2_write_discard_read`` and ``dr9_reissue``. ``make test-sys`` case ``rec_watchdog_dirty`` (the waiter of a killed packet sees the count from before it).
   * - DR-3
     - P1 retires ``delete`` while P2 waits. P2 is handed P1's state as if found, writes it back and reinstalls a dead entry whose eviction later overwrites another flow's entry.
     - Serious
     - After a delete, or any retire that leaves no entry, the head waiter performs its own lookup (see R-4).
     - ``make model`` (variants ``kn_protocol_no_dr3``, ``kn_pipeline_no_dr3`` fail). ``make test-fs`` case ``dr3_delete_waiters``.
   * - DR-4
     - A dirty line S0 is evicted, reinstalled from the write buffer, updated to S1 and freed. The next packet reads S0 from the write buffer because it was searched before the cache.
     - Serious
     - The search order is the retire bus, the fetch queue, the cache, the newest write-buffer entry, then DRAM.
     - ``make model`` (variants ``kn_protocol_no_dr4``, ``kn_pipeline_no_dr4`` fail). ``make test-fs`` cases ``dr4_evicted_reinstall``, ``dr4_search_order`` and ``dr4_buffer_by_key``.
   * - DR-5
     - A thread executes ``done`` while the retire bus is busy, and the dispatcher loads the next packet into its bank before the retire read.
     - Serious
     - A thread is free, running or waiting for its retire read, and only the retire read frees it.
     - ``make test-eng`` (retire port held busy)
   * - DR-6
     - Meter refill was timed at the meter unit, so colors depended on processing delays and could not be checked exactly.
     - Serious
     - Every meter request carries the ingress timestamp. An older timestamp adds no tokens.
     - ``make test-mtr`` (old and equal timestamps, exact token counts)
   * - DR-7
     - Flow A's insert writes a slot. Flow B's bucket read, issued before that write completed, returns the old bucket after the write left the pending table, and B claims the same slot.
     - Serious
     - A returning read is patched with every write to its line that had not completed when the read was issued. Writes to one line are issued in order with one AXI ID.
     - ``make model`` (variant ``kn_protocol_no_dr7`` fails). ``make test-fs`` cases ``dr7_bucket_inserts`` and ``dr7_delete_read``.
   * - DR-8
     - A corrected row's queued rewrite of v0 lands after a newer write of v1.
     - Serious
     - Every write to a row cancels its queued rewrite. Meter rewrites go through the meter pipeline.
     - Packet buffer: ``make test-fe`` case ``ecc_rewrite_race``. Cache: ``make test-fsc-smoke`` (rewrite of corrected rows, a write after a corrected read). Meter: every operation writes its row back through the pipeline, ``make test-mtr`` (ECC cases).
   * - DR-9
     - A lock owner is reissued after an engine failure, and its waiter runs first on the stale state.
     - Serious
     - A reissued packet keeps its lock and its waiters stay queued behind it.
     - ``make model`` (variants ``kn_protocol_no_dr9``, ``kn_pipeline_no_dr9`` fail). ``make test-fs`` case ``dr9_reissue``. ``make test-sys`` cases ``rec_parity_reissue`` (the reissued packets keep their order, state and first meter colors) and ``rec_full_pool_reissue``. The meter journal of a reissue: ``make test-sys`` cases ``int_journal_reuse`` (a reissued packet whose failed runs made no meter call, in a reused context with the sequence number of an earlier packet that did) and ``int_meter_six_calls`` (calls past the fourth refused on first runs and on reissues), with exact token counts.
   * - DR-10
     - One flow fills every context with waiters, the parser stalls holding new frames, and a reissue cannot re-enter the parser.
     - Serious
     - A packet takes its context when it enters the parser and keeps it until retire. Reissues bring their own context and enter ahead of new frames.
     - ``make test-fs`` case ``dr9_reissue`` (reissues with their own contexts) and ``make test-fe`` cases ``reissue`` and ``context_wait``. The full-pool case of one flow: ``make test-sys`` case ``rec_full_pool_reissue``.
   * - DR-11
     - A dirty line's write-back returns SLVERR and leaves the write buffer, and the next miss reads an older entry as valid.
     - Serious
     - A failed write stays in the write buffer marked poisoned until the response of the slot's poison flag write, and a flag write that fails is written again until it succeeds (see D-3).
     - ``make test-sys`` cases ``rec_dram_write_error`` (the flow reads ``POISONED`` after the failed write-back until a SYN relearns it, and the block drains), ``int_relearn_64`` (64 failed write-backs, each flow ``HIT`` after its relearn on chip and again from DRAM) and ``int_write_errors_100`` (100 failed write-backs and 50 failed poison flag writes among hits at line rate, then hits at full rate, ``STATUS.DRAINED`` and every free count at its reset value). ``make test-fs`` cases ``write_error_poison`` (also with the flag write failing twice) and ``write_errors_free_entries``.
   * - DR-12
     - Eight locked flows pin a set, and a not-found flow's insert waits for a free way while the pin holders wait behind it.
     - Serious
     - A fill that finds its set fully pinned is not installed, and its retire writes through the write buffer. Retire never waits for a free way.
     - ``make model`` (variants ``kn_protocol_no_dr12``, ``kn_pipeline_no_dr12`` fail). ``make test-fs`` case ``dr12_pinned_set``. ``make test-sys`` case ``rec_pinned_set`` (eight lock holders of a set hung until the watchdog while a new flow of the set is inserted).
   * - DR-13
     - Reset ends mid-traffic and frames run on default table bases and random imem. Table initialization under traffic let a lock holder reinstall a cleared line.
     - Serious
     - Receive is disabled and engines are quarantined when reset ends. Table initialization is refused unless receive is off and the block has drained. imem writes to an engine in service return SLVERR.
     - ``make test-csr-smoke`` (reset values, refused table initialization, SLVERR on imem writes in service). System test: ``make test-sys`` case ``reset_mid_traffic``, and ``rec_parity_reissue`` for the imem reload of a failed engine through its own window.
   * - DR-14
     - A flow whose packets retire ``discard`` never refreshed its last-seen time, and aging deleted it mid-connection.
     - Serious
     - A last-seen stamp and the aging class are kept beside each tag and updated at every lookup and retire.
     - ``make test-fs`` (stamp and class checked on every dispatch, ``fault_retire``, ``r5_lock_twins``). ``make test-sys`` cases ``age_expire`` (flows that keep sending are never aged, idle flows of every class go after their class's timeout), ``age_tcp_states`` (the firewall's half-open connections age by class 1 and its established ones by class 2) and ``age_discard_evicted``.
   * - DR-15
     - Recovery from an uncorrectable state error had no disposition to write fresh state.
     - Minor
     - ``relearn`` is a disposition.
     - ``make test-sys`` case ``rec_data_uncorrectable`` (a SYN relearns a poisoned flow, and its later packets count on from the relearned state). ``rec_dram_write_error`` and ``rec_tag_uncorrectable`` relearn after a write error and after a tag error, and ``int_relearn_64`` relearns 64 flows poisoned through their slots' poison flags.
   * - DR-16
     - The lock table as a one-port RAM needs four accesses per packet and cannot be searched by hash.
     - Serious
     - The lock table is a 256-entry CAM in flops.
     - ``make test-dsp-smoke`` and ``make formal`` (proof ``lock``, unbounded, two entries)
   * - DR-17
     - The cluster's capacity was overstated, and a hung thread stopped all output with no set limit.
     - Serious
     - The rate table states the cluster's capacity. The watchdog limit resets to 256 instructions.
     - ``make test-eng`` (watchdog limits). Target (d): ``make test-sys-recovery-targets``, one case for each kind of error in all-hit traffic at full line rate. Every kind is back at full rate within 1,109 cycles, and the watchdog kill is the slowest.
   * - DR-18
     - Uniform traffic over 10,000 flows cannot reach 95% hits.
     - Serious
     - The target (a) traffic is shaped and the hit rate is measured.
     - ``make test-sys-targets`` case ``target_a`` (hit rate 0.953 from the block's counters).
   * - DR-19
     - Writing one beat per cycle into one-port 1,024-bit rows needs four accesses for a 65-byte frame.
     - Minor
     - Receive stages each cell and writes it in one access.
     - ``make test-fe`` case ``one_write_per_cell``
   * - DR-20
     - A 16-entry write buffer caps target (b) near 50 Mpps.
     - Minor
     - The write buffer has 64 entries.
     - ``make test-fs`` case ``perf_all_miss`` (one lookup per 3.22 cycles). Write-buffer occupancy is not reported yet.
   * - DR-21
     - Meter waits of up to 30 cycles when many engines call at once.
     - Minor
     - The budget states 4 slots as a mean.
     - ``make test-mtr`` (mean latency 11 cycles under load)
   * - DR-22
     - A hit released behind a two-read miss comes close to the 700-cycle latency limit.
     - Minor
     - Target (c) is measured on all-hit traffic and on hits behind misses.
     - Not met: ``make test-sys-targets`` measured a hit latency of 782 cycles behind bursts of SYNs against 700 (``target_c_mixed``).
   * - R-1
     - A reply to a translated connection (source NAT) has a key that no canonical ordering maps to the original flow, so it finds no state and the firewall cannot pass it.
     - Serious
     - The specification's "Translated flows" rule: each direction is a flow of its own, and a partner command in ``done`` pairs or unpairs the reply entry under the partner key's lock. The rows T-1 to T-10 give the cases that the rule must handle.
     - Built. ``make test-sys`` cases ``nat_sessions``, ``nat_reuse``, ``nat_watchdog`` and ``nat_parity`` pass translated sessions through the block and compare them with the model, and so do ``nat_full_bucket``, ``nat_poisoned_reply``, ``nat_fin_outside_first``, ``nat_half_close`` and ``nat_simultaneous_close``, and ``nat_simultaneous_close_plain`` closes untranslated connections whose FINs cross. ``make test-sys-targets`` case ``target_a_translated`` runs one flow in 40 translated at line rate. The rule is checked by the ``make model`` runs ``kn_protocol_partner`` and ``kn_pipeline_partner``.
   * - R-2
     - A flow that only retires ``discard`` is installed clean, its new stamp is lost on a clean eviction, and aging deletes a live flow.
     - Serious
     - A change of the stamp or the aging class marks the line dirty. A fill that was not installed is written at retire when its stamp changed.
     - Every stamp and class write marks the line dirty, which is stronger than the rule. ``make test-fs`` case ``age_discard_evicted`` (a discard-only flow keeps its newest stamp through evictions and is not aged out). ``make test-sys`` case ``age_discard_evicted`` (the same at the top level: the walk visits the flow's bucket while its line keeps leaving the cache, long after its last written stamp, and the flow stays).
   * - R-3
     - An IPv6 packet with two extension headers is overtaken in the parser by a short packet of the same flow, which takes the lock first.
     - Serious
     - New packets leave the parser in sequence order. Reissues are exempt.
     - ``make test-fe`` case ``flow_order`` and an assertion in the parser's checker
   * - R-4
     - A SYN waiting behind a delete was dispatched as NOT_FOUND and never auto-inserted.
     - Minor
     - After a retire that leaves no entry, the head waiter performs its own lookup, including auto-insert.
     - ``make model`` (variant ``kn_protocol_no_relookup`` fails). ``make test-fs`` cases ``dr3_delete_waiters`` and ``age_waiter`` (a SYN behind an age delete is inserted). ``make test-sys`` case ``age_race`` (SYNs of idle flows sent 0 to 620 cycles after the walk reads their entry lines; wherever the check came first, the SYN is auto-inserted as ``NEW``, and the latencies show SYNs that waited behind the check's lock).
   * - R-5
     - A waiter whose flow has the same lock identity as the retiring flow is handed the other flow's state.
     - Serious
     - At handoff the waiter's key is compared with the retiring packet's key, and a mismatch makes the waiter look up on its own. An ALIAS packet cannot write the other flow's line.
     - ``make model`` (variants ``kn_protocol_no_key_compare``, ``kn_pipeline_no_key_compare`` fail). ``make test-fs`` case ``r5_lock_twins``.
   * - R-6
     - A double-bit error in a dirty line's tag hides the line, and the flow continues on stale DRAM state.
     - Serious
     - An uncorrectable tag of a dirty line poisons the flow named by the key in its data line, and lookups to the set wait until the poison is visible. Sets found while poison writes are under way wait in a queue, and the issue of commands and scrub reads is held while the queue could not take every set that the reads in flight can find, so no such line is dropped.
     - ``make test-sys`` case ``rec_tag_uncorrectable`` (the flow reads ``POISONED`` until a SYN relearns it, and the other flow of the set is unaffected). ``int_tag_three_sets`` and ``int_tag_three_sets_scrub`` (bad tags of 24 dirty lines in three sets, found by lookups back to back at line rate or by a scrub pass in consecutive visits, each flow ``POISONED`` until relearned). ``make test-fs`` case ``cache_tag_error_three_sets`` (lost tag words of dirty lines in three sets found close together by lookups and a scrub read, none dropped).
   * - M-1
     - An insert reuses a slot whose delete has not completed, and the new entry line reaches DRAM while the slot still names the deleted flow.
     - Serious
     - An insert skips a slot whose delete is still pending.
     - ``make model`` (variant ``kn_protocol_no_delete_hold`` fails). ``make test-fs`` cases ``delete_full_bucket`` and ``delete_races``.
   * - M-2
     - A delete of a flow whose insert is still writing its entry line is overtaken by the insert's slot write, and the flow comes back.
     - Serious
     - The delete cancels the pending insert's slot write.
     - ``make model`` (variant ``kn_protocol_no_delete_claim`` fails). ``make test-fs`` case ``delete_races``.
   * - M-3
     - An auto-inserted flow whose line leaves the cache before its entry write completes is looked up as NOT_FOUND.
     - Serious
     - A lookup treats a claimed slot as valid with its signature.
     - ``make model`` (variant ``kn_protocol_no_claim_visible`` fails). ``make test-fs`` case ``claimed_slot_visible``.
   * - T-1
     - A reply under a redirect rule took its own lock and learned the original flow's lock only after its lookup, so an original-direction packet that arrived just after it took the original lock first, and the reply ran on that packet's state.
     - Serious
     - No packet changes lock. Each direction is a flow of its own, and the order between directions is free.
     - ``make model`` run ``kn_protocol_partner``, in which packets of both directions race and each must get its own key's newest state. ``make test-fs`` case ``partner_random`` (16 translated connections with replies interleaved, three seeds).
   * - T-2
     - A reply whose key compare failed at handoff looked up again, found the redirect entry and joined the lock it already owned. The block deadlocked and the context pool drained.
     - Serious
     - As T-1.
     - ``make model`` (variants ``kn_protocol_partner_no_one_lock`` and ``kn_protocol_partner_no_key_compare`` fail). ``make test-fs`` case ``t2_partner_lock_twin``.
   * - T-3
     - A reply's retire and delete acted under the reply's key, hash and entry, so its write replaced the redirect line or cached the original entry under a second tag, and its delete removed the wrong entry.
     - Serious
     - As T-1. Every update of an entry is made under its own key's lock.
     - ``make model`` (variant ``kn_protocol_partner_no_partner_lock`` fails, because the command reads the partner key's state without its lock). ``make test-fs`` case ``partner_meets_reply_traffic``.
   * - T-4
     - Redirect and original entries were aged, inserted and deleted separately with no link, so replies ran on a deleted or reused entry.
     - Serious
     - Partner commands (``pair``, ``unpair``) run under the partner key's lock, and a ``pair`` replaces a stale reply entry.
     - ``make model`` run ``kn_protocol_partner``, which starts flow B as a stale reply entry (variant ``kn_protocol_partner_no_partner_lock`` fails). ``make test-fs`` cases ``partner_meets_reply_traffic`` and ``partner_age_check``, and ``make test-sys`` case ``nat_reuse``.
   * - T-5
     - A reply held two locks and released one. 256 replies of idle connections filled the lock table and the block hung.
     - Serious
     - As T-1.
     - ``make model`` (variant ``kn_protocol_partner_no_one_lock`` fails). ``make test-fs`` cases ``partner_lock_table_full`` and ``t2_partner_lock_twin``.
   * - T-6
     - A paired insert was filed under the retiring packet's context after that context had been freed and reused, and its bucket read was decided against another packet's key.
     - Serious
     - The retiring packet's context becomes the partner command's context and is freed only when the command ends.
     - ``make model`` (variant ``kn_protocol_partner_no_partner_context`` fails). ``make test-fs`` case ``t6_context_reuse``.
   * - T-7
     - Two inside hosts folded to one translated port towards one server. The second pair failed silently after its SYN had left, and the server's answers were translated back to the first host. A stale reply entry after an RST did the same.
     - Serious
     - The test firewall derives the translated tuple from the original flow's entry index, which is unique among live flows, and a ``pair`` replaces an existing reply entry under that key's lock. A failed ``pair`` is counted and logged.
     - ``make model`` (variant ``kn_protocol_partner_no_marker_check`` fails). ``make test-sys`` cases ``nat_sessions``, ``nat_full_bucket`` and ``nat_full_bucket_min`` check the translated tuples against the model, which derives them from the entry index.
   * - T-8
     - The reply bit was dropped when the dispatcher built the retire line and when the cache rebuilt the hardware byte, so later replies were handled as original-direction packets.
     - Serious
     - The reply marker is kept through the cache, the fetch queue, the retire line and eviction.
     - ``make model`` (variant ``kn_protocol_partner_no_marker_keep`` fails). ``make test-fs`` cases ``t8_reply_marker`` (cache, retire line, eviction), ``t8_reply_marker_pinned`` (fetch queue, write-through) and ``partner_meets_eviction``.
   * - T-9
     - A poisoned reply entry could not be relearned from the reply side, because the inside address lives only in the poisoned line, and a relearn of the original made no pair.
     - Serious
     - A ``relearn`` may carry a ``pair``, which replaces a poisoned reply entry.
     - ``make model`` run ``kn_protocol_poison`` (variants ``kn_protocol_poison_no_relearn_pair`` and ``kn_protocol_poison_no_poison_pair`` fail: a relearn that makes no pair, and a pair that decides on the lost line's marker, leave the reply entry poisoned). ``make test-fs`` cases ``partner_relearn_pair`` (a relearn of a poisoned original carries a pair that replaces the poisoned reply entry) and ``t9_pair_poisoned``, and ``make test-sys`` case ``nat_poisoned_reply``.
   * - T-10
     - A paired insert became visible about 190 cycles after the SYN had left, so an early SYN-ACK was NOT_FOUND in the block but forwarded by the model.
     - Serious
     - The partner command joins the partner key's lock queue before the SYN's reorder record is written. The outcome of a reply that arrives before its originating packet has left the block is free, and the testbench sends a reply only after that.
     - ``make model`` (variants ``kn_protocol_partner_no_partner_early`` and ``kn_pipeline_partner_no_partner_early`` fail), and ``make test-fs`` cases ``partner_after_record`` (a reply sent right after its pairing packet's record sees the reply entry) and ``t10_reply_same_cycle``.
   * - T-11
     - Inserts at retire were decided one at a time at the head of the dispatcher's retire queue, so a pair of a flow not on chip held every lock release behind it and the translated mix fell to 138.9 Mpps. Letting later retires pass an undecided insert also let a second insert into the same bucket be sent, and be decided, before the first.
     - Serious
     - Up to four inserts wait for their decisions beside the retire queue while later retires go on, and an insert is held at the queue head while an earlier insert of its bucket is undecided.
     - ``make model`` runs ``kn_pipeline_slots`` and ``kn_pipeline_partner_slots`` (variants ``kn_pipeline_slots_no_bucket_hold`` and ``kn_pipeline_partner_slots_no_bucket_hold`` fail). ``make test-fs`` cases ``insert_retire_order`` and ``partner_insert_not_held``, and ``make test-sys-targets`` case ``target_a_translated``. The decision of an ``insert`` of a key that exists: ``make test-sys`` cases ``int_insert_evicted``, ``int_insert_lookup_error``, ``int_insert_full_bucket`` and ``int_insert_pinned``, and every system case checks that no bucket in DRAM holds two valid entries of one key.
   * - D-1
     - An ``insert`` retire of a key that DRAM holds claimed a free slot without reading the entries whose signatures matched, so the bucket held two entries of the key and later lookups could find either state.
     - Serious
     - An insert retire looks its key up first, writes its line over an existing entry as ``write`` does (a poisoned entry takes nothing), and claims a slot only when no entry holds the key. The flow-state reference reports two entries of one key in a bucket.
     - ``make test-fs`` cases ``insert_existing_entry`` and ``insert_dram_only``, and the DRAM check that ends every case. ``make test-sys`` cases ``int_insert_evicted``, ``int_insert_lookup_error``, ``int_insert_full_bucket`` and ``int_insert_pinned``, and the DRAM check after every system case. ``make test-fs-model`` (``insert retire`` checks).
   * - D-2
     - ``kn_flk`` remembered the last 16 entries answered ``POISONED`` because of a slot flag. A 17th relearned flow kept its flag when its clean line was written back, read ``POISONED`` again and needed a second ``relearn``.
     - Serious
     - Marks of 1,024 bits indexed by entry index bits 9:0, cleared only by table initialization, so every relearned line of a flagged entry is followed by a flag clear.
     - ``make test-fs`` case ``relearn_many_poisoned`` (64 flows) and ``make test-sys`` case ``int_relearn_64``.
   * - D-3
     - A failed insert entry line, and a failed poison flag write together with its failed line, held their write-buffer entries until a later write of the line. Enough write errors filled the 64 entries and the block stopped.
     - Serious
     - A failed line of an existing entry is freed at the response of its poison flag write, and every other failed write is issued again from its own entry until it succeeds.
     - ``make test-fs`` case ``write_errors_free_entries`` (100 errors) and ``make test-sys`` case ``int_write_errors_100``.
