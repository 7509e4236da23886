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
flow's packets in state word 0, meters the packet on the meter named by its source port (bits
13:0 of bank word 6, different for every pool flow), counts the color, and sends the packet to the MAC with the new count, the lookup status and the color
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
compared with the growth that each case works out. Last, every free-count register must
read its reset value from the register map: 2,048 cells, 256 contexts, 256 lock entries,
128 read slots, 64 threads and 512 order slots. ``FREE_THREADS`` counts the idle threads of
quarantined engines too, so it reads 64 after an engine has failed.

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
     - As above for the meter unit, exact tokens, and the log entry names the sequence
       number of the packet whose meter call found the error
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
   * - ``rec_scrub_fresh``
     - None. After 16 flows have run, scrub is enabled at one request per cycle for one
       whole pass, while most packet buffer cells have never been written since reset.
     - No ECC count and no log entry from any array

Where the specification leaves a detail open, the cases take this reading:

* A double-bit data error is counted once for each read that finds it, and the case accepts
  any count of at least one.
* Every corrected error is logged, in the stamp and class rows too, as the "Errors" table of
  the interface specification states for every SECDED array.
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

Aging and scrub cases
---------------------

The aging and scrub cases run in ``make test-sys`` from ``dv/sys/kn_sys_age.cpp``, on the
recovery firmware and the recovery pools, so that the echoed lookup status and count show
at the port whether a flow was still in the table. ``age_tcp_states`` runs the firewall on
the same pools. The aging cases make time run fast: the MAC source writes 4,096 ns per cycle
into the ``tuser`` timestamp, so the stamp (timestamp bits 51:20) steps every 256 cycles. The
table has 64 buckets unless the case says otherwise.

The model ages entries by the rule of "Stamps and aging": a flow is deleted when the current
stamp less its stored stamp exceeds ``AGE_TIMEOUT`` of its class. The specification does not
fix when the walk reaches a flow, so the cases compare only what it does fix. A flow whose
packets come within its timeout must stay, and every output of such a flow is compared with
the model. A flow that goes idle sends nothing until the case has made a quiet pass. In a
quiet pass no frame is sent, so the current stamp stands still, and the case waits until the
walk has read every bucket from 0 to 63 in order at the DRAM port after the last frame. It
then clears ``AGE_CTRL[31]``, requires ``STATUS.AGE_BUSY`` to fall within 20,000 cycles and no
table read in the 3,000 cycles after that, lets the model age every entry at that stamp, and
compares ``AGED`` and the whole table in DRAM with the model. A flow idle past its timeout is
then gone and every other flow is still there, whatever the walk's speed.

.. list-table:: Aging and scrub cases
   :header-rows: 1

   * - Case
     - Traffic and steps
     - Checks in particular
   * - ``age_expire``
     - Sixteen keepers send every 40 stamps. Sixteen flows go idle after two packets (class 2
       from the firmware), and 24 entries of classes 0 to 7 are written by software. Timeouts
       are 60 + 40c stamps for class c, the walk interval 16. A quiet pass after 200 stamps,
       two expired and two kept flows coming back with aging off, and a quiet pass 160 stamps
       later.
     - Classes 0 to 3 and the idle flows gone after the first pass and classes 4 to 7 kept,
       every flow but the keepers gone after the second. An expired flow comes back as
       ``NEW`` (a SYN) or ``NOT_FOUND``, a kept one hits with its count.
   * - ``age_tcp_states``
     - The firewall application, whose SYN leaves aging class 1 and whose ACK of an open
       connection leaves class 2. Twelve connections stay half-open, twelve are established
       and go idle, twelve keepers send every 40 stamps. Timeouts 40 stamps for class 1 and
       200 for class 2, a quiet pass after 120 stamps, then an ACK of an aged half-open
       connection, a new SYN of another and an ACK of an idle established one, and a quiet
       pass 220 stamps later.
     - The half-open connections are gone after the first pass and the established ones
       stay. The ACK of the aged connection is dropped, the SYN opens its connection again,
       and the established one is forwarded. After the second pass only the keepers stay.
   * - ``age_discard_evicted``
     - A table of 1,024 buckets. One flow in one of the first 32 buckets sends only
       ``discard`` packets (TTL 9), each followed by one packet of each of fourteen set-mates,
       every 8 stamps, with a timeout of 24 stamps. Aging starts 72 stamps after the flow's
       SYN, so only a stamp kept through the evictions keeps the flow, and runs for 64 stamps.
       A witness entry in the flow's bucket never sends, so each read of its line is a walk
       visit.
     - The flow hits to the end, at least half of its lookups read DRAM (its line left the
       cache), the walk visits its bucket, and ``AGED`` stays zero (review case R-2)
   * - ``age_race``
     - 32 entries of class 5 (timeout 20 stamps), each alone in its bucket and only in DRAM,
       pass their timeout while aging is off. With aging on at interval 1, each flow's one
       frame (SYN or ACK in turn) is sent 0 to 620 cycles after the walk reads its entry line.
     - Each output is the model's for one of the two orders: packet first, the flow hits and
       stays, or check first, the flow is deleted and the frame looks it up again, a SYN being
       auto-inserted as ``NEW`` (review case R-4). The model follows the order that the echoed
       status shows. Both orders must occur, and the quiet pass after them must agree. The case
       prints each frame's order and latency by delay.
   * - ``age_disable``
     - 40 flows, receive off, aging at interval 1 with timeouts that are never reached
     - ``CTRL.TABLE_INIT`` written while ``AGE_BUSY`` is set starts nothing and leaves the
       table. Clearing ``AGE_CTRL[31]`` lowers ``AGE_BUSY`` and the walk reads nothing more.
       Table initialization then runs and clears the table, and the walk resumes at the bucket
       after the last one it read. The flows' next packets find them gone.
   * - ``scrub_arrays``
     - 200 SYNs and 800 frames of three cells, so every cell row has been written. Scrub at
       interval 1 for two clean passes, then, with scrub off, one single-bit error planted
       through the RAM models in a cell row, a walk link, a free-list row, the tag codeword of
       one flow's way, the data row of another flow's line, and a meter row
     - The clean passes find nothing. Two passes later ``ECC_CORRECTED`` has grown by exactly
       six, every row is rewritten, and the log holds three corrected events of the packet
       buffer, two of the cache and one of the meters. A double-bit error planted in a free
       cell row just after a pass ends is counted once by the next pass, logged once with its
       row and sets cause bit 1. ``SCRUB_PASSES`` counts every pass waited for.
   * - ``scrub_fresh``
     - The same after a second reset during which every row of every SECDED array is filled
       with random bits, as at power-up, with scrub enabled right after table initialization
       and eight frames
     - As above. The clean passes find nothing, because the specification has you enable scrub
       after table initialization.
   * - ``scrub_cache_rows``
     - As ``scrub_arrays``, with single-bit errors in the stamp row and the class row of a line
       and in the tag codeword of a way that holds no line
     - As above for the three rows

Where the specification leaves a detail open, the cases take this reading:

* "Exceeds" is strictly greater, and a stored stamp newer than the current stamp is not idle.
* The current stamp follows the newest ingress timestamp, so it stands still while no frame
  arrives, and the first frame after a pause moves it on by the whole pause. The cases
  therefore restart aging only after the flows that must stay have sent again.
* A flow deleted by aging counts in both ``AGED`` and ``DELETES``.
* A scrub read of a meter goes through the meter's read-modify-write pipeline, so only the
  configuration codeword of the meter row is compared after the rewrite.

``make test-sys-targets`` also runs ``target_a_aging``: the target (a) case with aging at
interval 1 from reset and timeouts that the run never reaches. It has the checks of target (a)
and reports ``AGE_CHECKS`` per cycle over the traffic and the period of a walk over a full table
of 4,194,304 entries at that rate.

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
   * - (a) 148.8 Mpps, 95% hits, 48 instructions
     - 10,000 firewall TCP flows, each a SYN and then ACKs of 64 bytes, in 1,024 slots visited
       in one fixed random order, so a flow's frames are exactly 1,024 frames apart. A slot
       opens its next flow with a SYN in the round after its flow's last ACK. The first flows
       get 11 to 30 ACKs, so flows end and SYNs arrive in every round (one frame in 21), and
       once all 10,000 flows are open a slot goes on with its flow until 200,944 ACKs have
       been sent. The first round (1,024 SYNs) is the warm-up at 10% load, and the other
       209,920 frames are offered at full load. ``target_a_bursts`` sends the same flows with
       every slot opened in the same round, so 1,024 SYNs arrive back to back every 21 rounds.

       The flows mix the firewall's own work. In ``target_a`` one flow in 4 (2,500 flows)
       carries an AF class, AF11 to AF43 in turn, which the firewall meters and remarks, and
       the other flows run between inside hosts with DSCP 0. ``target_a_translated`` and
       ``target_a_bursts`` use a second mix: one flow in 40 (250 flows) goes from an inside
       host to an outside server of its own, so it is source-translated and its SYN pairs a
       reply entry, and one flow in 3 carries an AF class. On the ISS the firewall image takes
       43 instructions for a plain ACK, 53 for a translated one, 61 for a marked one and 71 for
       one that is both.
     - No receive drop, every output as the model says, output rate over the middle 90% of
       MAC frames at least 148.8 Mpps, ``CACHE_HITS / (CACHE_HITS + CACHE_MISSES)`` over
       the run at least 0.95, and the engines' retired instructions per packet after the
       warm-up at least 48. The report also gives the hit rate after the warm-up from the
       counter events.
   * - (b) 75 Mpps, all misses
     - 4,000 ACKs of 64 bytes, each of its own established flow written into DRAM before
       traffic, at 51% load
     - Output rate at least 75 Mpps with no frame lost
   * - (c) 700 cycles
     - 256 flows of 16 ACKs after their SYNs (``target_c_hits``), 512 flows of 8 ACKs opened
       64 at a time (``target_c_mixed``), or 3,000 flows between inside hosts in the shape of
       the target (a) traffic (``target_c_spread``), at 80% load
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
The traffic is 256 preloaded flows, warmed up at 30% load and then sent round robin as hits
at full line rate, 4,000 frames with the injection at the 1,500th. The recovery test program
takes 38 instructions for a hit, well inside the 61.8 issue slots that each thread has per
packet at line rate, so the block keeps up with the offered rate before the error. Each case
also prints the instructions per packet and the unit occupancy, and fails on any receive
drop.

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
       end of every case. With the aging and scrub cases the run gave 43 passed, 0 failed and
       two known failures (``rec_ecc_cache``, ``scrub_cache_rows``), in 12 minutes with
       ``KN_SYS_JOBS=3`` on a machine shared with other builds. The aging and scrub cases take
       18 to 58 seconds of processor time each.
   * - ``test-sys-targets``
     - Each case was run on its own with ``--targets --case``, three at a time on a machine
       shared with other builds. ``target_a`` passes: 148.8 Mpps out, no receive drop, every
       output as the model says, hit rate 0.953 and 48.4 instructions per packet after the
       warm-up. ``target_a_translated`` fails: the block gives 138.9 Mpps out with the threads
       all busy in 595,341 of 851,006 cycles and a mean of 151 packets on the ready list, so
       receive drops 6,907 frames and the outputs after them differ from the model. Its hit
       rate is 0.922 (14,981 misses where the SYNs and pairs account for about 10,250, so the
       ACKs of the 250 translated flows appear to miss nearly every time).
       ``target_a_bursts`` fails with 74.7 Mpps out and 8,733 frames dropped behind each burst
       of 1,024 SYNs. Target (b) passes at 75.9 Mpps (latency mean 624, maximum 632 cycles).
       Target (c) passes in ``target_c_hits`` (467 cycles at most, mean 280) and in
       ``target_c_spread`` (513 cycles at most, mean 380), and fails in ``target_c_mixed`` with
       a largest hit latency of 915 cycles (mean 490), where the first ACKs of new flows wait
       for the locks of SYNs that queue to be inserted.

The recovery cases, run on their own with ``--case``, give the results below. A case listed
in the known-failure list fails for the reason given there.

.. list-table:: Recovery results
   :header-rows: 1

   * - Case
     - Result
   * - Every ``rec_*`` case
     - Fails only because ``FREE_CONTEXTS``, ``FREE_LOCKS`` and ``FREE_READ_SLOTS`` read zero,
       since the dispatcher and flow lookup do not drive their counts yet. ``FREE_CELLS``,
       ``FREE_THREADS`` and ``FREE_ORDER_SLOTS`` read their reset values in every case, and
       every other check passes, except in ``rec_ecc_cache`` below.
   * - ``rec_ecc_cache``
     - Also fails because the stamp and class corrections are counted but not logged
   * - ``rec_ecc_meter``
     - The meter's log entry names sequence number 2, that of the packet whose meter call
       corrected the row
   * - ``rec_scrub_fresh``
     - One scrub pass in 33,180 cycles, no ECC count and no log entry
   * - ``target_d_*`` at full line rate
     - Pass. Back at full rate after: watchdog 1,106 cycles, corrected ECC 2, uncorrected ECC
       2, parity 319, DRAM read error 0 and DRAM write error 0 cycles. Every window before the
       error runs at 0.98 of the offered rate or faster, and the output rate over the run is
       148.0 to 148.4 Mpps at 38.0 to 38.1 instructions per packet.

The aging and scrub cases, run on their own with ``--case`` on the design of this tree, give
the results below.

.. list-table:: Aging and scrub results
   :header-rows: 1

   * - Case
     - Result
   * - ``age_expire``
     - Pass. The first quiet pass ages out 28 flows (the 16 idle flows and classes 0 to 3) and
       keeps the 16 keepers and classes 4 to 7, the second ages out the other 15. A walk of the
       64 buckets at interval 16 took 20,399 to 27,427 cycles.
   * - ``age_tcp_states``
     - Pass. The first pass ages out the 12 half-open connections and keeps 24 connections of
       class 2, the second ages out the other 13 (the idle established ones and the reopened
       one) and keeps the 12 keepers.
   * - ``age_discard_evicted``
     - Pass. The flow's lookups read DRAM in 16 of 17 rounds, the walk visited its bucket twice
       while aging ran, and no flow was aged.
   * - ``age_race``
     - Pass. By delay from 0 to 620 cycles in steps of 20, the orders were
       ``PPPPPPPPCPPCPCCCCPCCCCPCCCCCCCCC`` (P packet first, C check first), with 13 checks
       skipped on a held lock and 19 flows aged. Packet-first frames took 697 to 706 cycles.
       Check-first frames took 904 cycles at the shortest delay that met the check and fell
       to 544 cycles at the longest, so the early ones waited behind the check's lock. Among
       them, the SYNs at 260, 280 and 300 cycles took 820, 784 and 778 cycles and were
       auto-inserted as ``NEW``.
   * - ``age_disable``
     - Pass. ``AGE_BUSY`` fell 1,721 cycles after aging was disabled at interval 1, the refused
       initialization changed nothing, and the walk resumed at the next bucket.
   * - ``scrub_arrays``, ``scrub_fresh``
     - Pass. Two passes at interval 1 took 65,551 cycles from enable, about 32,770 cycles a
       pass, so the 16,384 meter rows are read every second cycle. Random power-up content in
       every array left no error after table initialization.
   * - ``scrub_cache_rows``
     - Pass: each corrected stamp, class and empty-way tag row is counted once, logged and
       rewritten
   * - ``target_a_aging`` (``make test-sys-targets``)
     - Passes on the ``target_a`` traffic: 148.8 Mpps out, hit rate 0.953. The walk made 4,177
       age checks (64 skipped on a held lock) in 851,003 cycles, 0.00491 per cycle, which is one
       walk of a full table of 4,194,304 entries every 854.5 million cycles (1.49 s). The table
       of this case holds about a thousand live flows in 16,384 buckets, so most of its walk is
       bucket reads, and the figure for a full table is an extrapolation.

Not covered yet: reset of the block during table initialization, and a relearn that carries a
pair for a poisoned reply entry at the top level.
