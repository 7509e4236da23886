Flow-state test plan
====================

The flow-state testbench runs ``kn_dsp``, ``kn_fsc`` and ``kn_flk`` together on Verilator,
connected by name over the flow-state path. The C++ bench plays every neighbour of the three
units: the parser, the cluster of 64 threads, the reorder buffer, ``kn_csr`` (the ``cfg_*``
inputs) and the DRAM, through the AXI4 slave model of the system testbench with its latency,
out-of-order returns, backpressure and error injection. A case can also limit the reads that the
DRAM holds at once, so that ``arready`` stays low while it holds that many, or until it has
answered all of them.

The parser stand-in takes a free context only when it has a packet queued, and never holds
more contexts than queued packets, so a drained block has every context in its pool. It gives
a sequence number only while fewer than 512 packets are in flight. A packet is in flight from
its sequence number until the reorder-buffer stand-in releases it, and that stand-in releases
sequence numbers in order, as receive and the reorder buffer do. A reissue offered on
``dsp_fex_rei_*`` is presented again 20 cycles later with ``fex_dsp_reissue`` set, ahead of
new packets, with its own context and the descriptor of its first run.

The cluster stand-in checks each dispatch, holds the thread for a programmed delay and sends
the two retire beats. An engine failure is played as the engine documentation describes it:
the thread retires with fault code 8 and the engine's bit of ``cl_dsp_failed`` rises when the
thread stops, and it stays set for the rest of the case.

You run the reference self-test with ``make test-fs-model`` and the testbench with
``make test-fs``. Both build under ``$(BUILD_DIR)/fs`` and accept ``RTL_DIR``. One case runs
alone with ``build/fs/obj/Vkn_fs_tb --case=NAME``. The testbench reads the project's
known-failure list with ``--known``, so a listed case that fails does not fail the target,
and a listed case that passes does.

The insert-rate cases (``insert_rate``, ``insert_rate_stated`` and ``insert_rate_fast_writes``)
send the bench's numbered flows 700,000 to 701,999. The rate depends on where these flows fall
in the table and the cache, so you can measure it over another flow set by giving the first flow
number with ``--flow-base=N``, for example ``build/fs/obj/Vkn_fs_tb --case=insert_rate_stated
--flow-base=3000000``. The option changes only these three cases. ``make test-fs`` runs without
it, so it is a measurement aid and not part of the test.

Reference
---------

The reference is written from the interface specification (Flow state, Dispositions, I/O bank
and Errors) and does not model the cache. It keeps the flow table as the specification defines
it: for every flow, whether its entry exists and its newest line. When a dispatch is seen, the
reference lists every status and line (bank words 16 to 31) that the specification allows for
that packet, given the retires of the packets before it in its flow, and the dispatch must match
one of them. The packet's own lookup effects are then applied (the last-seen stamp, an
auto-insert). At each retire the disposition is applied to the flow as the retire bus carried it.
An ``insert`` of a packet dispatched ``NOT_FOUND`` or ``TABLE_FULL`` whose key exists by then
acts as ``write``, and changes nothing when that entry is poisoned.

Some outcomes depend on timing that the specification leaves free, and the reference allows
each of them:

* ``ALIAS`` with the newest line of any live flow that shares bits 40:0 of the hash;
* ``LOOKUP_ERROR`` when a read of the flow's bucket or of any entry of that bucket is set to
  return an error;
* ``NEW`` or ``TABLE_FULL`` when inserts or deletes in the same bucket are still in flight;
* a stamp of zero or of the packet itself in bank word 27 for ``NEW``;
* any state, stamp and aging class with ``POISONED`` for a flow whose entry write a case has
  made fail, after which the reference takes the dispatched line as the flow's line.
* the line with or without a partner command for a packet of the partner key that arrived
  before the pairing packet's reorder record, and a failed ``pair`` whose lookup could end in
  ``ALIAS`` or ``LOOKUP_ERROR`` (see "Cases" for how the reference follows them).

The bench can also offer a poison write on ``kn_flk``'s write channel in a cycle in which the
cache offers nothing, and can drive the aging read port of ``kn_flk``.

Every other field is exact, so word 27 must hold the stamp as it was before the packet's lookup.
A dispatch that differs from an allowed line only in word 27 is reported as an error, and the
run then follows it so that later packets are still checked.

After a run drains, the DRAM table is checked: every live flow owns exactly one valid slot in its
bucket, with its signature, whose entry line holds its key and equals one of the versions the
flow went through (lines still dirty in the cache need not have been written back). A valid slot
that no live flow owns is an error, and so are two valid slots of one bucket whose entry lines
hold the same key, whether or not the reference knows the key.

In every cycle ``flk_free_slots`` must be within two of the free read slots that the DRAM model
implies (128 less the reads it holds and a read waiting on AR), and exactly 128 once the block
has drained.

The bench also checks, for every packet:

* bank words 0 to 15 equal the parser's fields, with the status filled in;
* the entry address is the ``DISPATCH`` row of the packet's class;
* ``dsp_cl_ctx`` and ``dsp_cl_seq`` on beat 0 are the packet's context and sequence number;
* the dispatch goes to a free thread, with beat 1 in the cycle after beat 0;
* exactly one reorder record, after the retire, with the descriptor, the header information, the
  result words, bank words 8 to 23 at retire as edits, and the punt reason (0x80 plus the fault
  code after a kill, 0xC0 plus the code for a malformed punt);
* malformed packets with the drop or punt action get their record without a dispatch;
* a reissue is offered once, only for a packet whose engine failed, with its context and
  descriptor, and writes no record for the failed run;
* a reissued packet is dispatched with the bank of its first run and bank word 0 bit 28 set,
  and never to the failed engine;
* no packet is dispatched to a failed engine from 8 cycles after its bit rose.

Each ``cnt_event`` bit is counted on the unit that raises it. ``kn_fsc`` may raise only
``CACHE_HITS``, ``CACHE_MISSES``, ``ECC_CORRECTED`` and ``ECC_UNCORRECTED``, and ``kn_flk`` only
``TABLE_FULL``, ``LOOKUP_ERROR``, ``INSERTS``, ``DELETES`` and ``AXI_ERRORS``. Any other bit is an
error in every case.

At the end of every case no packet may be without its record, every thread must be free and
``status_drained`` high. The bench then takes every context that the dispatcher offers, and
all 256 must come back within 2,000 cycles. A case fails on any error, on a stall of 20,000 cycles without
progress, or at its cycle limit.

Cases
-----

Each protocol-model counterexample (the rumur models with one fix switched off) has a directed
case, and so does each serious design review finding that these units own. The results are
from ``make test-fs`` on the design as it stands.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
     - Covers
     - Result
     - Cover point
   * - ``smoke``
     - One flow: SYN inserted, then six packets that each see the previous write or discard
     - Flow order, DR-1 back-to-back lookups
     - Pass
     - ``kn_fs_bench.smoke.dispatch_new``, ``kn_fs_bench.smoke.dispatch_behind_retire``
   * - ``dr1_adjacent_retire``
     - A new packet of a flow reaches the dispatcher from 6 cycles before to 6 cycles after the
       retire that frees the flow's lock, and it and the next packet see the retired line
     - DR-1, model fix DR1
     - Pass
     - ``kn_fs_bench.dr1_adjacent_retire.arrival_near_retire``,
       ``kn_fs_bench.dr1_adjacent_retire.dispatch_behind_retire``
   * - ``dr2_write_discard_read``
     - Write, then a waiter that discards scratch state words or is killed, then a read sees
       the write
     - DR-2 scratch discard, model fix DR2
     - Pass
     - ``kn_fs_bench.dr2_write_discard_read.retire_discard``,
       ``kn_fs_bench.dr2_write_discard_read.retire_killed``
   * - ``dr3_delete_waiters``
     - Delete with a plain waiter (``NOT_FOUND``) and with a SYN waiter (``NEW``), then a hit
     - DR-3, model fixes DR3 and RELOOKUP
     - Pass
     - ``kn_fs_bench.dr3_delete_waiters.retire_delete``,
       ``kn_fs_bench.dr3_delete_waiters.dispatch_not_found``,
       ``kn_fs_bench.dr3_delete_waiters.dispatch_new``
   * - ``dr4_evicted_reinstall``
     - A dirty line is evicted by twelve flows of its set while the DRAM write takes 3,000
       cycles, the flow comes back, is updated, and later packets see the update
     - DR-4, eviction in flight
     - Pass
     - ``kn_fs_bench.dr4_evicted_reinstall.dispatch_hit_entry_write_open``
   * - ``dr4_search_order``
     - Delete with a waiter that is ``NOT_FOUND`` and inserts the flow again, then a lookup
       while the delete's slot write (3,000 cycles) is still open must hit the new line
     - Model fix DR4 (search order)
     - Pass
     - ``kn_fs_bench.dr4_search_order.retire_delete``,
       ``kn_fs_bench.dr4_search_order.dispatch_hit_bucket_write_open``
   * - ``dr4_buffer_by_key``
     - A SYN is auto-inserted and deletes the flow at once with a waiter behind it, while the
       entry write (1,500 cycles) is still open: the waiter is ``NOT_FOUND``, and a stored
       flow of the same bucket still hits
     - Model fix DR4 (write buffer by key), delete during an insert
     - Pass
     - ``kn_fs_bench.dr4_buffer_by_key.retire_delete``,
       ``kn_fs_bench.dr4_buffer_by_key.dispatch_not_found_bucket_write_open``
   * - ``dr7_bucket_inserts``
     - Nine SYNs into one bucket, four times, with 4-cycle writes and up to 473-cycle reads:
       exactly eight ``NEW`` and one ``TABLE_FULL``, distinct slots in DRAM
     - DR-7, model fixes DR7 and CLAIM_VISIBLE
     - Pass
     - ``kn_fs_bench.dr7_bucket_inserts.dispatch_new``,
       ``kn_fs_bench.dr7_bucket_inserts.dispatch_table_full``
   * - ``dr7_delete_read``
     - Delete with a waiter whose bucket read returns after the slot write completes (reads
       400, writes 60 cycles) and before it (reads 100, writes 600): the waiter and a later
       packet are ``NOT_FOUND``
     - Model fix DR7 (unpatched bucket read)
     - Pass
     - ``kn_fs_bench.dr7_delete_read.retire_delete``,
       ``kn_fs_bench.dr7_delete_read.dispatch_not_found``
   * - ``dr9_reissue``
     - A lock owner with two waiters fails with its engine, a waiter that was handed a
       written line fails with its engine, and a new flow's owner without waiters fails. Each
       runs exactly twice, keeps its line and its lock, and the next packet of its flow is
       dispatched only after the rerun retires and sees its result.
     - DR-9, DR-2 lost write, model fix DR9
     - Pass
     - ``kn_fs_bench.dr9_reissue.retire_engine_failed``,
       ``kn_fs_bench.dr9_reissue.reissue_offered``, ``kn_fs_bench.dr9_reissue.dispatch_reissued``
   * - ``dr12_pinned_set``
     - Eight flows of one cache set hold their locks, a ninth misses and a tenth inserts, a
       waiter follows, then every flow is read again
     - DR-12, model fix DR12
     - Pass
     - ``kn_fsc_chk.c_set_pinned``
   * - ``claimed_slot_visible``
     - Eight held flows pin a set, a SYN of that set is auto-inserted and killed, and its
       waiter looks up within 1,500 cycles while the entry write (2,000 cycles) is open: the
       waiter hits the inserted line
     - Model fix CLAIM_VISIBLE
     - Pass
     - ``kn_fs_bench.claimed_slot_visible.retire_killed``,
       ``kn_fs_bench.claimed_slot_visible.dispatch_hit_entry_write_open``
   * - ``delete_full_bucket``
     - A full bucket loses a flow to a delete, and a SYN of the bucket reads it while the slot
       write is open (writes 800 cycles) and after it closed (writes 50, reads 400): ``NEW``
       or ``TABLE_FULL``, and the next packet agrees with the DRAM table
     - Model fix DELETE_HOLD, insert into a slot being deleted
     - Pass
     - ``kn_fs_bench.delete_full_bucket.retire_delete``,
       ``kn_fs_bench.delete_full_bucket.dispatch_bucket_write_open``
   * - ``delete_races``
     - A fresh insert deleted before its entry line lands, and a slot freed by a pending delete
       claimed again, with 1,500-cycle writes
     - Model fixes DELETE_CLAIM and DELETE_HOLD
     - Pass
     - ``kn_fs_bench.delete_races.retire_delete``,
       ``kn_fs_bench.delete_races.dispatch_bucket_write_open``
   * - ``insert_retire_order``
     - Two ``NOT_FOUND`` flows of one bucket with one free slot retire ``insert`` 3 cycles
       apart with up to 400 cycles of read jitter, six times: the earlier retire gets the slot
     - Inserts decided in retire order
     - Pass
     - ``kn_fs_bench.insert_retire_order.retire_insert``,
       ``kn_fs_bench.insert_retire_order.count_inserts``
   * - ``full_set_install``
     - Eight stored flows fill one cache set, retire and free their locks, and a second packet
       of each hits. A ninth stored flow of the set misses and retires ``write``. Its next
       packet must count one ``CACHE_HITS`` and no ``CACHE_MISSES`` and see the written state,
       and the eight flows read again give seven hits and one miss.
     - Victim choice among unpinned ways, install into a full set
     - Pass
     - ``kn_fs_bench.full_set_install.install_issued``,
       ``kn_fs_bench.full_set_install.count_cache_hits``
   * - ``r5_lock_twins``
     - Two flows with equal hash bits 40:0 (solved from the CRC): the twin waiter never gets
       ``HIT`` with the other flow's line, and the first flow's line is unchanged by it
     - R-5, model fix KEY_COMPARE
     - Pass
     - ``kn_fs_bench.r5_lock_twins.dispatch_alias``
   * - ``table_full``
     - A SYN into a full bucket gets ``TABLE_FULL``, its insert retire leaves no entry, and after
       a delete the next SYN is inserted
     - Full bucket on insert
     - Pass
     - ``kn_fs_bench.table_full.dispatch_table_full``, ``kn_fs_bench.table_full.count_table_full``
   * - ``fault_retire``
     - Two killed packets leave the state as it was and are punted with their fault codes
     - Thread kill
     - Pass
     - ``kn_fs_bench.fault_retire.retire_killed``, ``kn_fs_bench.fault_retire.fault_punt_record``
   * - ``lookup_error``
     - SLVERR on a bucket read and on an entry read gives ``LOOKUP_ERROR``, the retire acts as
       discard, and the next packet looks up again
     - DRAM read error
     - Pass
     - ``kn_fs_bench.lookup_error.dram_read_slverr``,
       ``kn_fs_bench.lookup_error.dispatch_lookup_error``
   * - ``malformed_no_flow``
     - Packets without a key, and the no-flow, drop and punt actions, in two configurations
     - Malformed actions, ``NO_FLOW``
     - Pass
     - ``kn_fs_bench.malformed_no_flow.dispatch_no_flow``,
       ``kn_fs_bench.malformed_no_flow.malformed_drop_record``,
       ``kn_fs_bench.malformed_no_flow.malformed_punt_record``
   * - ``poison_relearn``
     - A poisoned entry gives ``POISONED``, a write keeps the poison, a relearn clears it
     - Poison
     - Pass
     - ``kn_fs_bench.poison_relearn.dispatch_poisoned``,
       ``kn_fs_bench.poison_relearn.retire_relearn``
   * - ``table_init``
     - Flows are inserted, cached dirty and stored, the block drains, and
       ``cfg_table_init_start`` is pulsed. ``flk_init_busy`` must rise and fall, every bucket
       line must then read zero, the old flows are ``NOT_FOUND`` and a new SYN is inserted.
     - Table initialization
     - Pass
     - ``kn_fs_bench.table_init.table_init_busy``
   * - ``counters``
     - Counter events step by step (see below)
     - Counters
     - Pass
     - ``kn_fs_bench.counters.count_inserts``, ``kn_fs_bench.counters.count_deletes``,
       ``kn_fs_bench.counters.count_table_full``, ``kn_fs_bench.counters.count_lookup_error``,
       ``kn_fs_bench.counters.count_axi_errors``
   * - ``random_few_flows``
     - 1,500 packets over 8 flows, random dispositions, 3% kills, delays up to 300 cycles,
       DRAM jitter and stalls on every channel
     - Flow order under load
     - Pass
     - ``kn_fs_bench.random_few_flows.retire_killed``,
       ``kn_fs_bench.random_few_flows.dram_read_reordered``,
       ``kn_fs_bench.random_few_flows.dispatch_behind_retire``
   * - ``random_many_flows``
     - 12,000 packets over 6,000 flows, more than the cache holds
     - Cache pressure, 512 packets in flight
     - Pass
     - ``kn_fs_bench.random_many_flows.sequence_numbers_all_in_flight``,
       ``kn_fs_bench.random_many_flows.install_issued``
   * - ``reset_mid_traffic``
     - 3,000 packets over 200 flows with a reset in the middle; the reference restarts from the
       DRAM table and traffic continues
     - Reset under traffic
     - Pass
     - ``kn_fs_bench.reset_mid_traffic.reset_with_packets_in_flight``
   * - ``perf_all_miss``
     - 6,000 stored flows, one packet each, every lookup missing at 173 cycles; reports lookups
       per cycle, peak outstanding reads and peak open writes, and requires at least one lookup
       per 7.67 cycles (75 Mpps) and, as a regression floor, one per 3.64 cycles
     - Target (b)
     - Pass
     - ``kn_fs_bench.perf_all_miss.count_cache_misses``,
       ``kn_fs_bench.perf_all_miss.dispatch_hit``
   * - ``write_error_poison``
     - A dirty line's eviction gets SLVERR. The slot's poison flag is written, the flow then
       reads ``POISONED`` (also after a ``write``), a flow of the same bucket reads ``HIT`` and
       keeps a clean slot, a ``relearn`` and a clean eviction clear the flag, and the flow is
       then found in DRAM. A second run also fails the flag write twice, and the flag must be
       written again until it succeeds, with three write errors counted.
     - DR-11, DRAM write error
     - Pass
     - ``kn_fs_bench.write_error_poison.dram_write_slverr``,
       ``kn_fs_bench.write_error_poison.dispatch_poisoned``,
       ``kn_fs_bench.write_error_poison.retire_relearn``
   * - ``poison_write_lost_tag``
     - A poison write offered on the write channel for a flow stored only in DRAM writes the
       line with its poison bit and the slot's flag, and a flow of the same bucket keeps a
       clean slot. A poison write of a key that is not in DRAM pulses
       ``flk_fsc_poison_done`` and writes nothing. The flow then reads ``POISONED`` until a
       ``relearn``.
     - Uncorrectable tag error of a dirty line
     - Pass
     - ``kn_fs_bench.poison_write_lost_tag.poison_write_taken``,
       ``kn_fs_bench.poison_write_lost_tag.poison_done``,
       ``kn_fs_bench.poison_write_lost_tag.dispatch_poisoned``
   * - ``age_reads``
     - Aging reads of a bucket and an entry line equal DRAM, an entry read with SLVERR is
       flagged, and, with the write address channel stalled, a bucket read shows a delete
       still in the write buffer and an entry read is served from an insert's line still in
       the write buffer
     - Aging read port
     - Pass
     - ``kn_flk_chk.c_age_read``
   * - ``insert_rate``
     - 2,000 SYNs of new flows, one every 3.86 cycles, each auto-inserted, DRAM reads and
       writes answered after 173 cycles. Every SYN must be answered ``NEW``, the DRAM table must
       match the reference, and the middle 80% must be dispatched at the line rate (one per
       3.96 cycles at most) and at the floor of ``insert_rate_stated``. Reports the insert rate,
       the writes per insert, the cycles in which each lookup channel was refused, the longest
       wait of a DRAM read and the cycles in which a due packet waited for a sequence number.
     - Insert rate at line rate
     - Fail
     - ``kn_fs_bench.insert_rate.dispatch_new``, ``kn_fs_bench.insert_rate.count_inserts``
   * - ``insert_rate_stated``
     - The traffic and checks of ``insert_rate`` in a run of its own, with the middle 80%
       dispatched at one insert per 5.99 cycles at most, compared at the two decimals that the
       bench prints. The figure of 5.99 cycles is a rate that the design has already reached,
       kept as a floor against regressions, and not a requirement. The line rate stays the
       target of ``insert_rate``.
     - Insert rate kept at the floor
     - Pass
     - ``kn_fs_bench.insert_rate_stated.dispatch_new``,
       ``kn_fs_bench.insert_rate_stated.count_inserts``
   * - ``insert_rate_fast_writes``
     - As ``insert_rate`` with writes answered after 40 cycles, so that the write buffer does
       not limit the rate, and with one insert per 3.86 cycles at most as its floor
     - Insert rate at line rate
     - Pass
     - ``kn_fs_bench.insert_rate_fast_writes.dispatch_new``,
       ``kn_fs_bench.insert_rate_fast_writes.count_inserts``
   * - ``read_error_seq``
     - A bucket read of a stored flow gets SLVERR. The packet is ``LOOKUP_ERROR`` and exactly
       one read error is logged by ``kn_flk``, with the packet's sequence number.
     - Sequence number in the error log
     - Pass
     - ``kn_fs_bench.read_error_seq.flk_log_read_error``,
       ``kn_fs_bench.read_error_seq.dispatch_lookup_error``
   * - ``age_read_rate``
     - 3,000 all-miss lookups of stored flows that discard, once alone and once with 2,000
       aging reads of buckets offered back to back. Every aging answer must equal the bucket in
       DRAM in request order, more than one aging read must be open at once, some must be
       answered while the lookups run, and the lookups must run within 1% of their rate
       alone. Regression floors: lookups beside aging reads at one per 3.72 cycles, aging reads
       at 0.0434 per cycle beside the lookups and 0.0447 alone. Reports aging reads per cycle
       with and without the lookups.
     - Aging read port, lookup rate
     - Pass
     - ``kn_fs_bench.age_read_rate.age_reads_overlap``,
       ``kn_fs_bench.age_read_rate.age_answer_among_dispatches``
   * - ``cache_hit_rate_working_set``
     - Target (a) traffic shape: 10,000 flows of 20 packets (the first 1,024 with 1 to 20), 1,024
       live at a time, each opening with a SYN, one packet every 3.86 cycles in shuffled rounds
       over the live flows. The 1,024 opening SYNs are a warm-up, paced one per 16 cycles, and
       the hit rate from ``CACHE_HITS`` and ``CACHE_MISSES`` after it must be at least 0.95.
     - Target (a) hit rate, lines stay in the cache
     - Pass
     - ``kn_fs_bench.cache_hit_rate_working_set.count_cache_hits``,
       ``kn_fs_bench.cache_hit_rate_working_set.dispatch_new``
   * - ``cache_rate_new_5``
     - 12,000 packets at line rate over 256 live flows, 5% of them SYNs of new flows, 40 cycles
       of DRAM latency. Reports commands accepted per cycle and the issue slots that a SYN miss
       costs, and requires that no offered command is refused because of an install.
     - Install rate
     - Pass
     - ``kn_fs_bench.cache_rate_new_5.install_issued``,
       ``kn_fs_bench.cache_rate_new_5.dispatch_new``
   * - ``cache_rate_new_100``
     - As ``cache_rate_new_5`` with every packet a SYN of a new flow
     - Install rate under misses
     - Pass (0.472 accepted per cycle, none refused for installs)
     - ``kn_fsc_chk.c_fetch_queue_full``
   * - ``cache_tag_error_dirty``
     - A flow's line is written dirty, two bits of its tag word are flipped through the RAM
       backdoor, and the next packet must see ``POISONED`` with the written state, a
       ``relearn`` clears it, and one ``ECC_UNCORRECTED`` is counted
     - Double-bit error on a dirty line
     - Pass
     - ``kn_fs_bench.cache_tag_error_dirty.fsc_log_uncorrected``,
       ``kn_fs_bench.cache_tag_error_dirty.dispatch_poisoned``,
       ``kn_fs_bench.cache_tag_error_dirty.retire_relearn``
   * - ``cache_tag_error_three_sets``
     - In each of ten rounds, three flows in three new sets are written dirty and two bits of
       each one's tag word are flipped. Two lookups are sent back to back and a scrub read of
       the third set's tag row is offered 0 to 40 cycles after them, so the three lost tag words
       are found while the first set's poison writes are under way. Each flow's next packet must
       see ``POISONED``, a ``relearn`` must be kept by the packet after it, the DRAM table must
       match the reference, and three ``ECC_UNCORRECTED`` are counted in each round.
     - Double-bit errors on dirty lines of several sets, none dropped
     - Pass
     - ``kn_fs_bench.cache_tag_error_three_sets.fsc_log_uncorrected``,
       ``kn_fs_bench.cache_tag_error_three_sets.scrub_read_taken``,
       ``kn_fs_bench.cache_tag_error_three_sets.dispatch_poisoned``
   * - ``cache_scrub_corrects``
     - One flipped bit in each of the data, stamp, class and tag rows of a cached line, then
       scrub reads of its set while other flows run. Four corrected rows must be counted, none
       uncorrectable, and a second pass must find none, because every corrected row was
       rewritten.
     - Scrub, rewrite of corrected rows
     - Pass
     - ``kn_fs_bench.cache_scrub_corrects.scrub_read_taken``,
       ``kn_fs_bench.cache_scrub_corrects.fsc_log_corrected``
   * - ``cache_scrub_poisons``
     - Two flipped check bits in a data word of a cached line, found by a scrub read. One
       uncorrectable row is counted, the next packet sees ``POISONED`` and a ``relearn``
       clears it.
     - Scrub of an uncorrectable row
     - Pass
     - ``kn_fs_bench.cache_scrub_poisons.scrub_read_taken``,
       ``kn_fs_bench.cache_scrub_poisons.fsc_log_uncorrected``,
       ``kn_fs_bench.cache_scrub_poisons.dispatch_poisoned``
   * - ``cache_entry_index_seq``
     - 16 flows in DRAM and 8 new ones (6 opened by a SYN, 2 by an ``insert`` retire), three
       packets each back to back, so that the later packets are handed the line by retire
       outcomes. Every cache answer is watched on ``fsc_dsp_*``. Each lookup answer ``HIT``,
       ``NEW`` or ``POISONED`` and each retire outcome ``HIT`` must carry a valid
       ``fsc_dsp_entry`` whose index is the entry that holds the flow's key in the drained
       DRAM table. The entry of other answers is not checked here, because only the
       dispatcher reads it, and the reference checks bank word 26 at every dispatch. The first
       packet of each flow must send a miss request with its own sequence number and context.
     - Entry index with answers, sequence number with misses
     - Pass
     - ``kn_fs_bench.cache_entry_index_seq.dispatch_hit``,
       ``kn_fs_bench.cache_entry_index_seq.dispatch_new``,
       ``kn_fs_bench.cache_entry_index_seq.dispatch_behind_retire``
   * - ``cache_log_seq``
     - Single-bit errors in the data, class and tag rows of a cached line, each read by a
       packet's lookup, must be logged with that packet's sequence number and the line index
       (or bit 31 and the set for the tag row). A stamp row error found by a scrub read and one
       found by an eviction must be logged with zero, and a second scrub must find the stamp
       row rewritten.
     - Log entries of every cache array, rewrite of stamp rows
     - Pass
     - ``kn_fs_bench.cache_log_seq.fsc_log_corrected``,
       ``kn_fs_bench.cache_log_seq.scrub_read_taken``
   * - ``cache_reply_marker``
     - A flow whose DRAM line has the reply marker set is run with ``discard`` packets. Bank
       word 26 must show the marker for an answer from the fill, from the cache array, after
       the line was evicted by set-mates and read again, and after a lost tag word sent the
       dirty line to DRAM by a poison write. DRAM must hold the marker after the eviction and
       the poison write, with bytes 41 to 43 zero.
     - Reply marker through fill, install, hit, eviction and poison write
     - Pass
     - ``kn_fs_bench.cache_reply_marker.dispatch_hit_reply_marker``
   * - ``cache_scrub_rows``
     - A set with all eight ways cached, then single-bit errors in the data row of way 0 and
       the tag word of way 1 (read by one scrub read), in the stamp and class rows of way 3, in
       the tag word of way 0 of an empty set, and a double-bit error in the tag word of way 5
       of another empty set. One scrub pass over these rows must count five corrected and one
       uncorrectable row and log exactly one event for each, with sequence number zero. A
       second pass must count and log nothing, and the lost word of the empty way must read
       back empty.
     - Scrub of empty ways' tag words, one log event per row, line and tag events in one cycle
     - Pass
     - ``kn_fs_bench.cache_scrub_rows.scrub_read_taken``,
       ``kn_fs_bench.cache_scrub_rows.fsc_log_corrected``,
       ``kn_fs_bench.cache_scrub_rows.fsc_log_uncorrected``
   * - ``age_expire``
     - A flow on chip, last seen at stamp s with a timeout of 40 in its class, is checked at
       s + 40 and must be kept, then at s + 41 and must expire. Its next packet must see
       ``NOT_FOUND`` and a SYN after that ``NEW``, and DRAM must match the reference.
     - Age check expiry and delete
     - Pass
     - ``kn_fs_bench.age_expire.age_kept``, ``kn_fs_bench.age_expire.age_expired``
   * - ``age_keep``
     - A flow on chip is checked within its timeout and with a zero timeout at its own stamp.
       Both must be kept, and the next packet must see ``HIT`` with the stamp, class and
       state of its last retire.
     - Kept check writes nothing
     - Pass
     - ``kn_fs_bench.age_keep.age_kept``
   * - ``age_skip_locked``
     - A check of a flow whose packet runs with its lock must be ``SKIPPED`` and leave the
       flow, and the packet retires as usual
     - Lock held
     - Pass
     - ``kn_fs_bench.age_skip_locked.age_skipped``
   * - ``age_waiter``
     - A check of a flow only in DRAM is taken, and a packet of the flow follows at once and
       must be dispatched after the check's outcome. The variants are a kept check (the
       packet sees ``HIT``), an expiry (``NOT_FOUND``) and an expiry with a SYN behind it,
       which must be inserted as ``NEW`` (review case R-4).
     - Packet behind an age check
     - Pass
     - ``kn_fs_bench.age_waiter.age_kept``, ``kn_fs_bench.age_waiter.age_expired``,
       ``kn_fs_bench.age_waiter.dispatch_new``
   * - ``age_dram_only``
     - A flow only in DRAM is checked within and then past its timeout and must be kept and
       then expire, and its next packet sees ``NOT_FOUND``. A key that was never inserted
       must give ``GONE``.
     - Age check through the miss path, unknown key
     - Pass
     - ``kn_fs_bench.age_dram_only.age_kept``, ``kn_fs_bench.age_dram_only.age_expired``,
       ``kn_fs_bench.age_dram_only.age_gone``
   * - ``age_lock_twin``
     - A check of a key that shares the lock hash of a stored flow, once with that flow on
       chip and once with it only in DRAM, must give ``GONE``, and the stored flow's next
       packet must still see ``HIT``
     - ``ALIAS`` answer, no delete
     - Pass
     - ``kn_fs_bench.age_lock_twin.age_gone``
   * - ``age_discard_evicted``
     - A flow in a class with a timeout of 40 gets four packets that retire ``discard``, each
       followed by packets of twelve flows of its cache set so that its line is evicted. A
       check at its last stamp plus 40 must keep it and a check one stamp later must expire
       it, although its first stamp is 40 older.
     - Stamp of a discard-only flow survives eviction
     - Pass
     - ``kn_fs_bench.age_discard_evicted.retire_discard``,
       ``kn_fs_bench.age_discard_evicted.age_kept``, ``kn_fs_bench.age_discard_evicted.age_expired``
   * - ``age_in_traffic``
     - Sixteen checks of flows only in DRAM, half of them in a class with a timeout of 40,
       are offered one after another while 600 packets of 20 other flows run. Each check must
       be kept or expire by its class, every packet must see ``HIT``, and some checks must be
       answered while packets are still being dispatched.
     - Age checks in the gaps of traffic
     - Pass
     - ``kn_fs_bench.age_in_traffic.age_check_among_dispatches``
   * - ``age_newer_stamp``
     - A flow's discard packet retires, and a check whose current stamp is one older than the
       packet's must keep the flow, with the line on chip and again after twelve flows of its
       set have evicted it. A check a timeout behind must keep it too, and a check past its
       last stamp plus the timeout must expire it.
     - Flow stamp newer than the check's current stamp (the system case
       ``age_discard_evicted``, whose check waited while the flow's packet arrived)
     - Pass
     - ``kn_fs_bench.age_newer_stamp.age_kept``, ``kn_fs_bench.age_newer_stamp.age_expired``
   * - ``partner_pair_empty``
     - A connection's original packet retires ``write`` with a source translation in its first
       result word and a ``pair``. The reply entry must be inserted with the pair's line,
       two reply packets must see ``HIT`` with the reply marker (the second from the cache),
       and the original's next packet must see its own marker clear.
     - Pair into an empty bucket, reply marker through the cache
     - Pass
     - ``kn_dsp_chk.c_pair_enter``
   * - ``partner_pair_replace``
     - A ``pair`` over a stale reply entry in DRAM, then a second ``pair`` while the reply entry
       is on chip. Each must replace the entry, and the reply packets must see the new state
       words.
     - Pair replacing a reply entry
     - Pass
     - ``kn_fs_bench.partner_pair_replace.retire_pair``,
       ``kn_fs_bench.partner_pair_replace.dispatch_hit_reply_marker``
   * - ``partner_pair_full``
     - A ``pair`` whose partner key's bucket holds eight other flows must fail, be counted once
       in ``PAIR_FAILED`` and logged with the packet's sequence number and the bucket index,
       and a reply must see ``NOT_FOUND``.
     - Pair into a full bucket
     - Pass
     - ``kn_fs_bench.partner_pair_full.pair_failed_logged``
   * - ``partner_pair_original``
     - A ``pair`` whose partner key is an original-direction entry must fail and leave that
       entry's state and marker.
     - Pair onto an original entry
     - Pass
     - ``kn_fs_bench.partner_pair_original.pair_failed_logged``
   * - ``partner_unpair``
     - An ``unpair`` of a reply entry from an original flow must delete it, and an ``unpair`` of
       an entry whose marker equals the retiring flow's must keep it, with no failure
       counted.
     - Unpair by marker
     - Pass
     - ``kn_fs_bench.partner_unpair.retire_unpair``
   * - ``partner_after_record``
     - For four connections, a reply is sent in the cycle after the pairing packet's reorder
       record. It must queue behind the partner command and see ``HIT`` with the pair's line.
     - Partner command ahead of a later reply (review case T-10)
     - Pass
     - ``kn_fs_bench.partner_after_record.retire_pair``,
       ``kn_fs_bench.partner_after_record.dispatch_hit_reply_marker``
   * - ``partner_relearn_pair``
     - A poisoned original flow retires ``relearn`` with a ``pair`` over a poisoned reply
       entry. The reply and the original must then see ``HIT``.
     - Relearn carrying a pair (review case T-9)
     - Pass
     - ``kn_fs_bench.partner_relearn_pair.retire_relearn``,
       ``kn_fs_bench.partner_relearn_pair.retire_pair``
   * - ``t9_pair_poisoned``
     - A ``pair`` onto a poisoned entry of its partner key, four times: a reply entry only in
       DRAM and an entry without the reply marker only in DRAM, each after an O ``write``, a
       reply entry on chip (an R packet was dispatched ``POISONED`` before) after an O
       ``write``, and an unmarked entry on chip after a poisoned O retires ``relearn``. The
       ``pair`` must relearn the entry each time, R must then see ``HIT`` with the pair line
       and the reply marker, and O its own line.
     - ``pair`` onto a ``POISONED`` partner lookup, whatever marker the lost line held
       (review case T-9)
     - Pass
     - ``kn_fs_bench.t9_pair_poisoned.retire_pair``,
       ``kn_fs_bench.t9_pair_poisoned.dispatch_poisoned``,
       ``kn_fs_bench.t9_pair_poisoned.dispatch_hit_reply_marker``
   * - ``partner_reissue_kill``
     - A packet with a ``pair`` that is reissued after a parity error must make one command,
       at its second retire. A killed packet whose retire bus still carries the ``done`` bits
       must make none, and a ``pair`` without a result word must fail and be logged with
       bucket index zero.
     - Reissued, killed and result-less packets
     - Pass
     - ``kn_fs_bench.partner_reissue_kill.reissue_offered``,
       ``kn_fs_bench.partner_reissue_kill.retire_killed``,
       ``kn_fs_bench.partner_reissue_kill.pair_failed_logged``
   * - ``partner_lock_table_full``
     - 300 packets of distinct flows with long run times, each retiring with a ``pair`` or an
       ``unpair``, fill all 256 lock entries. The block must drain with every context and
       lock back in the pool, ``FREE_LOCKS`` must have reached zero, and DRAM must match the
       reference.
     - Lock table full with partner commands in flight
     - Pass
     - ``kn_fs_bench.partner_lock_table_full.free_locks_zero``
   * - ``t8_reply_marker``
     - A flow only in DRAM has the reply marker set in its entry line. Its packets fill it,
       write it and read it from the cache, eight flows of its set push it out to DRAM twice,
       and a last packet fills it again. Every dispatch must show the marker in bank word 26,
       the evicted entry line must keep it, and DRAM must match the reference.
     - T-8 (cache, retire line, eviction)
     - Pass
     - ``kn_fs_bench.t8_reply_marker.dispatch_hit_reply_marker``
   * - ``t8_reply_marker_pinned``
     - Eight flows hold every way of a set. A reply entry of that set misses, runs from the
       fill, retires ``write`` through the write buffer and hands its line to a waiter. The
       holders then retire and the block drains.
     - T-8 (fetch queue, write-through)
     - Pass
     - ``kn_fs_bench.t8_reply_marker_pinned.dispatch_hit_reply_marker``
   * - ``partner_pair_own_full``
     - A SYN with a ``pair`` fills the last free slot of the only bucket, so its ``pair`` must
       fail on the full bucket, and a reply must see ``NOT_FOUND``.
     - Pair into the bucket its own packet filled
     - Pass
     - ``kn_fs_bench.partner_pair_own_full.pair_failed_logged``
   * - ``partner_pair_race_full``
     - Three SYNs of the only bucket, each with a ``pair``, fill it beside three stored flows,
       so exactly one ``pair`` fails. The SYNs are auto-inserted or inserted at retire, and the
       replies follow at once or 60 cycles after their SYN's dispatch. An inserted SYN keeps
       its lock until the insert is decided, about 200 cycles, so most replies arrive before
       their SYN has left the block and may see ``NOT_FOUND`` or the pair line.
     - Pairs racing into one bucket, replies before the record
     - Pass
     - ``kn_fs_bench.partner_pair_race_full.pair_failed_logged``
   * - ``insert_full_bucket``
     - With auto-insert off, a ``NOT_FOUND`` packet retires ``insert`` into a bucket that eight
       stored flows fill, with a waiter behind it. The packet, its waiter and a later packet
       must see ``NOT_FOUND``, and DRAM must hold no entry of the key.
     - Insert retire into a full bucket
     - Pass
     - ``kn_fs_bench.insert_full_bucket.retire_insert``,
       ``kn_fs_bench.insert_full_bucket.dispatch_not_found``
   * - ``insert_recent_full_bucket``
     - Ten SYNs fill one bucket one at a time (eight ``NEW``, two ``TABLE_FULL``), then every
       flow sends single packets, so each lookup meets slot words that were written just
       before. The stored flows must hit and the others must be ``NOT_FOUND``.
     - Full bucket with recent inserts
     - Pass
     - ``kn_fs_bench.insert_recent_full_bucket.dispatch_table_full``,
       ``kn_fs_bench.insert_recent_full_bucket.dispatch_not_found``
   * - ``insert_existing_entry``
     - A packet of a key that DRAM does not hold is dispatched ``NOT_FOUND`` and retires
       ``insert`` 600 cycles later, and the bench stores the key in DRAM meanwhile, as
       software adds a flow. Five runs: the key added alone, added as the eighth entry of a full
       bucket, added poisoned, a SYN of a new key waiting behind the insert with auto-insert on,
       and a SYN waiting behind an insert that finds the added entry. The waiter must be
       dispatched ``HIT`` with the insert's state words (``POISONED`` for the poisoned entry),
       the key must keep the entry it was stored in, and no bucket may hold two entries of it.
     - D-1
     - Pass
     - ``kn_fs_bench.insert_existing_entry.retire_insert``,
       ``kn_fs_bench.insert_existing_entry.dispatch_hit``
   * - ``insert_dram_only``
     - A stored flow is written on chip and pushed out to DRAM, then a packet retires
       ``insert``, which must act as ``write`` on its entry. A second run retires ``insert``
       after a bucket read error (``LOOKUP_ERROR``), which must change nothing. The next packet
       must hit with the expected state and the key must keep its entry.
     - D-1
     - Pass
     - ``kn_fs_bench.insert_dram_only.retire_insert``,
       ``kn_fs_bench.insert_dram_only.dispatch_lookup_error``
   * - ``relearn_many_poisoned``
     - 64 stored flows of distinct cache sets are poisoned and have the poison flag in their
       slot. Each reads ``POISONED`` and retires ``relearn`` while its line is on chip. Rounds
       of twelve new flows in each set whose relearned line is not yet in DRAM, six cycles
       apart, then push the lines out (up to ten rounds). Every relearned line must reach
       DRAM, no slot may keep its flag, and a packet of each flow must hit with its relearned
       state.
     - D-2
     - Pass
     - ``kn_fs_bench.relearn_many_poisoned.retire_relearn``,
       ``kn_fs_bench.relearn_many_poisoned.dispatch_poisoned``
   * - ``write_errors_free_entries``
     - 1,200 SYNs of new flows in buckets of their own are offered at the line rate, with the
       entry line of 60 inserts and the slot word of 20 more answered SLVERR or DECERR once.
       Then 20 written flows of distinct cache sets have their eviction answered SLVERR once,
       pushed out by rounds of twelve new flows in their sets (up to twelve rounds), and each
       eviction must take its error. ``AXI_ERRORS`` must count exactly the 100 errors, each
       evicted flow's slot must be
       flagged, and after the drain ``status_drained``, ``flk_idle`` (an empty write buffer),
       128 free read slots and 256 free locks and contexts are required. The failed inserts
       must then hit, the failed evictions read ``POISONED`` until relearned, and 2,000 hits of
       200 flows offered at the line rate must be dispatched at one per 3.94 cycles or better.
     - D-3, DR-11
     - Pass
     - ``kn_fs_bench.write_errors_free_entries.dram_write_slverr``,
       ``kn_fs_bench.write_errors_free_entries.dram_write_decerr``,
       ``kn_fs_bench.write_errors_free_entries.count_axi_errors``
   * - ``dram_one_read``
     - The DRAM takes one read at a time and holds ``arready`` low until that read's R beat is
       taken, answering after 20 cycles, on a zeroed table of 1,024 buckets with auto-insert.
       16 ACKs of new flows arrive back to back at the line rate and must all be ``NOT_FOUND``,
       with 256 free contexts and locks and 128 free read slots afterwards. Then 48 stored
       flows (entry reads), 16 SYNs of new flows (claims) and 16 new flows that retire
       ``insert`` (bucket re-reads) are offered at the line rate, and every packet, the drain
       and the DRAM table are checked.
     - Read data taken while ``arready`` is low
     - Pass
     - ``kn_fs_bench.dram_one_read.read_taken_ar_held``,
       ``kn_fs_bench.dram_one_read.dispatch_not_found``,
       ``kn_fs_bench.dram_one_read.dispatch_new``
   * - ``dram_four_reads``
     - As ``dram_one_read`` with a DRAM that takes four reads at once, once answering in order
       and once with 60 cycles of jitter, out of order
     - Read data taken while ``arready`` is low
     - Pass
     - ``kn_fs_bench.dram_four_reads.read_taken_ar_held``,
       ``kn_fs_bench.dram_four_reads.dram_read_reordered``
   * - ``dram_batch_reads``
     - The DRAM takes 64 reads, then holds ``arready`` low until it has answered every one of
       them (300 cycles and up to 40 of jitter). 200 stored flows and 50 SYNs of new flows are
       offered at the line rate, so the returning bucket reads queue their entry reads while
       AR is closed. Every packet, the drain and the DRAM table are checked.
     - Return request queue with AR closed
     - Pass
     - ``kn_fs_bench.dram_batch_reads.read_taken_ar_held``,
       ``kn_flk_read_chk.c_requests_deep``
   * - ``dram_error_log_address``
     - With the table above 4 GiB (buckets at 0x5AC0000000, entries at 0xB123400000), a bucket
       read and an entry read are answered SLVERR and the slot word of an insert fails once.
       Word 2 of each code 4 and code 5 entry of ``kn_flk`` must be bits 37:6 of the address
       that the DRAM model took the error response for.
     - Address in the error log
     - Pass
     - ``kn_fs_bench.dram_error_log_address.flk_log_read_error``,
       ``kn_fs_bench.dram_error_log_address.flk_log_write_error``
   * - ``insert_write_refused_twice``
     - DRAM answers writes after 100 cycles and refuses with DECERR the first write of every
       entry line, and every write of a line while a refused write of that line is
       unanswered. Eight SYNs of new flows hold the ways of one cache set, and twelve more
       SYNs of that set are auto-inserted, so their retires write their lines through while
       the insert lines are unanswered. Three threads are killed, three retire ``write``,
       three are followed at once by a packet that retires ``write`` (three writes of the
       line) and three by one that retires ``delete``. Runs with 4,096 and 65,536 buckets.
       ``AXI_ERRORS`` must count every refusal, each group must have a line refused more than
       once (three times for the chained writes), and the write buffer must empty. A later
       SYN of every flow must read ``HIT`` with its state (``NEW`` after the delete), and no
       bucket may hold two slots of one key.
     - DRAM write error, D-3
     - Pass
     - ``kn_fs_bench.insert_write_refused_twice.entry_write_refused_again``,
       ``kn_fs_bench.insert_write_refused_twice.dispatch_hit``

The reference builds the partner key in its own code (the canonical order of the interface
specification, hashed by the bench's CRC) from the ``done`` bits, the first result word and
bank words 8 to 16 and 22 to 25 as the retire bus carried them. It applies the rules of
"Translated flows": insert, replace or relearn a reply entry, fail on an original-direction
entry or a full bucket, and delete by marker.

A command is kept pending from its packet's retire until it must have run, because the
specification fixes its order only against packets of the partner key that arrive after the
pairing packet's reorder record. For such a packet the reference carries the command out
before it checks the dispatch. A packet of the partner key that arrived before the record
may see the line with or without the command, and the reference allows both and follows the
one that was dispatched. An age check of the partner key may meanwhile be ``SKIPPED`` or see
either line. A partner lookup that ends in ``ALIAS`` (a live flow shares the partner key's
lock identity) or ``LOOKUP_ERROR`` (a read of its bucket is set to fail) makes the command
fail without a change. The reference does not model the cache, so it allows that failure
freely and takes the dispatcher's ``PAIR_FAILED`` log entry as the sign of it. A log entry
for a command that the specification does not let fail is an error, and so is a failure that
the reference requires but the dispatcher does not log. Commands still pending when the block
has drained are carried out in retire order.

The reference decides an insert retire before any ``pair`` still pending in the same bucket.
Their order is free when the bucket has one free slot, so no case lets the two meet there.

The bench counts the expected failures and matches every ``PAIR_FAILED`` log entry of the
dispatcher to one of them by sequence number and bucket index. It also checks, for every
packet, the entry index in bank word 26 (zero unless the status is ``HIT``, ``NEW`` or
``POISONED``, in the flow's bucket, the same for the life of the entry, and the slot that
owns the flow in DRAM at the end of the case), the sequence number and partner flag of every
cache command, and ``FREE_CONTEXTS`` and ``FREE_LOCKS`` of a drained block.

Every age check is also compared with the reference when the dispatcher takes it. The
reference skips a flow that has a packet between arrival and retire, gives ``GONE`` for a
flow it does not hold, and otherwise compares the stamp and timeout of the flow's newest line.

Of the age-check counterexamples of the protocol model (``kn_protocol_age``), a check that
meets a packet of its flow in both orders is covered by ``age_skip_locked`` and
``age_waiter``, a SYN behind an age-check delete by ``age_waiter``, a check of a flow that is
not on chip by ``age_waiter`` and ``age_dram_only``, and a discard-only flow whose line is
evicted between packets by ``age_discard_evicted``.

The protocol models also list a lock-hash alias in which flows A and B share a lock but not a
cache tag. The lock identity is the set and the tag together, so in the design two flows that
share a lock always meet as ``ALIAS``, which ``r5_lock_twins`` covers.

Partner-command races
---------------------

The cases below turn the translated-flow rows of the design review and the counterexamples of
``kn_protocol_partner`` and ``kn_pipeline_partner`` into races on the bench. The outcome of
one command on its own (a ``pair`` into an empty, full or original-direction bucket, an
``unpair``, a ``relearn`` with a ``pair``, a reissue, and a full lock table) is covered by the
partner cases above. In each race, O is an original-direction packet and R a packet of its
partner key. The expected values come from the reference, which allows every outcome that
the specification leaves free, and each case then checks the outcome that the row names. The
results are from ``make test-fs``.

.. list-table::
   :header-rows: 1

   * - Case
     - Input
     - Expected
     - Covers
     - Result
     - Cover point
   * - ``t10_reply_same_cycle``
     - O (SYN) retires with a ``pair`` while packets of 200 stored flows are offered every
       fourth cycle, about the line rate. R is queued in the cycle after O's record and is
       handed over 2 to 5 cycles later, once the parser side holds a context. O is
       auto-inserted and retires ``write`` in one run, and is ``NOT_FOUND`` and retires
       ``insert`` in the other, four connections each.
     - R is dispatched ``HIT`` with the pair line and the reply marker, whatever the lock stage
       took first.
     - T-10, variants ``no_partner_early`` of both models
     - Pass
     - ``kn_fs_bench.t10_reply_same_cycle.retire_pair``,
       ``kn_fs_bench.t10_reply_same_cycle.dispatch_hit_reply_marker``
   * - ``t6_context_reuse``
     - O and a holder flow's owner run until released, and 254 waiters of the holder take the
       other contexts. A SYN of another flow waits 2,000 cycles for a context, then O retires
       ``write`` with a ``pair``.
     - No context is handed out before the last cache command of the ``pair``. The SYN gets
       O's context, is dispatched ``NEW``, and later packets of both keys hit the lines the
       reference gives. DRAM matches the reference.
     - T-6, variant ``no_partner_context``
     - Pass
     - ``kn_fs_bench.t6_context_reuse.retire_pair``, ``kn_fs_bench.t6_context_reuse.dispatch_new``
   * - ``t2_partner_lock_twin``
     - R's key is a lock twin of O's key (equal hash bits 40:0, solved from the CRC), and a
       second O packet waits behind O. O's first result word rewrites both addresses and
       ports to R's key. O retires ``write`` with a ``pair`` in one run and ``delete`` with a
       ``pair`` in the other, and R is sent after O's record.
     - Nothing hangs. After the ``write`` the second O packet sees O's line, and O's line is
       on chip, so the pair's lookup may end in ``ALIAS``: R then sees ``ALIAS`` with O's line
       and the ``pair`` is counted and logged as failed, or the ``pair`` inserts and R sees
       the pair line. After the ``delete`` the second O packet is ``NOT_FOUND``, no line of
       the lock is on chip, and R must see the pair line.
     - T-2, T-5, variants ``no_one_lock`` and ``no_key_compare``
     - Pass. After the ``write`` the ``pair`` failed on ``ALIAS``.
     - ``kn_fs_bench.t2_partner_lock_twin.pair_failed_logged``,
       ``kn_fs_bench.t2_partner_lock_twin.dispatch_alias``
   * - ``partner_meets_reply_traffic``
     - Thirty R packets, one every 25 cycles, each retiring ``write``, while O retires
       ``write`` with a ``pair`` onto R's stale reply entry. O is sent with the fourth R
       packet.
     - Every R packet is ``HIT`` with the marker. R packets that arrived before O left see the
       old state, a reply write or the pair line, and every R packet that arrived after O left
       sees the pair line or a later write. Some R packet sees the pair line, and one slot
       holds R's key at the end.
     - T-3, T-4, variant ``no_partner_lock``
     - Pass. Twenty R packets arrived before O's record and all ran ahead of the ``pair``,
       and the first R packet after the record saw the pair line.
     - ``kn_fs_bench.partner_meets_reply_traffic.retire_pair``,
       ``kn_fs_bench.partner_meets_reply_traffic.dispatch_hit_reply_marker``
   * - ``partner_meets_eviction``
     - R's reply line is written dirty and pushed out of the cache by twelve dirty lines of its
       set, with DRAM writes answered after 3,000 cycles. O retires with a ``pair`` while the
       eviction's write is still open (seen on AW), and R follows after O's record.
     - The ``pair`` replaces the newest line, and R sees ``HIT`` with the pair line and the
       marker.
     - T-8, hazard rule 3 for partner commands
     - Pass
     - ``kn_fs_bench.partner_meets_eviction.retire_pair``,
       ``kn_fs_bench.partner_meets_eviction.dispatch_hit_reply_marker``
   * - ``partner_age_check``
     - R's stale reply entry is only in DRAM, so the ``pair``'s lookup holds R's lock for two
       reads of 173 cycles. An age check of R is offered in the cycle after O's record. After
       the drain, a check of O one stamp past its class's timeout of 40 is offered.
     - The check of R is taken before the ``pair``'s bucket read can have returned and is
       ``SKIPPED``. The check of O expires O, R still sees ``HIT`` with the pair line, and O's
       next packet is ``NOT_FOUND``.
     - Age checks and partner commands
     - Pass
     - ``kn_fs_bench.partner_age_check.age_skipped``, ``kn_fs_bench.partner_age_check.age_expired``
   * - ``partner_random``
     - Sixteen translated connections, 600 packets a few cycles apart, three in four of them
       replies, with run times of 20 to 200 cycles, on three seeds. Originals retire
       ``write`` with a ``pair`` (7 in 10), an ``unpair`` (1 in 10) or no command, and a
       reply that is ``NOT_FOUND`` retires ``insert`` once in 64.
     - Every dispatch, partner outcome, failure log and the DRAM table as the reference gives
       them. The run reports how many replies went ahead of a pending command and how many
       behind it.
     - T-3, T-4, T-10 under load
     - Pass. On the three seeds 862 replies went ahead of a pending command and 11 behind it,
       and 27 of 375 commands failed.
     - ``kn_fs_bench.partner_random.retire_pair``, ``kn_fs_bench.partner_random.retire_unpair``,
       ``kn_fs_bench.partner_random.pair_failed_logged``

The protocol models' variants ``no_marker_check`` and the ``pair`` onto an original-direction
entry are covered by ``partner_pair_original`` and ``partner_unpair``.

Write channel
-------------

The cases below load the write channel from the cache to ``kn_flk`` with every kind of write
(line write, insert, delete and poison write) while misses are offered beside them. The bench
top passes the channel's handshake, kind and entry out to the bench, which also watches the
miss channel and the AXI write channels. In every cycle of these cases the bench checks that:

* no miss is taken in a cycle in which a write is offered to ``kn_flk``, whether the write is
  taken or refused;
* no line write or delete is taken while 56 or more writes are open on AXI, because each of
  them holds a write-buffer entry until its B response and the transfer needs more than eight
  free entries.

Each case also checks every dispatch against the reference, drains, and compares the DRAM table
with the reference. The cache sends its own writes only when packets retire, so the cases that
start at the end of a reset queue their packets for the first cycle after it and offer the poison
write from that cycle. The specification states no rate for the write channel, so these cases
measure none, and the insert-rate cases keep their floors. The results are from ``make test-fs``.

.. list-table::
   :header-rows: 1

   * - Case
     - Input
     - Expected
     - Covers
     - Result
     - Cover point
   * - ``writes_held_responses``
     - Three runs. DRAM answers writes after 1,500 cycles (800 in the second run). 32 stored
       flows in four cache sets are written dirty, and then 48 more flows of those sets retire
       ``write`` (evictions), 8 of the dirty flows retire ``delete``, 24 new flows are
       ``NOT_FOUND`` and retire ``insert``, and 24 SYNs of new flows are auto-inserted, all
       shuffled at the line rate. The bench offers 4 poison writes of stored flows (8 back to
       back in the second run) during the traffic. In the third run DRAM also answers reads
       after 2,000 cycles, no poison write is offered, and the insert retires' packets are sent
       1,500 cycles ahead of the rest, which has 96 more stored flows, so the retires meet
       misses at the lookup limit.
     - Line writes and deletes are refused and then taken in the first two runs, and inserts
       in the third. Every line write reaches AXI exactly once and in the order of the channel
       (an entry that an insert claimed also carries the claim's line), every delete writes its
       slot once, every insert writes its entry line and slot once, and every poison write
       stores its line and the slot's flag byte once. Every flow then reads its newest state,
       the poisoned flows ``POISONED``.
     - Write channel against a full write buffer and the lookup limit
     - Pass. The first run refused line writes in 2,052 cycles and deletes in 181, and held 64
       writes open at most. The third run refused inserts in 14 cycles.
     - ``kn_fs_bench.writes_held_responses.line_write_taken_after_refusal``,
       ``kn_fs_bench.writes_held_responses.delete_write_taken_after_refusal``,
       ``kn_fs_bench.writes_held_responses.insert_write_taken_after_refusal``,
       ``kn_fs_bench.writes_held_responses.poison_write_taken_after_refusal``,
       ``kn_fs_bench.writes_held_responses.miss_beside_write``
   * - ``writes_beside_refused_miss``
     - DRAM takes no read address for 1,000 cycles, so the bucket read queue fills and eight
       misses sent then wait, few enough that the cache's miss queue never fills. Meanwhile
       eight flows hold every way of one cache set, a ninth flow of the set runs from its fill
       and retires ``write``, eight cached flows retire ``delete``, eight ``NOT_FOUND`` flows
       retire ``insert``, and a poison write is offered 100 cycles before the reads are let go.
     - Each kind is offered in a cycle in which a miss waits, and no miss is taken then. The
       inserts are refused until the reads are let go. The ninth flow's line is written through,
       every delete writes its slot once, every insert its entry line and slot once, the poison
       write its line and flag byte once, and every flow then reads as the reference gives.
     - Every write kind beside a waiting miss
     - Pass. Inserts were refused in 397 cycles beside the waiting miss.
     - ``kn_fs_bench.writes_beside_refused_miss.line_write_beside_miss``,
       ``kn_fs_bench.writes_beside_refused_miss.insert_write_beside_miss``,
       ``kn_fs_bench.writes_beside_refused_miss.delete_write_beside_miss``,
       ``kn_fs_bench.writes_beside_refused_miss.poison_write_beside_miss``,
       ``kn_fs_bench.writes_beside_refused_miss.insert_write_taken_after_refusal``
   * - ``writes_after_reset``
     - A poison write is held valid through 8 cycles of reset and offered again from the first
       cycle after it, beside twelve flows of its cache set that retire ``write``, a stored flow
       that retires ``delete`` and a new flow that retires ``insert``. Then DRAM answers writes
       after 1,500 cycles, 40 SYNs of one cache set run until a line write is refused, and the
       block is reset with the write buffer full, followed by a poison write and the SYNs' flows
       from the first cycle. Last, a poison write of a stored key is offered from the first
       cycle in which ``flk_init_busy`` is high.
     - No poison write is taken in reset or while ``flk_init_busy`` is high. After each reset
       the poison write is taken and stored with its flag, the flow reads ``POISONED``, and every
       line write, insert and delete lands as the reference gives. The poison write offered
       during table initialization finds no entry, and the walk's zero lines are the only
       writes.
     - Reset and table initialization on the write channel
     - Pass. Each poison write offered from the first cycle after a reset was taken one cycle
       later, and the one offered during table initialization in the first cycle after it.
     - ``kn_fs_bench.writes_after_reset.poison_write_taken``,
       ``kn_fs_bench.writes_after_reset.poison_write_offered_in_init``
   * - ``poison_races_lookup``
     - Fourteen rounds, each on a new cache set. A stored flow is written dirty beside a clean
       flow of its set, two bits of its tag word are flipped, and a scrub read of the set is
       offered while two packets of the flow and one of its set mate are sent from 40 cycles
       before to 8 cycles after it, so the flow's lookup reaches the cache from 35 cycles before
       the scrub read to 13 cycles after it.
     - Exactly one poison write is sent in each round and its line reaches AXI once with the
       poison bit, followed by the flag byte. The flow's first packet is ``POISONED`` with the
       written state and retires ``relearn``, its second packet hits the relearned line, the set
       mate hits, and the tag row is counted once in ``ECC_UNCORRECTED`` for each read that
       found it (one or two).
     - Poison write racing a lookup of the same key
     - Pass
     - ``kn_fs_bench.poison_races_lookup.scrub_before_lookup``,
       ``kn_fs_bench.poison_races_lookup.lookup_before_scrub``,
       ``kn_fs_bench.poison_races_lookup.lookup_near_scrub``,
       ``kn_fs_bench.poison_races_lookup.poison_done``

Counters
--------

``counters`` runs one step at a time and drains after each, then compares the events of the
step with the table. A dash means that the specification leaves the count open.

.. list-table::
   :header-rows: 1

   * - Step
     - Hits
     - Misses
     - Inserts
     - Deletes
     - Table full
     - Lookup error
     - AXI errors
   * - First packet of a stored flow
     - 0
     - 1
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Second packet of that flow
     - 1
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - SYN auto-inserted
     - 0
     - 1
     - 1
     - 0
     - 0
     - 0
     - 0
   * - Its next packet retires ``delete``
     - 1
     - 0
     - 0
     - 1
     - 0
     - 0
     - 0
   * - SYN into a full bucket
     - 0
     - 1
     - 0
     - 0
     - 1
     - 0
     - 0
   * - Bucket read with SLVERR
     - 0
     - 1
     - 0
     - 0
     - 0
     - 1
     - 1
   * - ``NOT_FOUND`` packet retires ``insert``
     - 0
     - \-
     - 1
     - 0
     - 0
     - 0
     - 0
   * - Next packet of that flow
     - 1
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0

``ECC_CORRECTED`` and ``ECC_UNCORRECTED`` must stay at zero in every step.

Open failures
-------------

.. list-table::
   :header-rows: 1

   * - Case
     - Input
     - Expected
     - Seen
   * - ``insert_rate``
     - 2,000 SYNs of new flows at line rate, DRAM writes answered after 173 cycles
     - One insert per 3.86 cycles
     - One insert per 5.79 cycles (99.4 Mpps). Each write holds a write-buffer entry until its
       B response, each insert costs 2.00 writes, and the 64 entries are full
