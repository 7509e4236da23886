Receive and parser test plan
============================

The front-end testbench runs ``kn_rx``, ``kn_pbuf`` and ``kn_fex`` together under
Verilator, with assertions on. The testbench plays every unit around them: the MAC and the
host inject source, the dispatcher (free contexts, reissues and the parser output), the
transmit path (cell reads and frees), the reorder buffer (sequence number releases) and the
register block (configuration wires and the microcode window). Every parsed packet is
checked against a parser model written from the interface specification alone, so the
expected values never come from the design.

Running the tests
-----------------

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``make test-parse-model``
     - The parser model against hand-computed frames, an independent table CRC and the
       expectations that the frame generator takes from scapy
   * - ``make test-fe``
     - The testbench cases below, one fresh model instance and reset per case
   * - ``make fe-cases``
     - Only the frame generator

Both test targets accept ``RTL_DIR`` and build under ``build/fe``. The frame generator
needs scapy, which Debian installs as ``python3-scapy`` for ``/usr/bin/python3``, and the
makefile picks the first interpreter that can import it. You can run a single case with
``build/fe/obj/Vkn_fe_tb --cases=build/fe/cases --only=NAME``. Each case prints its
progress and its errors (input frame, field, expected and seen value), and the run ends
with a ``N passed, N failed`` line.

Test frames
-----------

``dv/tests/cases/fe/gen_fe_pcaps.py`` builds the frames with scapy at test time and writes
one pcap with nanosecond stamps and one manifest per group into ``build/fe/cases``. The
manifest gives the generator's own expectation for each frame (code, class, VLAN count,
offsets, protocol, ports, the key type with action 0, and where the descriptor's frame sum
ends). The pcap stamps become the ingress timestamps, and MAC frames
take port ``i mod 15``. Frames shorter than 60 bytes are padded with 0xA5, so the padding
is never zero.

.. list-table::
   :header-rows: 1

   * - Group
     - Frames
   * - ``clean``
     - IPv4 and IPv6 with TCP, UDP, ICMP and ICMPv6 (echo and others), a zero UDP checksum,
       GRE, no next header, ARP, LLDP, MPLS, both directions of each flow, and a bad ICMPv4
       checksum, which is not checked
   * - ``vlan``
     - 0, 1 and 2 tags with 802.1Q and 802.1ad, and three tags
   * - ``ipv6ext``
     - 0, 1 and 2 extension headers of each kind, a first fragment, a later fragment and
       three headers
   * - ``ipv4``
     - 1, 2 and 10 option words, options behind two tags, first, middle and last fragments,
       and a first fragment with a bad TCP checksum
   * - ``malformed``
     - Codes 3 to 18 that fit a 60-byte frame, with pairs of faults that test the order
   * - ``checksum``
     - Bad IPv4, TCP, UDP and ICMPv6 checksums, a checksum over 300 payload bytes, trailers
       after the IP end in frames over 128 bytes, and TCP options past the window
   * - ``padding``
     - 60-byte frames whose IP length ends before the frame
   * - ``short``
     - Codes 1, 3, 9, 13 and 18 in frames shorter than 60 bytes
   * - ``beyond``
     - Extension, TCP, UDP and ICMPv6 headers that cross byte 128, and a TCP header that
       ends at byte 126
   * - ``trailer``
     - Bytes after the L3 end in frames of 135 to 972 bytes, with good and bad TCP, UDP and
       ICMPv6 checksums, an odd L3 end, and L3 ends at bytes 54, 128 and 130
   * - ``window``
     - TCP options that cross byte 128 behind IPv4 and IPv6, and pairs of faults that test
       truncation before the window and the window before the header's own fields
   * - ``v6frag``
     - An atomic IPv6 fragment (checked), a first fragment with a bad checksum (not
       checked), later fragments, and a Routing header whose pseudo-header must use the
       destination of the IPv6 header
   * - ``extfail``
     - Codes 12, 13 and 20 found in an extension header behind a good IPv6 header, with
       and without two tags
   * - ``ext4fail``
     - IPv4 headers with options, MF and two tags, followed by extension headers that are
       cut by the frame or end past the window, and an IPv4 TCP frame
   * - ``icmpsum``
     - ICMP echo requests, replies and an unreachable over IPv4 behind 0, 1 and 2 tags,
       with options, a trailer and a bad checksum, and ICMPv6 echo with a good and a bad
       checksum
   * - ``ethagain``
     - IPv4 with GRE and ESP behind 0, 1 and 2 tags, a middle and a last fragment whose
       payloads hold TPIDs, and IPv4 TCP, IPv6 and ARP frames that the changed program
       handles as the standard one does
   * - ``l4end_v4``
     - 94-byte IPv4 TCP SYNs and ACKs with 40 bytes of payload of flows that differ only in
       their ports, in both directions, with right and wrong checksums, TCP behind 1 and 2 tags
       and options, a first fragment with a wrong checksum, UDP and ICMP echo of several flows
       with right, zero and wrong checksums, the codes 6, 14, 15 and 17, and GRE, a middle
       fragment, ARP and IPv6 TCP, which no L4 word of IPv4 handles
   * - ``l4end_v6``
     - The same for IPv6, with TCP behind one and two extension headers and two tags, UDP
       behind a Routing header, ICMPv6 echo and neighbor solicitation, a first and a later
       fragment, no next header and IPv4 TCP
   * - ``order``
     - An IPv6 frame with two extension headers followed by a short frame of the same flow
   * - ``rate_tcp64``, ``rate_deep``
     - 64-byte Ethernet, IPv4 and TCP, and 98-byte frames with two tags, IPv6, two extension
       headers and TCP
   * - ``mix``
     - 600 frames drawn with a fixed seed from the groups above

Parser model
------------

``dv/model/kn_parse_model.h`` gives ``parse_frame``, which takes the frame bytes, the port,
the timestamp and the configuration (hash seed and malformed actions) and returns bank words
0 to 15, the malformed code, the class, the key with its direction bit and the CRC-64 flow
hash. The hash is a bitwise CRC, and the model test compares it with a table CRC and with the
CRC-64/ECMA-182 check value. The model reads the whole frame, so the L4 checksum covers every
byte of the L3 payload, however long the frame is, and never a byte after the L3 end.

``frame_sum`` gives the descriptor's frame sum. It stops at the L3 end (the L3 offset plus
the IPv4 total length, or plus 40 and the IPv6 payload length) when the EtherType after up
to two tags is IPv4 or IPv6 and that end is inside the frame, and covers the whole frame
otherwise. Bytes past the frame's end read as zero, as they do on the stream.

The model returns a care mask with each word. Where the specification leaves a field open,
the mask clears it and the field is not compared:

* For ``IPV4_CSUM`` and ``BUFFER_ERROR``, only the status, code, port, reissue bit, length,
  timestamp and key type are compared, and the class when the action dispatches the packet.
* For every other code, every field is compared. The fields of the headers that passed
  their checks hold their values and the rest are zero, so the IPv6 addresses stay when an
  extension header fails. The class is compared only when the action dispatches the packet.
  Every field and the key are compared for ``L4_CSUM``, because the whole header chain was
  parsed.
* A packet whose IPv4 header, IPv6 header or extension header is malformed has no key, so
  its key type and direction bit must be zero when its action is 0 or 1.
* A packet whose L4 header is malformed after the IP chain passed has a key when its
  action is 0. Key type, addresses, protocol and the direction bit (when the addresses
  differ) are compared, and the key ports and the hash are not, because the header that
  holds the ports failed.
* Non-first fragments and frames without an IP header must show key type 0.
* The key, hash, key type and direction bit are not compared for malformed packets whose
  L4 header failed and whose action is not 0.
* The destination port of word 6 is not compared for ICMP echo.

The model follows these readings of the specification:

* Each header is checked for truncation, then against the window, then for its own fields.
  A UDP header that crosses byte 128 is therefore ``BEYOND_WINDOW``, not ``UDP_LEN``, and a
  TCP header cut by the L3 end is ``TCP_TRUNC`` even when it also crosses byte 128.
* Only the fixed part of a header must fit in the window (TCP 20 bytes, UDP and ICMP 8
  bytes, and the whole of each extension header). TCP options past byte 127 are no error.
  When the length byte of an extension header lies past byte 127, the header is
  ``BEYOND_WINDOW`` unless the frame ends within its first 2 bytes.
* A third VLAN TPID gives ``VLAN_DEPTH`` before the third tag is read.
* An IPv6 packet is fragmented when it has a Fragment header with M set or a non-zero
  offset, and it is a non-first fragment when the offset is non-zero.
* ``BUFFER_ERROR`` replaces every other code.
* The L3 offset is recorded for every frame whose Ethernet header passed, and the protocol
  and L4 offset for every packet whose IP header chain passed, including non-first
  fragments and protocols that the program does not parse further.

Testbench
---------

The C++ bench (``dv/fe/kn_fe_bench.cpp``) drives the wrapper ``kn_fe_tb`` one clock at a
time. It computes each frame's fate when its last beat is taken: receive disabled at the
first beat, MAC error, runt, oversize and, in the capacity cases only, no free cell or no
sequence number. A frame is oversize when the length of the beats before any of its beats,
or its whole length at the last beat, is above the ``MAX_FRAME`` of that beat. Good frames
take the next sequence number in the order of their last beats across both sources. The bench then checks the following for every packet:

* New packets leave the parser in sequence order, with a context that the parser holds.
* The descriptor carries the sequence number, length, port (15 for injected frames),
  timestamp, host flag and the model's ``frame_sum``. Zero and 0xFFFF are taken as equal.
* Words 0 to 15, the key and the hash equal the model's under its care mask.
* Every cell read back through the transmit port equals the frame, and the uncorrectable
  flags are set only where the case planted a double-bit error.
* The counter events of the three units equal the counts of the bench.
* ``s_mac_tready`` is low in reset and initialization and high in every later cycle.
* ``s_inj_tready`` is low in every cycle where ``s_mac_tvalid`` is high.
* After a drained case, ``pbuf_free_count`` is 2,048.

A cycle watchdog stops a case that runs past 2,000,000 cycles, and a drain that does not
finish in 400,000 cycles lists the packets that never came out. The MAC paces frames at
line rate, (length + 24) × 8 bits at 100 Gb/s, so a 60-byte frame takes 3.86 cycles.

Cases
-----

.. list-table::
   :header-rows: 1
   :widths: 18 47 15 20

   * - Case
     - What it checks
     - Status
     - Cover point
   * - ``clean_traffic``
     - Clean, VLAN, extension, option and padding groups at line rate, 70% output ready
     - Pass
     - ``kn_fe_bench.clean_traffic.clean_two_tags``, ``kn_fe_bench.clean_traffic.clean_l4_checked``
   * - ``malformed_codes``
     - Malformed, checksum and beyond groups, default actions
     - Pass
     - ``kn_fe_bench.malformed_codes.ipv4_checksum_bad``,
       ``kn_fe_bench.malformed_codes.l4_checksum_bad``,
       ``kn_fe_bench.malformed_codes.beyond_window``
   * - ``malformed_actions``
     - The same with random actions and a non-zero seed
     - Pass
     - ``kn_fe_bench.malformed_actions.punt_action``,
       ``kn_fe_bench.malformed_actions.no_flow_action``,
       ``kn_fe_bench.malformed_actions.drop_action``
   * - ``l4_sum_after_l3_end``
     - The ``trailer`` group: the descriptor sum stops at the L3 end and the L4 checksum
       is checked whatever follows it
     - Pass
     - ``kn_fe_bench.l4_sum_after_l3_end.l4_checked_before_trailer``
   * - ``window_and_check_order``
     - The ``window`` group, default actions
     - Pass
     - ``kn_fe_bench.window_and_check_order.beyond_window``,
       ``kn_fe_bench.window_and_check_order.l4_header_malformed``
   * - ``ipv6_fragment_routing``
     - The ``v6frag`` group, default actions
     - Pass
     - ``kn_fe_bench.ipv6_fragment_routing.ipv6_routing_l4_checked``,
       ``kn_fe_bench.ipv6_fragment_routing.ipv6_later_fragment``
   * - ``new_rules_actions``
     - The three groups above with random actions
     - Pass
     - ``kn_fe_bench.new_rules_actions.punt_action``,
       ``kn_fe_bench.new_rules_actions.no_flow_action``
   * - ``no_flow_action``
     - Malformed, window and beyond groups with every action 1, so no key type is shown
     - Pass
     - ``kn_fe_bench.no_flow_action.no_flow_action``
   * - ``short_frames``
     - Codes 1, 3, 9, 13 and 18 with ``MIN_FRAME`` 1
     - Pass
     - ``kn_fe_bench.short_frames.short_frame_malformed``
   * - ``random_mix_with_inject``
     - 600 mixed frames, one in eight injected, random actions, 80% output ready
     - Pass
     - ``kn_fe_bench.random_mix_with_inject.injected_malformed``
   * - ``flow_order``
     - Deep and short frames of one flow back to back and at line rate
     - Pass
     - ``kn_fe_bench.flow_order.same_flow_back_to_back``
   * - ``frame_sizes_line_rate``
     - 60, 64, 65, 128, 129 and 9,000-byte frames at line rate, alone and mixed, no drop
     - Pass
     - ``kn_fe_bench.frame_sizes_line_rate.jumbo_out``
   * - ``one_write_per_cell``
     - 400 frames of 65 and 129 bytes at line rate while transmit reads are issued every
       cycle. Reads may stall at most once per cell written.
     - Pass (600 stalls for 600 cells)
     - ``kn_fe_bench.one_write_per_cell.transmit_read_stall``
   * - ``drop_reasons``
     - MAC error, runt, oversize and disabled drops with both sources, the precedence of
       the reasons, and ``MIN_FRAME`` and ``MAX_FRAME`` at their edges
     - Pass
     - ``kn_fe_bench.drop_reasons.drop_mac_error``, ``kn_fe_bench.drop_reasons.drop_runt``,
       ``kn_fe_bench.drop_reasons.drop_oversize``, ``kn_fe_bench.drop_reasons.drop_disabled``,
       ``kn_fe_bench.drop_reasons.taken_at_min_frame``,
       ``kn_fe_bench.drop_reasons.taken_at_max_frame``
   * - ``no_free_cell_and_leak``
     - Frees withheld: exactly 2,048 one-cell frames are taken and the rest dropped as
       ``NO_CELL``. After 300 frames of mixed sizes and drops, the fill is repeated.
     - Pass
     - ``kn_rx_chk.c_alloc_refused``
   * - ``no_sequence_number``
     - Releases withheld: exactly 512 frames are taken and the rest dropped as ``NO_CELL``
     - Pass
     - ``kn_rx_chk.c_sequence_full``
   * - ``ecc_correct_detect``
     - Single-bit errors in the buffer RAM model are corrected on transmit and reissue
       reads. Double-bit errors set the flag of their half and give a reissue
       ``BUFFER_ERROR``. Every error event names a corrupted row, and the counters follow
       the events.
     - Pass
     - ``kn_pbuf_chk.c_fix_write``
   * - ``reissue``
     - Reissues with their own contexts while new frames arrive, with word 0 bit 28 set
     - Pass
     - ``kn_fex_chk.c_reissue_taken``
   * - ``receive_disabled``
     - The enable seen at the first beat decides, in both directions, and a whole group
       is dropped while disabled
     - Pass
     - ``kn_fe_bench.receive_disabled.drop_disabled``,
       ``kn_fe_bench.receive_disabled.enable_changed_in_frame``
   * - ``max_frame_changed_in_frame``
     - A 3,000-byte frame from either source is held for 12 cycles after beat 20, and
       ``MAX_FRAME`` is written halfway through the hold. It is raised from 1,000 to 9,216
       after the frame passed 1,000, lowered from 9,216 to 2,000, or lowered to 1,000 and
       raised again after beat 30. Every such frame is dropped as oversize, and the free
       count is 2,048 after each one. A 3,000-byte frame under a steady 9,216 then goes
       through whole.
     - Pass
     - ``kn_fe_bench.max_frame_changed_in_frame.raised_after_oversize``,
       ``kn_fe_bench.max_frame_changed_in_frame.raised_after_injected_oversize``,
       ``kn_fe_bench.max_frame_changed_in_frame.lowered_in_frame``,
       ``kn_fe_bench.max_frame_changed_in_frame.lowered_in_injected_frame``,
       ``kn_rx_chk.c_over_kept``
   * - ``age_now``
     - ``rx_age_now`` is zero after reset and follows bits 51:20 of the timestamp of every
       frame that ends, MAC or injected, good or dropped, older or newer, through idle
       cycles, and is zero again after a second reset
     - Pass
     - ``kn_fe_bench.age_now.age_from_dropped_frame``, ``kn_fe_bench.age_now.age_moves_back``
   * - ``reset_mid_frame``
     - Reset while parsed packets wait at a 20% ready output and a 9,000-byte frame is
       arriving, then clean and malformed traffic
     - Pass
     - ``kn_fe_bench.reset_mid_frame.reset_in_mac_frame``,
       ``kn_fe_bench.reset_mid_frame.reset_with_packets_waiting``
   * - ``reset_mid_inject``
     - Reset while a 4,000-byte injected frame is arriving, an injected frame taken in the
       first cycle after initialization, then both sources together
     - Pass
     - ``kn_fe_bench.reset_mid_inject.reset_in_injected_frame``
   * - ``ecc_rewrite_race``
     - A one-bit error in a held frame's row is corrected on its transmit read, and a
       burst of one-beat frames into a nearly full buffer writes the freed row before the
       queued rewrite can land. The new frame's cell must read back intact. Repeated with
       the burst started 0 to 6 cycles after the read.
     - Pass
     - ``kn_pbuf_chk.c_fix_cancel``
   * - ``first_cycle_after_init``
     - The microcode is loaded during initialization and a frame is presented in the first
       cycle after ``rx_init_done``
     - Pass
     - ``kn_rx_chk.c_beat_at_init_done``
   * - ``inject_source``
     - MAC and injected frames back to back at once
     - Pass
     - ``kn_rx_chk.c_both_sources``
   * - ``context_wait``
     - Contexts withheld for 18 cycles in every 78 at line rate, no drop
     - Pass
     - ``kn_fex_chk.c_context_wait``
   * - ``parser_rate_tcp64``
     - 64-byte TCP frames every 3 cycles: at most 3.0 cycles per packet, no growth in
       latency
     - Pass (3.00)
     - ``kn_fe_bench.parser_rate_tcp64.output_within_3_cycles``
   * - ``parser_rate_deepest``
     - 98-byte deepest frames at their line rate of 5.61 cycles
     - Pass (5.63 measured at a 5.61 pace)
     - ``kn_fe_bench.parser_rate_deepest.output_within_6_cycles``
   * - ``ext_header_failed_fields``
     - The ``extfail`` group with the actions of codes 12, 13 and 20 at 1, then at 0.
       Words 4 and 8 to 15 hold the IPv6 header's fields, and the protocol, the L4 offset
       and the key type are zero.
     - Pass
     - ``kn_fe_bench.ext_header_failed_fields.ipv6_ext_failed``
   * - ``icmp_csum_flag_ipv4``
     - The ``icmpsum`` group with ``CSUM`` also set in the ``KN_UC_IPV4_ICMP`` word. Every
       ICMP packet over IPv4 gets code 0 and class 3 whatever its checksum, and a bad
       ICMPv6 checksum still gives ``L4_CSUM``.
     - Pass
     - ``kn_fe_bench.icmp_csum_flag_ipv4.ipv4_icmp_out``
   * - ``eth_instruction_again``
     - The ``ethagain`` group with a program whose IPv4 selector 3 jumps to an ``ETH``
       word with every ``STOP`` bit set and class 12. Those packets get class 12 and the
       Ethernet fields of byte 0 (the EtherType is also taken from the frame bytes), and
       the rest get the standard program's results.
     - Pass
     - ``kn_fe_bench.eth_instruction_again.class_12_out``
   * - ``ext_after_ipv4_fields``
     - The ``ext4fail`` group with a program whose IPv4 selector 3 jumps to a copy of the
       ``KN_UC_IPV6_EXT`` word. The bench takes each code from the frame bytes in the
       guide's check order. Words 4 and 8 to 15 and the options and fragment bits hold the
       IPv4 header's fields, and the protocol, the L4 offset, the key and the hash are zero.
     - Pass
     - ``kn_fe_bench.ext_after_ipv4_fields.ipv4_ext_failed``
   * - ``tcp_then_end_class_13``
     - The ``l4end_v4`` group with the ``KN_UC_IPV4_TCP`` word changed to ``BASE`` 20 and
       ``STOP`` 0, and word 20 an ``END`` of class 13, first with default actions, then with
       random actions, ``L4_CSUM`` at action 1 and a seed. A packet that the standard
       program gives class 1 gets class 13, and every other result (the TCP fields, the key
       ports, the hash and ``L4_CSUM`` with class 9 for a wrong checksum) is the standard
       program's.
     - Fail
     - ``kn_fe_bench.tcp_then_end_class_13.end_after_tcp``,
       ``kn_fe_bench.tcp_then_end_class_13.end_after_tcp_syn``,
       ``kn_fe_bench.tcp_then_end_class_13.l4_checksum_bad``
   * - ``ipv4_l4_then_end``
     - As ``tcp_then_end_class_13`` with the IPv4 TCP, UDP and ICMP words going on to
       ``END`` words of classes 13, 14 and 15. The UDP word has every ``STOP`` bit set but
       bit 0, which must not stop it. An echo keeps its identifier in both key ports.
     - Fail
     - ``kn_fe_bench.ipv4_l4_then_end.end_after_tcp``,
       ``kn_fe_bench.ipv4_l4_then_end.end_after_udp``,
       ``kn_fe_bench.ipv4_l4_then_end.end_after_icmp_echo``,
       ``kn_fe_bench.ipv4_l4_then_end.l4_checksum_bad``
   * - ``ipv6_l4_then_end``
     - The ``l4end_v6`` group in the same way, with the IPv6 TCP, UDP and ICMPv6 words going
       on to ``END`` words of classes 13, 14 and 15. The ``EXT`` word shares their jump
       table, so packets with extension headers go on as well.
     - Fail
     - ``kn_fe_bench.ipv6_l4_then_end.end_after_tcp``,
       ``kn_fe_bench.ipv6_l4_then_end.end_after_udp``,
       ``kn_fe_bench.ipv6_l4_then_end.end_after_icmp6_echo``,
       ``kn_fe_bench.ipv6_l4_then_end.l4_checksum_bad``
   * - ``l4_then_reserved_op``
     - Both groups with the six L4 words going on to words of operations 10 to 15, which act
       as ``END``, with classes 13, 14 and 15. Their ``BASE`` points back at the L4 word.
     - Fail
     - ``kn_fe_bench.l4_then_reserved_op.end_after_tcp``,
       ``kn_fe_bench.l4_then_reserved_op.end_after_udp``,
       ``kn_fe_bench.l4_then_reserved_op.end_after_icmp_echo``,
       ``kn_fe_bench.l4_then_reserved_op.end_after_icmp6_echo``
   * - ``l4_then_end_reissue``
     - Both groups with the six L4 words going on to ``END`` words, held at transmit, then
       every packet reissued while the IPv6 group arrives again. Reissues give the results
       of new packets.
     - Fail
     - ``kn_fe_bench.l4_then_end_reissue.reissue_end_after_l4``
   * - ``l4_then_eth_again``
     - Both groups with the six L4 words going on to ``ETH`` words that stop on every
       selector, with classes 13, 14 and 15. ``ETH`` reads byte 0 again and finds the
       fields it found first, so only the class differs from the standard program.
     - Fail
     - ``kn_fe_bench.l4_then_eth_again.end_after_tcp``,
       ``kn_fe_bench.l4_then_eth_again.end_after_udp``,
       ``kn_fe_bench.l4_then_eth_again.end_after_icmp_echo``,
       ``kn_fe_bench.l4_then_eth_again.end_after_icmp6_echo``

Failing cases
-------------

These cases fail on the current design and are listed in ``dv/known_failures.txt``. In every
one, an L4 instruction that goes on to another word (``END``, an operation that acts as
``END``, or ``ETH``) loses the results of its header, although the parser guide ("Fields and
key") makes them depend only on the header's own checks. The class of the word that ends the
packet is right.

.. list-table::
   :header-rows: 1

   * - Case
     - Input
     - Expected
     - Seen
   * - ``tcp_then_end_class_13``
     - ``l4end_v4/tcp_syn_40001``: 94-byte SYN, 10.0.0.1 port 40001 to 192.168.7.9 port 80
     - Word 5 0x220e0206, word 6 0x00509c41, word 7 0x000445c7, key bytes 32 to 35
       9c 41 00 50, class 13
     - Word 5 0x220e0006, words 6 and 7 zero, key bytes 32 to 35 zero, class 13. With seed
       0, every TCP flow of the group has the hash 0x2e50748ed6083577 of the zero-port key.
   * - ``tcp_then_end_class_13``
     - ``l4end_v4/tcp_syn_bad_sum_40005``: the same SYN from port 40005 with its checksum's
       high byte changed
     - Code 19 and class 9 (word 0 0x002a1390), the TCP fields and the ports in the key
     - Code 0 and class 13 (word 0 0x002a00d0), the TCP fields and key ports zero. The
       malformed counter misses all 4 wrong TCP checksums of the pass.
   * - ``ipv4_l4_then_end``
     - ``udp_5353`` and ``icmp_echo_request_4242``
     - Word 6 0x003514e9 and key ports 14 e9 00 35; word 5 0x220e0801, word 6 0x00004242
       and key ports 42 42 42 42
     - Word 6 and the key ports zero, and the ICMP type zero in word 5. ``udp_bad_sum`` gets
       code 0 and class 14.
   * - ``ipv6_l4_then_end``
     - ``tcp_syn_1234``, ``udp_546``, ``icmp6_echo_request_1111`` and the five frames with a
       wrong TCP, UDP or ICMPv6 checksum
     - The TCP fields, the ports or identifier in word 6 and the key, and code 19 with
       class 9 for the wrong checksums
     - Words 6 and 7, the TCP flags, the ICMPv6 type and the key ports zero, and code 0
       with classes 13, 14 and 15 for the wrong checksums
   * - ``l4_then_reserved_op``
     - Both groups, jump targets of operations 10 to 15
     - As ``ipv4_l4_then_end`` and ``ipv6_l4_then_end``
     - The same failures, 360 errors
   * - ``l4_then_eth_again``
     - Both groups, jump targets of ``ETH``
     - As ``ipv4_l4_then_end`` and ``ipv6_l4_then_end``
     - The same failures, 360 errors
   * - ``l4_then_end_reissue``
     - Both groups, then 61 reissues
     - The same results for new and reissued packets
     - The same failures, on 51 of the 61 reissues as well. The other 10 have no L4 result
       to lose: they end at a malformed L4 header, never reach an L4 word, or have code 6,
       whose fields are not compared.
