Meter and back-end test plan
============================

Two testbenches cover the meter unit and the back end. Both run the RTL under Verilator
with the bound checkers compiled in, and both take their expected values from reference
models written from the interface specification alone: an srTCM model
(``dv/model/kn_mtr_model``) and a header editor model (``dv/model/kn_edit_model``). The
models are tested on their own before either testbench trusts them.

Running the tests
-----------------

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``make test-models-be``
     - The srTCM model on hand-computed cases and the editor model on frames whose
       expected outputs scapy computed
   * - ``make test-mtr``
     - The meter testbench, built in ``build/mtr_tb``
   * - ``make test-be``
     - The back-end testbench, built in ``build/be``
   * - ``make be-cases``
     - Only the scapy edit cases

Every target accepts ``RTL_DIR``. The edit cases are written at test time by
``dv/tests/cases/be/gen_be_frames.py`` into ``build/be/cases/edit_cases.txt``, and the
makefile picks the first Python interpreter that can import scapy (Debian installs
``python3-scapy`` for ``/usr/bin/python3``). ``test-be`` also needs ``tshark`` (Debian
package ``tshark``). If it is missing, the tshark check fails rather than being skipped.

Each run prints its cases as it goes, at most four lines for each kind of failure with
the cycle, the input, the expected and the seen values, and ends with a line
``N passed, N failed``. A run exits non-zero on any failure, and a cycle watchdog stops a
run that hangs.

Reference models
----------------

The srTCM model keeps CIR, CBS, EBS, the color mode, ``Tc``, ``Te`` and ``last`` of each
meter and applies an operation with 128-bit integer arithmetic exactly as the
specification states it. It knows three conditions besides the normal one: a meter whose
configuration was lost returns red, a meter restarted by an uncorrectable state error has
full buckets and ``last`` of zero before the operation is applied, and a meter whose state
cannot be predicted (never configured, or with operations cut short by a reset) is not
checked until it is configured again.

The editor model parses the frame on its own (up to two tags of TPID 0x8100 or 0x88A8,
IPv4 with options, IPv6 with up to two extension headers, TCP, UDP, ICMP and ICMPv6) and
applies the edits of one result word in the order of the specification. It never uses the
header information that the testbench hands to the design. For each checksum it computes
the one's-complement sum of the covered bytes before and after the edits, from scratch:

* when the incoming checksum was right, the expected checksum is the full recomputation
  over the edited frame;
* when it was wrong, the expected checksum carries the same error, and because one's
  complement has two zeros, 0x0000 and 0xFFFF are both accepted where the result is zero;
* a zero UDP checksum over IPv4 stays zero, and a UDP result of zero is sent as 0xFFFF.

.. list-table:: Model tests (``test-models-be``)
   :header-rows: 1

   * - Case
     - What it checks
     - Status
     - Cover point
   * - ``refill_and_order``
     - Refill at 1 Gb/s, equal and older timestamps add nothing and keep ``last``, red
       charges nothing, overflow of C into E
     - Pass
     - none yet
   * - ``fractional_rate``
     - A CIR of one unit fills one byte in exactly 65,536 ns
     - Pass
     - none yet
   * - ``saturation``
     - ``dt`` is capped at 2^32 - 1, and the largest rate and bursts fill both buckets
     - Pass
     - none yet
   * - ``color_modes``
     - Color-blind ignores the pre-color. Color-aware: yellow uses only E, red and
       pre-color 3 charge nothing
     - Pass
     - none yet
   * - ``errors``
     - Restart with full buckets, lost configuration returns red until reconfigured
     - Pass
     - none yet
   * - Arithmetic
     - RFC 1071 example sum, odd length, end-around carry
     - Pass
     - none yet
   * - 39 scapy cases
     - Every edit alone and together on IPv4, IPv6 and ARP frames, tags pushed, popped and
       replaced, fragments, padding, wrong incoming IPv4, TCP and UDP checksums (the error
       must survive), and port rewrites whose new UDP or TCP checksum lands on zero
     - Pass
     - none yet

Meter testbench
---------------

The testbench drives the request port as the cluster's arbiter would, with at most one
request per thread in flight, and the command port as ``kn_csr`` would, with one command
at a time. It never presents a request and a command for the same meter in the same
cycle, because their relative order would then be free. The model is updated in the cycle
an operation or command is accepted, so the test checks that operations take effect in
acceptance order. Every result must belong to a thread with a request in flight, and
every request must be answered exactly once.

.. list-table:: Meter cases (``test-mtr``)
   :header-rows: 1

   * - Case
     - What it checks
     - Status
     - Cover point
   * - ``never_written``
     - A request and a read of never-written meters are answered once
     - Pass
     - ``kn_mtr_bench.never_written.request_unknown_meter``,
       ``kn_mtr_bench.never_written.read_unknown_meter``
   * - ``time_edges``
     - Equal, older and much newer timestamps, saturation at full buckets after more than
       2^32 ns, ``dt`` capped at 2^32 - 1 with CIR of 1, the largest timestamp
     - Pass
     - ``kn_mtr_bench.time_edges.timestamp_equal``, ``kn_mtr_bench.time_edges.timestamp_older``,
       ``kn_mtr_bench.time_edges.interval_capped``
   * - ``color_modes``
     - 48 operations with every pre-color in each mode, then the token counts
     - Pass
     - ``kn_mtr_bench.color_modes.aware_precolor_3``,
       ``kn_mtr_bench.color_modes.aware_precolor_yellow``,
       ``kn_mtr_bench.color_modes.blind_precolor_ignored``
   * - ``same_meter_bursts``
     - 40 bursts of 4 to 63 back-to-back operations on one meter through the bypass, with
       equal and older timestamps and reconfiguration between bursts, and two meters in
       alternation
     - Pass
     - ``kn_mtr_bench.same_meter_bursts.same_meter_back_to_back``,
       ``kn_mtr_bench.same_meter_bursts.timestamp_older``
   * - ``commands_in_flight``
     - 300 rounds of configure or read commands between operations on the same meter
     - Pass
     - ``kn_mtr_bench.commands_in_flight.command_meets_request``
   * - ``random_traffic``
     - 200,000 operations on 8 hot and 120 other meters with random rates, bursts, modes,
       byte counts and pre-colors, 35 % of timestamps equal or older, idle gaps up to
       2^34 ns, and 2 % of cycles starting a configure or read command on a hot meter
     - Pass
     - ``kn_mtr_bench.random_traffic.same_meter_back_to_back``,
       ``kn_mtr_bench.random_traffic.timestamp_older``,
       ``kn_mtr_bench.random_traffic.interval_capped``,
       ``kn_mtr_bench.random_traffic.command_meets_request``
   * - ``issue_rate_many_meters``, ``issue_rate_one_meter``
     - With a request offered every cycle, at most 2.0 cycles per operation and a mean
       latency under 16 cycles from acceptance
     - Pass (2.000 cycles, 11.0 cycles)
     - ``kn_mtr_bench.issue_rate_many_meters.accepted_two_cycles_apart``,
       ``kn_mtr_bench.issue_rate_one_meter.accepted_two_cycles_apart``,
       ``kn_mtr_bench.issue_rate_one_meter.same_meter_back_to_back``
   * - ``latency_at_load``
     - Requests offered in one cycle out of four, mean latency under 16 cycles from the
       first cycle a request is offered
     - Pass (11.5 cycles)
     - ``kn_mtr_bench.latency_at_load.answer_within_16_cycles``
   * - ``memory_errors``
     - 64 trials over the four codewords: single-bit errors are corrected and counted
       once, double-bit errors in the state restart the meter with full buckets (found
       by a request or by a read command), double-bit errors in the configuration return
       red until the meter is configured again. The counters and the error events must
       match the planted errors.
     - Pass
     - ``kn_mtr_chk.c_row_corrected``, ``kn_mtr_chk.c_row_uncorrected``
   * - ``counters``
     - One ``METER_OPS`` pulse for every accepted request
     - Pass
     - ``kn_mtr_bench.any.ops_pulse``, ``kn_mtr_bench.any.refused_pulse``
   * - ``table_init``
     - Nothing is accepted while initialization runs, a waiting request is served after
       it, and every meter then has the reset configuration
     - Pass
     - ``kn_mtr_chk.c_init_busy``
   * - ``reset_in_traffic``
     - Reset with 200 cycles of traffic in flight, no answer to a request from before the
       reset, a request offered in the first cycle after reset is answered, and a meter
       that was idle keeps its state
     - Pass
     - ``kn_mtr_bench.reset_in_traffic.reset_with_request_in_flight``,
       ``kn_mtr_bench.reset_in_traffic.answer_to_first_cycle_request``

Errors are planted through ``KnRamBackdoor`` in the rows of ``u_rows``, at the bits that
the unit documentation gives for each codeword. The testbench waits four cycles after the
last answer before planting, because a row is written back one cycle after its answer.

Back-end testbench
------------------

The back-end testbench runs ``kn_rx``, ``kn_pbuf``, ``kn_ord``, ``kn_fmo`` and ``kn_tx``
together. Frames enter through the MAC port of ``kn_rx`` with receive enabled, and the
testbench takes each descriptor from ``rx_fex_*`` in place of the parser. It then plays the
dispatcher: it writes the retire record of each packet (``dsp_ord_*``) in random order of
sequence number within a window, and pulses nothing else, because ``kn_ord`` returns the
sequence numbers to ``kn_rx`` itself. The MAC source holds back a frame when the buffer or
the sequence numbers could not take it, so that receive never has to drop one. The
packet buffer scrubber is off, so that a planted error is found by the transmit read.

Every transmitted frame is compared with the editor model, and every frame must start
only after every output of earlier packets, and the earlier output of the same packet,
has ended. A stream that holds ``tvalid`` must keep its beat unchanged. ``tkeep`` must be
full on every beat but the last, whose bits must be contiguous, and ``tuser`` must carry
the ingress timestamp, port 0 and reason 0 on the MAC stream and the punt reason on the
host stream.

.. list-table:: Back-end cases (``test-be``)
   :header-rows: 1

   * - Case
     - What it checks
     - Status
     - Cover point
   * - ``directed_edits``
     - The 39 scapy cases as single outputs, pairs of outputs from one frame, and hardware
       punts sent unmodified
     - Pass
     - ``kn_be_bench.directed_edits.second_output_of_pair``,
       ``kn_be_bench.directed_edits.hardware_punt_out``
   * - ``random_no_backpressure``
     - 3,000 random frames of 60 to 9,216 bytes with 0, 1 or 2 outputs, drops, firmware and
       hardware punts and random edits, records in a window of 8
     - Pass
     - ``kn_be_bench.random_no_backpressure.second_output_of_pair``,
       ``kn_be_bench.random_no_backpressure.hardware_punt_out``,
       ``kn_be_bench.random_no_backpressure.jumbo_output``,
       ``kn_be_bench.random_no_backpressure.out_drop_counted``
   * - ``random_backpressure``
     - The same with 60 % ready on both streams and a window of 64
     - Pass
     - ``kn_be_bench.random_backpressure.stream_stalled``,
       ``kn_be_bench.random_backpressure.second_output_of_pair``,
       ``kn_be_bench.random_backpressure.out_drop_counted``
   * - ``long_stalls``
     - 2,000 frames with ``tready`` low for 100 to 800 cycles at a time on both streams,
       a window of 200
     - Pass
     - ``kn_tx_chk.c_mac_stall``
   * - ``buffer_errors``
     - 75 single-bit errors corrected in the output, and 75 double-bit errors in a cell
       that holds frame bytes, each ending every output of its packet with
       ``tuser.error``
     - Pass (80 aborted outputs)
     - ``kn_fmo_chk.c_cell_uncorrectable``
   * - ``abort_events``
     - Every aborted output gives one ``KN_EV_TX_ABORT`` event in the cycle after its last
       beat, with the packet's sequence number, its head cell, the half at which the planted
       double-bit error cut the frame and the stream. The bound checker also fails an event
       without an aborted last beat.
     - Pass (85 events for 85 aborted outputs)
     - ``kn_tx_chk.c_event``
   * - ``line_rate_64``
     - 450 frames of 60 bytes (64 with the FCS), records held back and then written at
       once, output at 3.86 cycles per frame or better
     - Pass (1.50 cycles)
     - ``kn_be_bench.line_rate_64.frame_back_to_back``
   * - ``line_rate_1518``, ``line_rate_9000``
     - 100 frames of 1,514 and 20 of 9,000 bytes, output at the line rate of their size
       or better
     - Pass (32.0 and 209.1 cycles against 70.8 and 415.1)
     - ``kn_be_bench.line_rate_1518.frame_back_to_back``,
       ``kn_be_bench.line_rate_9000.frame_back_to_back``
   * - ``counters``
     - ``TX_FRAMES``, ``PUNT_FRAMES``, ``TX_ABORTED`` and ``OUT_DROPS`` equal the outputs
       that the model expects, no frame was dropped for lack of cells, and the run reached
       aborted outputs, drops, pairs of outputs and hardware punts
     - Pass
     - ``kn_be_bench.any.out_drop_counted``, ``kn_be_bench.any.tx_aborted_counted``,
       ``kn_be_bench.any.punt_frame_counted``
   * - ``tshark_checksums``
     - tshark finds every IPv4, TCP, UDP, ICMP and ICMPv6 checksum good in the outputs of
       well-formed frames, and finds the planted error in every output of a frame whose
       incoming checksum was wrong
     - Pass (8,622 and 440 frames)
     - ``kn_be_bench.tshark_checksums.tshark_good_checksums``,
       ``kn_be_bench.tshark_checksums.tshark_planted_error``
   * - ``reset_in_traffic``
     - Reset with frames in every stage and both streams stalled, then 100 frames offered
       from the first cycle after reset. Every cell must be free again at the end.
     - Pass
     - ``kn_be_bench.reset_in_traffic.reset_in_output_frame``,
       ``kn_be_bench.reset_in_traffic.reset_with_outputs_pending``

After every case the testbench waits until every expected output has been sent and
checks that ``pbuf_free_count`` is back to 2,048. The transmitted frames are written to
``build/be/be_mac.pcap`` and ``build/be/be_host.pcap``, and the frames that tshark checks
go to ``be_well_formed.pcap`` and ``be_checksum_errors.pcap`` in the same folder.

Retire records
--------------

The testbench fills each record as the dispatcher would. ``dsp_ord_hdr_info`` carries the
protocol in bits 7:0, the L3 offset in bits 15:8, the L4 offset in bits 23:16 and bits
27:21 of bank word 0 (key type, VLAN count, IPv4 options, IPv4 fragment) in bits 31:25,
with the values that the parser gives. A non-first fragment therefore has key type 0,
although the editor still must apply its address, TTL and DSCP edits. A hardware punt has a
non-zero ``dsp_ord_punt_reason`` and is sent unmodified to the host with that reason,
whatever its result words say. A packet with no outputs, or with only drop outputs, is a
drop.

Known issues
------------

No case fails against the current RTL.
