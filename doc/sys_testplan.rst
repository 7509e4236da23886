System test plan
================

The system testbench runs the whole block (``kn_top``) on Verilator against models of the
MAC, the host and the flow-table DRAM, and compares every output with a transaction-level
reference model. The reference model and the tests are written from the interface
specification alone. Where the two disagree, the specification decides which one is fixed.

Harness
-------

Each case runs in its own process with its own simulation context, so it starts at time zero
from random initial state, and an assertion that stops the simulation ends only that case.
``rst_n`` falls before the first clock edge and is held low for 16 cycles. Every unit checker in
``dv/sva`` whose module is listed in ``rtl/kn_top.f`` is compiled in, together with the common
checkers and the top-level port checker.

Each case resets the block, brings it up the way software would, sends the frames of one pcap
on the MAC receive stream (and, in one case, on the inject stream), and waits until every
predicted output has been seen. The block is then left to drain, and its counters, its
flow table in DRAM and its meters are read back and compared with the model.

.. list-table:: Harness parts
   :header-rows: 1

   * - Part
     - File
     - What it does
   * - MAC model
     - ``dv/sys/kn_sys_models.cpp``
     - Sends frames at a set fraction of 100 Gb/s (FCS, preamble and gap counted, so 60-byte
       frames at full load are 148.8 Mpps) with the first-beat time in ``tuser``. It flags any
       cycle in which receive is backpressured after initialization. It receives the transmit
       stream with random or burst backpressure, checks ``tkeep``, ``tuser`` and the hold rule,
       and writes the frames to ``build/sys/run/<case>.mac.pcap``.
   * - Host model
     - ``dv/sys/kn_sys_models.cpp``
     - Injects frames, and receives the punt stream with backpressure into ``<case>.host.pcap``.
   * - DRAM model
     - ``dv/sys/kn_sys_models.cpp``
     - AXI4 slave over a sparse byte-addressed memory. Reads take their data when they are
       accepted and return after 173 cycles plus an optional random jitter, in any order across
       IDs. Write responses are independent of reads, so a read can return after later writes.
       Every channel can stall at random. SLVERR and DECERR are returned by 64-byte line or
       at a rate, or once on the next read or write of a chosen line. It checks single 64-byte
       INCR beats, aligned addresses, at most 128 reads outstanding, no ARID reused while
       outstanding, one AWID per line in flight and full strobes on entry lines.
   * - AXI4-Lite driver and bring-up
     - ``dv/sys/kn_bringup.cpp``
     - Reads ``ID``, waits for ``STATUS.INIT_DONE``, loads the microcode of ``kn_ucode.h``,
       the imem and dmem images through the broadcast windows and the dispatch table of the
       firmware build, sets the table registers, runs table initialization for tables of up to
       4,096 buckets, configures the meters, clears ``QUARANTINE`` and sets ``CTRL``.
   * - Reference model
     - ``dv/model/kn_ref_model.cpp``
     - Described below.
   * - Scoreboard
     - ``dv/sys/kn_scoreboard.cpp``
     - Compares the two output streams with the model, frame by frame and in order, and checks
       the counters and ``STATUS.DRAINED`` at the end. An output that a case has aborted is
       checked for the ``tuser`` error bit only.
   * - Traffic
     - ``dv/tests/cases/sys/gen_sys_traffic.py``
     - Builds the pcaps with scapy into ``build/sys/cases``.

Reference model
---------------

The model takes each frame in the order in which sequence numbers are given. It applies the
receive drops, runs the parser model for bank words 0 to 15, looks the flow up in its own copy
of the flow table, laid out in bytes exactly as the bucket and entry lines are in DRAM, and
fills words 16 to 31 from the entry line. It then runs the application C, built natively,
on that bank. The result words go through the editor model to give the output frames, and the
``done`` operand is applied to the table: insert in the lowest free slot, delete, write,
relearn, or the aging class and stamp alone. Meter calls run on the srTCM model with the
packet's ingress timestamp, in model order.

The model keeps three invariants and checks them again over its own records at the end of
every case:

* each packet has one sequence number and exactly one outcome (receive drop, malformed drop,
  hardware punt, or zero to two outputs from firmware);
* each packet of a flow sees the version of the flow's line that the previous packet left;
* meter tokens stay within their burst sizes, and the block's token counts, read back through
  the meter window, equal the model's exactly.

Where the specification leaves an outcome open, the model says so instead of guessing:

.. list-table:: Outcomes the model leaves open
   :header-rows: 1

   * - Situation
     - Handling
   * - A meter used by more than one flow, including meter 0 of ``NO_FLOW`` packets
     - The order of operations is free, so the scoreboard accepts the output of any color and
       the token counts and state of that meter are not compared.
   * - Two keys with equal hash bits 40:0 (``ALIAS``)
     - The packet is marked undecidable and the case fails. The traffic has none.
   * - A failing DRAM read on a flow that may be cached
     - Marked undecidable. The error cases fail only lines of flows that are not in the table.
   * - An ``insert`` disposition after ``TABLE_FULL`` or ``LOOKUP_ERROR``
     - Marked undecidable. The applications never do this.
   * - Entry lines in DRAM at the end
     - The cache is write-back, so the state, stamp and aging class may be any version the flow
       has held. The key and valid bit must be exact, and so must every bucket slot.
   * - ``OUT_DROPS``
     - Counted once for each packet that leaves no output on either stream.
   * - Punts missing from the host stream
     - Accepted only when ``PUNT_DROPS`` counts exactly as many.
   * - Order between the MAC and host streams
     - Not checked. The punt queue sits between the order restorer and the host port, so the
       two ports do not show release order. Each stream is checked in sequence order.
   * - The port field of ``tuser`` on the punt stream
     - Not checked.

The model is built with the native firmware objects and these libraries: the parser model,
the meter model, the editor model, and the native shim and image loader of the instruction-set
simulator.

Cases
-----

``make test-sys`` runs these cases. Each one passes only if every output matches, no output is
missing or extra, the counters agree, ``STATUS.DRAINED`` is set, no port breaks its protocol,
the flow table in DRAM agrees, and the meters read back exactly.

.. list-table:: System cases
   :header-rows: 1

   * - Case
     - Firmware
     - Traffic and conditions
     - Checks in particular
   * - ``fwd_clean``
     - ipv4_fwd
     - 300 frames at 60% load: routed, unrouted and expiring IPv4, VLAN-tagged, IPv6, ARP, 60 to
       4,054 bytes
     - MAC rewrite, TTL decrement and checksum update, punt reasons 1 and 2
   * - ``fwd_backpressure``
     - ipv4_fwd
     - As above, with 30% transmit and punt backpressure in bursts of 20, and DRAM jitter and
       stalls
     - Order and hold rules under backpressure
   * - ``srtcm_clean``
     - srtcm
     - 480 frames on 32 IPv4 and IPv6 flows at 40% load, color-blind meters
     - Colors, DSCP remark, exact tokens
   * - ``srtcm_aware``
     - srtcm
     - Same frames, color-aware meters with a small CBS
     - Pre-colors from DSCP
   * - ``fw_tcp``
     - firewall
     - 12 interleaved TCP sessions (translated, inside to inside, FIN and RST endings), a refused
       outside SYN, stray data, a repeated SYN, and UDP, ICMP, IPv6 and ARP
     - Auto-insert, delete, NAT rewrite, flow order
   * - ``fw_tcp_backpressure``
     - firewall
     - As above with 50% transmit backpressure in bursts of 50 and DRAM stalls
     - Two outputs and writes under backpressure
   * - ``fw_lookup_error``
     - firewall
     - Bucket reads of two flows that are not in the table return SLVERR
     - ``LOOKUP_ERROR`` status, punt reason 3, ``AXI_ERRORS``
   * - ``fw_inject``
     - firewall
     - Every third frame comes from the host, with a 200-cycle gap after it
     - Inject path, host port 15, ``INJECT_FRAMES``
   * - ``watchdog_fwd``
     - ipv4_fwd
     - ``WATCHDOG`` of 1
     - Every packet punted unmodified with reason 0x81, ``THREAD_FAULTS``
   * - ``malformed``
     - ipv4_fwd
     - Malformed headers, bad IPv4 and L4 checksums, truncated frames, a runt and an oversize
       frame, between clean frames, with drop, punt and no-flow actions set for some codes
     - Malformed actions, punt reason 0xC0 + code, receive drop counters
   * - ``table_full``
     - firewall
     - One bucket, ten SYNs, then data, an RST and, 3,000 cycles later, a new SYN. The pause
       lets the delete complete, because an insert only reuses a slot whose delete has
       completed and the two frames belong to different flows.
     - ``TABLE_FULL`` twice, the freed slot reused
   * - ``target_c_hits``, ``target_c_mixed``, ``target_c_spread``
     - firewall
     - 64-byte frames at 80% load: all hits after a warm-up, hits behind bursts of 64 new
       flows, or the shape of the target (a) traffic. The warm-ups (the first 512 frames of
       ``target_c_hits``, 256 of them SYNs, and the 1,024 SYNs that open ``target_c_spread``)
       are offered at 10% load, below the rate at which the block inserts new flows.
     - Target (c)
   * - ``target_b``
     - firewall
     - 4,000 64-byte frames at 51% load (75.9 Mpps), each of a flow preloaded into DRAM and
       never cached
     - Target (b)
   * - ``reset_mid_traffic``
     - ipv4_fwd
     - Reset 600 cycles into traffic at 80% load, an ID read in the first cycle after reset
       ends, then ``fwd_clean`` in full on the same block
     - Ports quiet in reset, ``RX_ENABLE`` clear and ``QUARANTINE`` all ones after it

Recovery cases
--------------

The recovery cases inject one kind of error each and compare every output with the model, as
the cases above do. They run in ``make test-sys`` from ``dv/sys/kn_sys_recovery.cpp``. Errors
are injected from the testbench only: bits of a stored row are flipped in the RAM models
through the simulation's scope table, the DRAM model answers SLVERR or DECERR on the next read
or write of a chosen line, and the firmware hangs on a marked packet. Nothing in the RTL
serves the injection.

The cases run the recovery firmware (``dv/tests/cases/sys/recovery_fw.c``), so that the state
each packet saw is visible at the port. For every TCP or UDP packet with a flow, it counts the
flow's packets in state word 0, meters the packet on a meter chosen from the key, counts the
color, and sends the packet to the MAC with the new count, the lookup status and the color
written into the destination MAC. It inserts a flow that is not found, relearns a
``POISONED`` flow on a SYN and punts its other packets with reason 5, and punts
``LOOKUP_ERROR`` with reason 3. The IPv4 TTL marks special packets, because the TTL is not
part of the flow key: TTL 13 scribbles over the state words and spins until the watchdog
kills the thread, TTL 9 retires ``discard``, and TTL 7 emits a second output. The model runs
the same C natively and predicts the watchdog kill of a TTL 13 packet itself.

The flows come from two pools that ``gen_recovery_traffic.py`` builds with scapy: 4,096 flows
with six frames each (SYN, ACK, the three marked ACKs and a 354-byte ACK), and 8,192 more
flows with a SYN and an ACK. The flow hash is linear in the key, so the first pool puts
exactly eight flows in every cache set, and the second adds sixteen. A case picks its flows by
cache set or bucket from the hashes that the model computes.

Each case writes ``SCRUB_CTRL`` to 0 after reset, so that every ECC event comes from a read
that the case caused, and enables the interrupt causes of errors. If the block answers that
write with SLVERR, the case notes it and goes on with scrub at its reset setting. It injects between phases of
traffic, after every output of the phase has been seen, and tells the model what the
injection changed (a flow poisoned, one lookup failing, an output aborted). After the last
phase it reads the error log and the interrupt causes, and the common checks follow:
counters, ``STATUS.DRAINED``, the flow table in DRAM and the meter token counts. Counters
that depend on the injection (``ECC_CORRECTED``, ``ECC_UNCORRECTED``, ``PARITY``) are
compared with the growth that each case works out.

.. list-table:: Recovery cases
   :header-rows: 1

   * - Case
     - Injection
     - Checks in particular
   * - ``rec_watchdog_dirty``
     - Four flows each send a TTL 13 packet between ACKs, with the next ACK right behind it
       on the lock. Each flow's line is dirty.
     - Punt with reason 0x81 and the frame unmodified, the next packet sees the count from
       before the killed packet, ``THREAD_FAULTS``, one log entry per kill with the killed
       packet's sequence number, cause bit 3
   * - ``rec_data_uncorrectable``, ``rec_data_uncorrectable_key``
     - Two bits of one codeword of a dirty line, in the state words or in the key, while two
       other flows of the set hold lines
     - The flow's packets punted with reason 5 (``POISONED``) until a SYN relearns it, and
       then counted from 1,000. The other flows unaffected. ``ECC_UNCORRECTED`` logged by the
       cache, cause bit 1
   * - ``rec_tag_uncorrectable``
     - Two bits of the tag codeword of a dirty line's way
     - As above, and the flow's slot in DRAM may carry the poison bit
   * - ``rec_parity_reissue``
     - One bit of the imem word after the ``meter`` instruction in engine 5, while 96 flows
       run at 50% load. The meters have a 300-byte burst and almost no refill, so a second
       charge changes later colors.
     - Outputs and colors as without the error, exact tokens, ``ENG_FAILED`` and
       ``QUARANTINE`` name engine 5 alone, one ``PARITY`` count and log entry for each
       thread that fetched the word, cause bit 2. The engine's imem is then reloaded through
       its own window, ``ENG_FAILED`` cleared, and traffic runs with every other engine
       quarantined.
   * - ``rec_full_pool_reissue``
     - One flow sends 260 ACKs at full line rate, so its waiters hold every context, and the
       first word of the TCP entry is then flipped in engines 0 to 14
     - Every packet leaves in order with its count, each failing engine is quarantined and
       logged, engine 15 stays in service
   * - ``rec_pinned_set``
     - The eight lock holders of one set hang until the watchdog kills them while a ninth flow
       of the set is auto-inserted and sends more packets
     - The new flow counts on from its first packet, and each killed flow's next packet sees
       the count from before its kill
   * - ``rec_dram_read_error``
     - The first bucket read of two flows (SLVERR, DECERR) and the first entry read of two
       more, each flow in a bucket of its own and preloaded
     - ``LOOKUP_ERROR`` punts for the first packet only, the next packet found; four read
       errors logged, cause bit 4
   * - ``rec_dram_write_error``
     - SLVERR on the write-back of a dirty line, evicted by sixteen set-mates
     - The flow punted as ``POISONED`` until a SYN relearns it, one write error logged, the
       block drained at the end
   * - ``rec_ecc_pbuf``
     - One bit of a cell row, of the link read with it, of the walk link and of a free-list
       entry just ahead of allocation
     - Outputs unchanged, ``ECC_CORRECTED`` grows by exactly one and one event is logged by
       the packet buffer for each, the cell row and its link rewritten
   * - ``rec_ecc_cache``
     - One bit of a line's tag codeword, data row, class row and stamp row. The stamp is read
       only at eviction, so set-mates evict the line.
     - As above for the cache, the tag and data rows rewritten
   * - ``rec_ecc_meter``
     - One bit of a meter row
     - As above for the meter unit, exact tokens
   * - ``rec_pbuf_uncorrectable``
     - Two bits of the header cell of a 60-byte frame and of the second cell of a 354-byte
       frame
     - Each frame leaves with the ``tuser`` error bit and counts in ``TX_ABORTED`` and
       ``ECC_UNCORRECTED``, then 800 frames of three cells run over the whole buffer without
       a receive drop
   * - ``rec_random_mix``
     - 1,200 packets of 48 preloaded flows at 50% load with DRAM jitter, on a fixed seed: one
       packet in 100 hangs, and the first lookups of ten flows fail on a bucket or entry read
       with SLVERR or DECERR
     - Every output, one log entry for each kill and each read error, no lost log entry
   * - ``rec_evict_in_flight``
     - Three rounds of eight misses of a flow's set-mates while the flow is idle, each followed
       by one packet of the flow after 60, 75 or 90 hits of other flows, about when the
       eviction's write is in flight, with DRAM jitter and stalls
     - Every count in order, and the flow's line written back at least once
   * - ``rec_bucket_full``
     - Ten SYNs and an ACK of eleven flows of one bucket
     - ``TABLE_FULL`` for auto-insert and for the ``insert`` retire of a flow not found
   * - ``rec_two_outputs_backpressure``
     - TTL 7 packets with two outputs each, under 50% MAC and 30% host backpressure
     - Both outputs in order

Where the specification leaves a detail open, the cases take this reading:

* A double-bit data error is counted once for each read that finds it, and the case accepts
  any count of at least one.
* Every corrected error is logged, in the stamp and class rows too, because the interface
  specification logs each event.
* After a relearn the slot's poison bit in DRAM is not compared, because the specification
  does not say when a poisoned slot is written back clean.
* An imem parity error may be reported by every thread of the engine that fetched the word
  before the quarantine took effect.
* An answer from the meter journal counts in ``METER_OPS`` (as the meter unit's guide says),
  while the model charges each call once. After an engine failure the case accepts up to
  four packets' calls more than the model counts and adds them to the model.

The block exposes no free count of cells, contexts, locks or read slots at the ports. The
cases check ``STATUS.DRAINED``, which covers contexts, threads, reorder slots, fetches, writes
and reads. For cells, every recovery case reads the free-list ring of the packet buffer
through the RAM model at the end: with every cell free, the ring rows hold each cell index
once (the free entries, and the cells of the allocation buffer in the rows they were read
from). The case first checks that the ring reads as cells 0 to 2,047 when traffic starts,
which confirms that the index sits in the low 11 bits of a row. Locks and read slots are not
checked beyond ``STATUS.DRAINED``.

Translated-flow cases
---------------------

The translated-flow cases (``dv/sys/kn_sys_nat.cpp``) run the firewall with partner commands
on in the model. Their traffic comes from ``gen_nat_traffic.py`` as a pcap and a step file per
case. A step names its stream, the frame whose outputs must all have left the block before it
is sent, a wait after that, and the frame whose first output gives its destination. The
testbench sends the streams round-robin at the case's load, and a frame of one side of a
session waits until the other side's previous frame has left, so every packet of a partner key
arrives after the packet whose retire made the command. A server frame of a source-translated
session is addressed to the source address and port of the model's output for the session's
SYN, with its checksums recomputed.

Each case also checks the model's outputs against the sessions, independently of the entry
index: every forwarded reply goes to the address and port that its session's SYN came from,
every forwarded client frame leaves with its SYN's translated tuple, and, where marked below,
no two sessions share a tuple. ``PAIR_FAILED`` and the ``KN_EV_PAIR_FAILED`` log entries
(sequence number and bucket) must match the model's failed pairs, and tshark must find every
checksum of the transmitted pcap good.

.. list-table:: Translated-flow cases
   :header-rows: 1

   * - Case
     - Traffic and conditions
     - Checks in particular
   * - ``nat_model``
     - Hand-made partner commands through the model with a test program (insert, replace, a
       pair onto an original-direction entry, without a result word and into a full bucket,
       unpairs with equal and differing markers), then the traffic of the five cases below
       through the model alone, stream by stream, with every reply addressed from the model's
       own output
     - The session checks above, two failed pairs in ``nat_full_bucket``, one tuple for both
       connections of ``nat_reuse``, and kills before any meter call and without pairs
       under the chosen ``WATCHDOG``
   * - ``nat_sessions``
     - 16 source-translated sessions, 4 to the published service and 4 between inside hosts,
       ended by a FIN from either side first or an RST from either side, among 900 background
       frames at full line rate, in a table of 1,024 buckets
     - Pairs, second pairs at FIN, unpairs from both entries, replies translated back, distinct
       tuples
   * - ``nat_full_bucket``
     - One bucket: an inside server's connection whose key is then the pair key of a connection
       to the published service, two more connections, a pair into the full bucket and a SYN
       that finds it full
     - Two failed pairs (an original-direction entry and a full bucket), ``TABLE_FULL``
   * - ``nat_reuse``
     - One bucket: a connection ends by RST, and 3,000 cycles later another inside host opens one
       to the same server
     - Same slot and translated tuple, new reply entry, reply reaches the second host
   * - ``nat_watchdog``
     - 12 sessions with ``WATCHDOG`` chosen from a dry run on the instruction-set simulator, so
       that every packet with a pair is killed before its meter call and every other
       packet runs, then the same sessions under the reset limit
     - Killed SYNs punted with reason 0x81 and no pair, entries left with zero state, then
       opened by the repeated SYNs
   * - ``nat_parity``
     - 24 sessions after the imem words that store bank word 22 (run only by a pair) are
       flipped in engines 0 to 3
     - Reissued pairs made at their own retire, ``ENG_FAILED``, ``PARITY``, journaled meter
       answers

Where the specification leaves a detail of partner commands open, the model takes this
reading:

* A ``pair`` whose insert finds the bucket full counts in ``TABLE_FULL`` as well as in
  ``PAIR_FAILED``, because ``TABLE_FULL`` counts every insert that found its bucket full.
* A partner command that leaves an entry unchanged may refresh its last-seen stamp with its
  lookup, so the table check accepts both stamps.
* A ``pair`` that meets a poisoned entry without the reply marker fails. The interface
  specification lets a ``pair`` replace only reply entries, while the architecture's command
  retire relearns any ``POISONED`` key. No case meets this.
* The model takes the lowest free slot of a bucket, so its entry index, and with it the
  translated tuple, equals the block's unless an insert meets a delete in its bucket whose slot
  write is still pending. ``nat_reuse`` waits 3,000 cycles after its RST for that reason, and
  the session checks do not depend on the index.

The model decides which packets the watchdog kills by running each one on the instruction-set
simulator with the case's limit. The parity case uses the RAM backdoor of the recovery cases.
The recovery harness itself loads the recovery firmware from its own folder, so these cases
build their own runs.

Targets
-------

The targets are measured by the cases below. They are run by ``make test-sys-targets``, which is
not in the test list because (a) alone sends 210,000 frames. ``make test-sys`` runs every other
case in five to seven minutes.

Receive is never backpressured, so frames beyond what the block sustains are dropped as
``NO_CELL``. The model cannot predict which frames those are, so every target run offers its
traffic at or below the rate to be shown, and any receive drop fails the case. To find where a
target stops holding, run one case at another load, for example
``Vkn_top --case target_b --load 0.7`` (load is a fraction of 148.8 Mpps at 64 bytes).

.. list-table:: Target measurements
   :header-rows: 1

   * - Target
     - Traffic
     - Measurement and pass rule
   * - (a) 148.8 Mpps, 95% hits
     - 10,000 firewall TCP flows between inside hosts, each a SYN and then ACKs of 64 bytes, in
       1,024 slots visited in one fixed random order, so a flow's frames are exactly 1,024
       frames apart. A slot opens its next flow with a SYN in the round after its flow's last
       ACK. The first flows get 11 to 30 ACKs, so flows end and SYNs arrive in every round
       (one frame in 21), and once all 10,000 flows are open a slot goes on with its flow
       until 200,944 ACKs have been sent. The first round (1,024 SYNs) is the warm-up at 10%
       load, and the other 209,920 frames are offered at full load. ``target_a_bursts`` sends
       the same flows with every slot opened in the same round, so 1,024 SYNs arrive back to
       back every 21 rounds.
     - No receive drop, every output as the model says, output rate over the middle 90% of
       MAC frames at least 148.8 Mpps, and ``CACHE_HITS / (CACHE_HITS + CACHE_MISSES)`` over
       the run at least 0.95. The report also gives the hit rate after the warm-up from the
       counter events and the engines' retired instructions per packet.
   * - (b) 75 Mpps, all misses
     - 4,000 ACKs of 64 bytes, each of its own established flow written into DRAM before
       traffic, at 51% load
     - Output rate at least 75 Mpps with no frame lost
   * - (c) 700 cycles
     - 256 flows of 16 ACKs after their SYNs (``target_c_hits``), 512 flows of 8 ACKs opened
       64 at a time (``target_c_mixed``), or 3,000 flows in the shape of the target (a)
       traffic (``target_c_spread``), at 80% load
     - Largest first-beat to first-beat latency of a packet whose lookup hit, at most 700
       cycles, with no receive drop. The report splits each hit's cycles into stages
       (receive, parse, lock and lookup, ready list, thread, reorder, edit and transmit).
   * - (d) 2,000 cycles
     - 256 preloaded flows of the recovery firmware, one ACK each at 30% load to bring them on
       chip, then 4,000 ACKs of 64 bytes in rounds over the flows at full line rate. One error
       is injected 1,500 frames into the measured traffic (see below).
     - Recovery time as defined below, at most 2,000 cycles, and the output at full rate
       before the injection

Every target case also prints the mean and peak occupancy of the receive cells, parser,
contexts, lock table, cache commands, fetch queue, read slots, write buffer, ready list,
threads, reorder buffer, sequence numbers in flight and editor input, and the cycles in
which each held up the unit before it (for the receive cells, the frames dropped, and for
the reorder buffer, the cycles with 512 sequence numbers in flight). A bound probe (``dv/sva/kn_sys_perf_probe.sv``) reads them from inside
the block, so the block has no ports for them. Set ``KN_PERF_TRACE=first:last`` to list the
stage cycles of those packets.

Target (d) is measured for each kind of error by its own case, ``target_d_<kind>``, which
``make test-sys-recovery-targets`` runs and ``make test-sys-targets`` runs with the others.

.. list-table:: Target (d) injections
   :header-rows: 1

   * - Case
     - Injection, and the cycle taken as the injection
   * - ``target_d_watchdog``
     - The frame is the TTL 13 packet of its flow, and the cycle is when its last beat is sent
   * - ``target_d_ecc_corrected``
     - One bit of the tag row of the set of a flow about to be looked up
   * - ``target_d_ecc_uncorrected``
     - Two bits of the state codeword in every way of the set of a flow that is alone in its
       set, once its last packet has left. Its later packets are punted as ``POISONED``.
   * - ``target_d_parity``
     - One bit of the imem word after ``meter`` in engine 3
   * - ``target_d_dram_read``
     - The frame is the first packet of a flow that is only in DRAM, and its bucket read
       answers SLVERR. The cycle is when the error response is taken.
   * - ``target_d_dram_write``
     - Ten frames, eight apart, are the first packets of ten flows of one cache set that is
       only in DRAM, so their fills evict each other, and the first write-back of each of
       their lines answers SLVERR. The cycle is when the first error response is taken.

The output of the block is every frame on the MAC and punt streams, in the order of the
cycles in which their last beats are taken. A window is 64 consecutive outputs, and it is at
full rate when it spans at most 63 offered frame intervals divided by 0.95, that is, at least
95% of the offered rate (3.864 cycles per frame at full line rate). The recovery time is the
time from the injection to the first output after it from which every later window is at full
rate, up to the last window of the run. The rate is at full rate again as soon as every window
from there on is. Windows that end before the injected frame or error arrives must all be at
full rate, counted from the 128th output after the warm-up, or the case fails because there is
nothing to recover to.

Self-test
---------

``make test-sysmodel`` checks the harness without the block. It runs in under a second and
needs no RTL.

.. list-table:: Self-test groups
   :header-rows: 1

   * - Group
     - Checks
   * - Streams
     - Beats and ``tkeep`` of 130- and 64-byte frames, reassembly under backpressure, ``tuser``
       time, a gap in ``tkeep`` flagged
   * - DRAM model
     - 128 reads outstanding and returned out of order with the written data, latency, byte
       strobes, read data fixed at acceptance, a write completing before an older read,
       SLVERR and DECERR by address and at a rate, and each protocol check made to fire
   * - srTCM
     - Six 1,000-byte packets on one meter (1 Gb/s, CBS 1,500, EBS 3,000) give green, three
       yellow, red and green after 125 us, with the token counts and state counters worked out
       by hand
   * - ipv4_fwd
     - Every IPv4 packet of ``fwd_clean`` against the route table typed in again, with the
       header checksum recomputed
   * - Firewall
     - Translated port and address of every outgoing SYN worked out by hand, with both
       checksums recomputed. The one-bucket case counted by hand (two ``TABLE_FULL``, nine
       inserts, one delete, 19 outputs), and a flipped state bit in DRAM found.
   * - Errors
     - Two lookup errors punted with reason 3, every packet killed at ``WATCHDOG`` 1
   * - Scoreboard
     - Clean outputs pass, and a changed byte and a missing frame each fail
   * - Flow state
     - Status, key and state words of every TCP and UDP packet agree with the engine
       verifier's flow table (``dv/iss``), which keeps flows in a map instead of DRAM lines
   * - Invariants
     - The model's invariants on every case, and no undecidable packet

It also compiles the testbench against a shell with the ports of ``kn_top``, so the testbench
keeps building before the top level exists.

Known failures
--------------

A case listed for ``test-sys`` or ``test-sys-targets`` in ``dv/known_failures.txt`` is reported
as a known failure and does not fail its target. A listed case that passes fails the target, so
that its line is removed.

Results
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Result
   * - ``test-sysmodel``
     - Passes.
   * - ``test-sys``
     - The cases that are not listed as known failures pass, and the listed recovery cases
       fail for their listed reasons (five to seven minutes). ``STATUS.DRAINED`` is set at the
       end of every case.
   * - ``test-sys-targets``
     - Target (a) passes: 148.8 Mpps out over the middle 90% of frames, no receive drop, every
       output as the model says, hit rate 0.953 over the run (0.957 after the warm-up) and 49.1
       firmware instructions per packet. ``target_a_bursts`` fails because receive drops frames
       behind each burst of 1,024 SYNs. Target (b) passes at 75.9 Mpps offered, and the block
       also keeps up with 104.2 Mpps (load 0.7) with nothing lost. It drops frames at 118.9 Mpps
       (load 0.8). Target (c) passes in ``target_c_hits`` (517 cycles at most, mean 308) and in
       ``target_c_spread`` (478 cycles at most, mean 368), and fails in ``target_c_mixed`` with a
       largest hit latency of 1,665 cycles (mean 1,330), where hits wait behind bursts of 64
       SYNs.

The recovery cases, run on their own with ``--case``, give the results below. A case listed
in the known-failure list fails for the reason given there.

.. list-table:: Recovery results
   :header-rows: 1

   * - Case
     - Result
   * - ``rec_watchdog_dirty``, ``rec_data_uncorrectable``, ``rec_tag_uncorrectable``,
       ``rec_pinned_set``, ``rec_random_mix``, ``rec_dram_read_error``, ``rec_dram_write_error``,
       ``rec_ecc_pbuf``, ``rec_ecc_meter``, ``rec_pbuf_uncorrectable``, ``rec_evict_in_flight``,
       ``rec_bucket_full``, ``rec_two_outputs_backpressure``
     - Pass
   * - ``rec_parity_reissue``, ``rec_full_pool_reissue``
     - Fail only in the commit-trace check, which compares a thread that the parity error
       stopped with the ISS. Outputs, state, meter colors and tokens, quarantine and log pass.
   * - ``rec_data_uncorrectable_key``
     - Fails: the packet after the error is dispatched ``ALIAS`` and passed unmodified
   * - ``rec_ecc_cache``
     - Fails: the stamp and class corrections are counted but not logged
   * - ``target_d_*`` at full line rate
     - Fails in every case before any error: the output runs at about 0.75 of the offered rate
       and about 450 outputs are missing

At 80% load (``--load 0.8``), where the block still keeps up with this traffic, the recovery
times are: watchdog 1,105 cycles, corrected ECC 8, uncorrected ECC 8, parity 390, DRAM read
error 5 and DRAM write error 6 cycles, and every case passes its other checks. That is not
the target's condition. At 90% load frames are lost before any error, as at full rate.

Not covered yet: aging and scrub at the top level, reset of the block during table initialization, and free counts of cells,
contexts, locks and read slots, which the block does not expose.
