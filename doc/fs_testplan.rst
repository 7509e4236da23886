Flow-state test plan
====================

The flow-state testbench runs ``kn_dsp``, ``kn_fsc`` and ``kn_flk`` together on Verilator,
connected by name over the flow-state path. The C++ bench plays every neighbour of the three
units: the parser (it takes free contexts and presents parsed packets with their fields, key,
hash and descriptor), the cluster of 64 threads (it checks each dispatch, holds the thread for a
programmed delay and sends the two retire beats), the reorder buffer (it checks every record),
``kn_csr`` (the ``cfg_*`` inputs) and the DRAM, through the AXI4 slave model of the system
testbench with its latency, out-of-order returns, backpressure and error injection.

You run the reference self-test with ``make test-fs-model`` and the testbench with
``make test-fs``. Both build under ``build/fs`` and accept ``RTL_DIR``. One case runs alone with
``build/fs/obj/Vkn_fs_tb --case=NAME``.

Reference
---------

The reference is written from the interface specification (Flow state, Dispositions, I/O bank
and Errors) and does not model the cache. It keeps the flow table as the specification defines
it: for every flow, whether its entry exists and its newest line. When a dispatch is seen, the
reference lists every status and line (bank words 16 to 31) that the specification allows for
that packet, given the retires of the packets before it in its flow, and the dispatch must match
one of them. The packet's own lookup effects are then applied (the last-seen stamp, an
auto-insert). At each retire the disposition is applied to the flow as the retire bus carried it.

Some outcomes depend on timing that the specification leaves free, and the reference allows
each of them:

* ``ALIAS`` with the newest line of any live flow that shares bits 40:0 of the hash;
* ``LOOKUP_ERROR`` when a read of the flow's bucket or of any entry of that bucket is set to
  return an error;
* ``NEW`` or ``TABLE_FULL`` when inserts or deletes in the same bucket are still in flight;
* a stamp of zero or of the packet itself in bank word 27 for ``NEW``.

Every other field is exact, so word 27 must hold the stamp as it was before the packet's lookup.
A dispatch that differs from an allowed line only in word 27 is reported as an error, and the
run then follows it so that later packets are still checked.

After a run drains, the DRAM table is checked: every live flow owns exactly one valid slot in its
bucket, with its signature, whose entry line holds its key and equals one of the versions the
flow went through (lines still dirty in the cache need not have been written back). A valid slot
that no live flow owns is an error.

The bench also checks, for every packet:

* bank words 0 to 15 equal the parser's fields, with the status filled in;
* the entry address is the ``DISPATCH`` row of the packet's class;
* the dispatch goes to a free thread, with beat 1 in the cycle after beat 0;
* exactly one reorder record, after the retire, with the descriptor, the header information, the
  result words, bank words 8 to 23 at retire as edits, and the punt reason (0x80 plus the fault
  code after a kill, 0xC0 plus the code for a malformed punt);
* malformed packets with the drop or punt action get their record without a dispatch.

At the end of every case all 256 contexts must be back in the pool, every thread free and no
packet without its record. A case fails on any error, on a stall of 20,000 cycles without
progress, or at its cycle limit.

Cases
-----

Each protocol-model counterexample (the rumur models with one fix switched off) has a directed
case, and so does each serious design review finding that these units own.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
     - Covers
     - Status
   * - ``smoke``
     - One flow: SYN inserted, then six packets that each see the previous write or discard
     - Flow order
     - Pass
   * - ``dr1_adjacent_retire``
     - A new packet of a flow reaches the dispatcher from 6 cycles before to 6 cycles after the
       retire that frees the flow's lock, and it and the next packet see the retired line
     - DR-1, model fix DR1
     - Fail: word 27
   * - ``dr2_write_discard_read``
     - Write, then a waiter that discards or is killed, then a read sees the write
     - DR-2, model fix DR2
     - Fail: aging class after a kill
   * - ``dr3_delete_waiters``
     - Delete with a plain waiter (``NOT_FOUND``) and with a SYN waiter (``NEW``), then a hit
     - DR-3, R-4, model fixes DR3 and RELOOKUP
     - Fail: word 27
   * - ``dr4_evicted_reinstall``
     - A dirty line is evicted by twelve flows of its set while the DRAM write takes 3,000
       cycles, the flow comes back, is updated, and later packets see the update
     - DR-4, eviction in flight, model fix DR4
     - Fail: word 27
   * - ``dr7_bucket_inserts``
     - Nine SYNs into one bucket, four times, with 4-cycle writes and up to 473-cycle reads:
       exactly eight ``NEW`` and one ``TABLE_FULL``, distinct slots in DRAM
     - DR-7, model fixes DR7 and CLAIM_VISIBLE
     - Pass
   * - ``dr12_pinned_set``
     - Eight flows of one cache set hold their locks, a ninth misses and a tenth inserts, a
       waiter follows, then every flow is read again
     - DR-12, model fix DR12
     - Fail: insert into a pinned set lost
   * - ``r5_lock_twins``
     - Two flows with equal hash bits 40:0 (solved from the CRC): the twin waiter never gets
       ``HIT`` with the other flow's line, and the first flow's line is unchanged by it
     - R-5, model fix KEY_COMPARE
     - Fail: alias retire changes class
   * - ``table_full``
     - A SYN into a full bucket gets ``TABLE_FULL``, its insert retire leaves no entry, and after
       a delete the next SYN is inserted
     - Full bucket on insert
     - Fail: word 27
   * - ``fault_retire``
     - Two killed packets leave the state as it was and are punted with their fault codes
     - Thread kill
     - Fail: aging class after a kill
   * - ``lookup_error``
     - SLVERR on a bucket read and on an entry read gives ``LOOKUP_ERROR``, the retire acts as
       discard, and the next packet looks up again
     - DRAM read error
     - Fail: word 27
   * - ``malformed_no_flow``
     - Packets without a key, and the no-flow, drop and punt actions, in two configurations
     - Malformed actions, ``NO_FLOW``
     - Pass
   * - ``poison_relearn``
     - A poisoned entry gives ``POISONED``, a write keeps the poison, a relearn clears it
     - Poison
     - Fail: word 27
   * - ``delete_races``
     - A fresh insert deleted before its entry line lands, and a slot freed by a pending delete
       claimed again, with 1,500-cycle writes
     - Model fixes DELETE_CLAIM and DELETE_HOLD
     - Pass
   * - ``random_few_flows``
     - 1,500 packets over 8 flows, random dispositions, 3% kills, delays up to 300 cycles,
       DRAM jitter and stalls on every channel
     - Flow order under load
     - Fail
   * - ``random_many_flows``
     - 12,000 packets over 6,000 flows, more than the cache holds
     - Cache pressure
     - Fail: hang
   * - ``reset_mid_traffic``
     - 3,000 packets over 200 flows with a reset in the middle; the reference restarts from the
       DRAM table and traffic continues
     - Reset under traffic
     - Fail
   * - ``perf_all_miss``
     - 6,000 stored flows, one packet each, every lookup missing at 173 cycles; reports lookups
       per cycle, peak outstanding reads and peak open writes, and requires at least one lookup
       per 7.67 cycles (75 Mpps)
     - Target (b)
     - Fail: hang

Model fix DR9 (a reissued packet keeps its lock) is not covered, because the bench does not yet
play an engine failure.

Open failures
-------------

.. list-table::
   :header-rows: 1

   * - Failure
     - Seen in
   * - Bank word 27 holds the packet's own stamp instead of the stamp before its lookup
     - Every case with a hit
   * - A kill stores the aging class from the ``done`` operand (zero) instead of leaving the line
       as it was
     - ``fault_retire``, ``dr2_write_discard_read``
   * - The retire of an ``ALIAS`` packet changes the other flow's aging class
     - ``r5_lock_twins``
   * - An ``insert`` retire of a flow inserted into a fully pinned set is lost, and the next packet
       sees zero state
     - ``dr12_pinned_set``
   * - With 128 reads outstanding ``m_axi_rready`` stays low and every lookup stops
     - ``random_many_flows``, ``perf_all_miss``
