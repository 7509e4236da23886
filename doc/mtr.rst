Meter unit
==========

``kn_mtr`` holds the 16,384 single-rate three-color meters (RFC 2697) and applies the token
arithmetic of the specification (Interface specification, section "Meters") exactly. Every
meter is one row of a one-port SECDED-protected memory. Each operation reads its row,
computes the refill, the color and the charge, and writes the whole row back, all in one
fixed-length pipeline. Meter requests from the cluster, configuration commands from
``kn_csr`` and table initialization share that pipeline, so every operation on a meter
takes effect in the order in which the unit accepted it.

The pipeline accepts one operation every second cycle, because each operation needs one
read and one write of the single RAM port. The result comes 11 cycles after acceptance.
Operations on the same meter may follow each other at the full rate, and each sees the
result of the one before it through the bypass described below.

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
     - Clock and synchronized reset, active low
   * - ``cl_mtr_valid``, ``cl_mtr_ready``
     - in, out
     - 1
     - Meter request from the cluster's arbiter
   * - ``cl_mtr_thread``, ``cl_mtr_index``
     - in
     - 6, 14
     - Requesting thread and meter
   * - ``cl_mtr_bytes``, ``cl_mtr_color``, ``cl_mtr_ts``
     - in
     - 16, 2, 48
     - Byte count, pre-color (3 counts as red), ingress timestamp in ns
   * - ``cl_mtr_ctx``, ``cl_mtr_seq``
     - in
     - 8, 9
     - Context and sequence number of the requesting packet
   * - ``cl_mtr_call``, ``cl_mtr_reissue``
     - in
     - 3, 1
     - Calls the packet made before this one in this run, stopping at 4, and the reissue flag (see Journal)
   * - ``dsp_mtr_valid``, ``dsp_mtr_beat``
     - in
     - 1, 1
     - The dispatch bus from ``kn_dsp`` to the cluster, taken as it leaves the dispatcher
   * - ``dsp_mtr_ctx``, ``dsp_mtr_reissue``
     - in
     - 8, 1
     - Context of the dispatch, and bank word 0 bit 28 of beat 0 (the packet is a reissue)
   * - ``mtr_cl_valid``, ``mtr_cl_thread``, ``mtr_cl_color``
     - out
     - 1, 6, 2
     - Result (0 green, 1 yellow, 2 red, 3 refused), without backpressure
   * - ``csr_mtr_valid``, ``csr_mtr_ready``
     - in, out
     - 1
     - Configuration command
   * - ``csr_mtr_write``, ``csr_mtr_index``
     - in
     - 1, 14
     - 1 configures the meter, 0 reads it
   * - ``csr_mtr_cir``, ``csr_mtr_cbs``, ``csr_mtr_ebs``, ``csr_mtr_aware``
     - in
     - 24, 24, 24, 1
     - New configuration, used by a configure command only
   * - ``mtr_csr_rvalid``
     - out
     - 1
     - Answer to a command, one for every read and every configure
   * - ``mtr_csr_tc``, ``mtr_csr_te``, ``mtr_csr_last``
     - out
     - 40, 40, 48
     - Tokens and last update of the meter after the command, valid with ``mtr_csr_rvalid``
   * - ``mtr_init_start``
     - in
     - 1
     - One-cycle pulse that starts table initialization
   * - ``mtr_init_busy``
     - out
     - 1
     - High from the cycle after the pulse until the last row is written
   * - ``age_mtr_scrub_valid``, ``age_mtr_scrub_ready``
     - in, out
     - 1
     - Scrub read from ``kn_age``
   * - ``age_mtr_scrub_row``
     - in
     - 14
     - Meter index of the scrub read
   * - ``mtr_err_valid``, ``mtr_err_code``
     - out
     - 1, 5
     - Memory error event, ``KN_EV_ECC_CORR`` or ``KN_EV_ECC_UNCORR``
   * - ``mtr_err_row``, ``mtr_err_syndrome``
     - out
     - 14, 8
     - Meter index and the syndrome of the reported codeword
   * - ``mtr_err_seq``
     - out
     - 9
     - Sequence number of the packet whose request found the error, zero for a read command or a scrub read
   * - ``mtr_cnt_ops``, ``mtr_cnt_corrected``, ``mtr_cnt_uncorrected``, ``mtr_cnt_refused``
     - out
     - 1 each
     - One-cycle pulses for ``METER_OPS``, ``ECC_CORRECTED``, ``ECC_UNCORRECTED`` and ``METER_REFUSED``

``csr_mtr_ready``, ``cl_mtr_ready`` and ``age_mtr_scrub_ready`` are low while ``rst_n`` is low and in the first cycle
after it rises. Every output is a register except the three ready signals, which are
decoded from registers and from the valid signals of the ports ahead of them,
``mtr_init_busy``, which is decoded from registers, and ``mtr_cl_color``, which selects
between two registers.

Accepting operations
--------------------

An operation is accepted in a cycle when no operation was accepted in the previous cycle
and no write is due in the next cycle. In a stream without idle cycles the reads and the
writes fall on alternating cycles, so the unit then accepts exactly every second cycle.
After an idle gap of odd length, one acceptance can be pushed back by a cycle.

Table initialization has priority, then a configuration command, then a cluster request,
then a scrub read. ``cl_mtr_ready`` is therefore low while ``csr_mtr_valid`` is high, and
``age_mtr_scrub_ready`` is high only in a slot that neither port wants, so scrub reads never
delay a request or a command. Every ready stays low while ``mtr_init_busy`` is high.

A ready also stays low while either ECC counter backlog (see Memory errors) holds 8 or more
pulses. This happens only when rows with errors in several codewords are read back to back,
and it keeps the backlog within its 4 bits, so that no count is lost.

A meter request is counted on ``mtr_cnt_ops`` when its result is sent. Commands and
initialization are not counted.

Pipeline and latency
--------------------

The operation accepted in cycle ``c`` is in stage ``k`` in cycle ``c + k``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Read the row. Pick up the newest configuration of an older operation on the same row.
   * - 2
     - Check and correct the four codewords.
   * - 3, 4
     - Select the configuration and last update, apply a command or a memory error, and compute
       ``t - last`` in two 24-bit halves. Produce ``dt``, the new ``last`` and the newer flag.
   * - 5 to 7
     - Multiply ``dt`` by CIR: four 8 x 24 partial products, two pair sums, the full 56-bit
       product.
   * - 8
     - Clamp the refill and precompute the terms that involve only the configuration and the
       byte count.
   * - 9, 10
     - Select the tokens, refill both buckets, choose the color and charge the bucket.
   * - 11
     - Send the result or the command answer. Encode the new row.
   * - 12
     - Write the row.

The result latency is 11 cycles from acceptance for every operation. The cluster sees
``mtr_cl_valid`` 11 cycles after the cycle in which ``cl_mtr_valid`` and ``cl_mtr_ready``
were both high, and ``kn_csr`` sees ``mtr_csr_rvalid`` at the same distance from its command.

No stage holds more than one wide carry chain. The 32 x 24 multiply is split over three
stages, and the refill is clamped to 2^41 - 1 tokens before the bucket stages. The clamp never
changes a result, because a refill of that size fills both buckets from empty. The bucket
stages then need one 42-bit sum in stage 9 and 26-bit compares in stage 10, because CBS, EBS
and the byte count have no fractional bits.

Bypass
------

The row of an operation is read 11 cycles before it is written, so up to five older
operations on the same row can still be in flight when a new operation reads it. The unit
never stalls for this. Each operation instead collects the results of the older operations
on its row while it moves down the pipeline:

* the configuration and last update are final in stage 5. In stage 1 the operation takes
  them from the youngest matching operation in stages 5 to 11, in stage 2 from a match in
  stage 5, and in stage 3 from a match in stage 5 directly, in place of the row read;
* the tokens are final in stage 11. In stages 1 to 8 the operation takes them from a match
  in stage 11, and in stage 9 it uses a match in stage 11 directly.

Because every older operation passes through stages 5 and 11 in order, the last value taken
is always that of the youngest older operation, which is what the row would hold had the
operations run one at a time. When no older operation matches, the row read is used. Two
operations on the same meter therefore behave exactly as if the second started after the
first had written its row, at any spacing.

Journal
-------

The journal keeps the colors that a packet got from its meter calls, so a packet that is
reissued after an engine failure gets the same colors again and charges no meter twice. It
is a one-port memory of one row per context (``u_journal``, 256 x 20 bits), read in the same
cycle as the meter row and written in the same cycle as the meter row, so it needs no issue
slot of its own. A valid bit per context, in flops, says whether the row belongs to the
context's current packet.

.. list-table:: Journal row
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - The color of call ``c`` in bits ``2c + 1`` to ``2c``, for ``KN_METER_CALLS`` calls
   * - 10:8
     - The number of calls journaled, 0 to ``KN_METER_CALLS``
   * - 19:11
     - The sequence number of the packet that made them

A row belongs to one packet. The unit watches the dispatch bus, and beat 0 of a dispatch
with bank word 0 bit 28 clear (a first run) clears the valid bit of its context one cycle
later. The dispatch of a reissue leaves the bit alone. Every valid bit is cleared by reset.
Because a first-run dispatch always comes before the packet's first call, no call of a new
packet can see a row of the context's earlier packet, whatever their sequence numbers.

A request is answered from the journal when ``cl_mtr_reissue`` is set, the valid bit of
``cl_mtr_ctx`` is set, the row's sequence number equals ``cl_mtr_seq`` and ``cl_mtr_call``
is below the row's count. Such a request reads no meter, changes no meter and checks no
codeword, and it is answered with the same latency as any other request.

A request with ``cl_mtr_call`` of ``KN_METER_CALLS`` (4) or more is refused. It is answered
3 (``KN_REFUSED``) with the same latency. The row read in its slot is discarded, so it
changes no meter, checks no codeword and writes no journal row. The engine stops its call count at 4, so the fifth and
every later call of a run is refused, in a first run and in a reissue alike.

Every other request is charged. Call 0 then starts the row with its own sequence number, a
count of 1 and its color, and sets the valid bit. A later call is journaled only if it is the
next call of the packet in a valid row (same sequence number, call equal to the count). A
reissued packet whose first run was cut short therefore finds its first calls in the journal
and has its remaining calls, up to the fourth, charged and journaled. A reissued packet whose
first run made no call finds an invalid row and is charged like a first run.

Every answered request, charged, journaled or refused, is counted on ``mtr_cnt_ops``.
A refused request is also counted on ``mtr_cnt_refused``.

A context has at most one meter request in the pipeline, because one thread holds a context
and waits for each answer. The journal row therefore needs no bypass, and the bound checker
asserts this rule. A context's last call has been answered long before the context reaches
a new packet's dispatch (retire, context release and a parse lie between them), so the write
of that call's row never follows the clearing of its valid bit. The journal memory itself is
not cleared by reset or by table initialization.

Row layout
----------

A row holds four 72-bit codewords, each stored as ``{check[7:0], data[63:0]}`` with the
Hsiao code of the common SECDED modules. Word ``w`` occupies row bits ``72w + 71`` to ``72w``.
The configuration and the state sit in separate codewords, so an error in one does not
touch the other.

.. list-table::
   :header-rows: 1

   * - Word
     - Data bits
     - Field
   * - 0
     - 23:0, 47:24, 63:48
     - CIR, CBS, EBS bits 15:0
   * - 1
     - 7:0, 8, 9, 63:10
     - EBS bits 23:16, color-aware, lost configuration, zero
   * - 2
     - 39:0, 63:40
     - Tc, ``last`` bits 23:0
   * - 3
     - 39:0, 63:40
     - Te, ``last`` bits 47:24

The rows sit in eight banks of 2,048 meters (``g_bank[b].u_rows``, each a ``kn_ram_sp`` of
2,048 x 288 bits), and meter ``m`` is row ``m mod 2048`` of bank ``m / 2048``. Each bank
has its own registered address, read enable and write enable, so the registers that drive
the macro pins each drive only the eight macros of one bank. Synthesis maps each bank to a
row of eight fakeram7_2048x39 macros. A testbench reaches the rows through
``KnMeterRows`` (``dv/mtr/kn_mtr_rows.h``) with the scope of the ``kn_mtr`` instance.

Configuration and reads
-----------------------

A configure command writes CIR, CBS, EBS and the color mode, clears the lost flag, sets
``Tc = CBS × 2^16``, ``Te = EBS × 2^16`` and ``last = 0``, and answers with these values. A
read command returns the tokens and ``last`` as the meter holds them after every operation
accepted before it, and writes the row back unchanged. Neither command refills or charges
the meter.

Table initialization
--------------------

A pulse on ``mtr_init_start`` walks the rows from 0 to 16,383 through the pipeline, one
every second cycle, and gives each meter the reset configuration: CIR, CBS and EBS of zero,
color-blind, ``Tc = Te = 0`` and ``last = 0``. It takes about 32,780 cycles. ``mtr_init_busy`` stays
high until the last row has been written, and requests and commands wait for it. Operations
accepted before the pulse complete normally. A pulse while initialization runs starts it
again from row 0. A meter in the reset configuration returns red for every request with a
nonzero byte count.

The unit does not initialize the memory after reset, because software configures every
meter it uses or runs table initialization. An unconfigured row holds whatever the memory
held. It is checked like any other row, so a request or a read always gives a defined
answer, never an unknown value:

* in most rows one of the configuration words fails the check, the meter returns red and
  an uncorrectable error is logged, as described below;
* otherwise the meter runs with whatever configuration and tokens the row decodes to.

In Verilator builds the memory starts from random values. In a four-state simulator the
memory models start at X, so you must run table initialization or configure a meter before
you meter with it.

Memory errors
-------------

Meter requests, read commands and scrub reads check the row they read, but only when the
row read is used, that is when no older operation on the same row is still in flight.
Configure commands, initialization and requests answered from the journal ignore the row.

.. list-table::
   :header-rows: 1

   * - Error
     - Behavior
   * - Correctable, in any word
     - The data is corrected. The operation writes the corrected row back as its own write,
       so no separate rewrite is queued.
   * - Uncorrectable, in word 2 or 3
     - The meter restarts with full buckets (``Tc = CBS × 2^16``, ``Te = EBS × 2^16``) and
       ``last`` set to the request's timestamp, then the request is applied. A read command
       or a scrub read restarts the meter with ``last = 0``.
   * - Uncorrectable, in word 0 or 1
     - The configuration is replaced by zeros with the lost flag set, and the state restarts
       as above. The meter returns red, without charging, until it is configured again.

An operation that sees errors logs one event on ``mtr_err_*`` four cycles after acceptance
(``KN_EV_ECC_UNCORR`` when any word is uncorrectable, else ``KN_EV_ECC_CORR``), with the
syndrome of the lowest word of that kind. An event raised by a packet's request carries
that packet's ``cl_mtr_seq`` in ``mtr_err_seq``, which the top level passes to the error log
as the event's sequence number. Read commands and scrub reads belong to no packet, so
their events carry zero. A request answered from the journal reads no row and raises no
event.

``ECC_CORRECTED`` and ``ECC_UNCORRECTED`` count codewords, so a row read with three
corrected words adds three. Each kind has a backlog of pulses to send. A row's errors are
added to it four cycles after acceptance, and ``mtr_cnt_corrected`` or
``mtr_cnt_uncorrected`` pulses in every cycle from then on until the backlog is empty. A
single error therefore pulses in the same cycle as its event.

Scrub reads
-----------

A scrub read is a read command without an answer. It checks the meter's row like a demand
read, counts and logs what it finds, and writes the row back through the pipeline, so a
corrected row is rewritten clean and an uncorrectable one restarts the meter as the table
above says. Because the rewrite is the scrub's own write in the read-modify-write
pipeline, it carries the newest tokens of the meter, taken through the bypass from any
older operation still in flight, and never puts back an older row.

Reset
-----

A reset ends every operation in flight without an answer. An operation whose write had not
happened leaves its row as it was, because every write is a whole row in one cycle. The
memory keeps its contents through reset.

Verification
------------

``dv/sva/kn_mtr_chk.sv`` is bound to every instance and checks that requesters hold their
transfers, that no two operations are accepted in consecutive cycles, that nothing is taken
during initialization, that a scrub read is taken only in a slot no port wants, that every
request and command is answered once, in order and after exactly 11 cycles, that a context
never has two requests in flight, that every codeword error gives exactly one counter
pulse, and that the error event comes with the errors of its row.

``make test-mtr-smoke`` runs a short self-checking test against a reference srTCM model
written from the specification. It covers reset and a command in the first cycle after it,
a read of a never-written meter, table initialization, configure and read commands,
random traffic on 51 meters, the same meter at every spacing from 2 to 16 cycles,
timestamps that go back, long idle times, commands mixed into traffic, correctable and
uncorrectable errors in every word through the RAM backdoor, and a reset under traffic.

``make test-mtr`` runs the meter testbench against the shared reference model
(``dv/model/kn_mtr_model``), which also models the journal. Besides the cases of the smoke
test it covers 200,000 random operations, a reissued packet that gets its first run's colors
while the meters keep their tokens, a new packet and a reissue of another packet on the same
context, which are charged, a reissue after the context was given to a packet with the same
sequence number whose first run made no call (``journal_context_reuse``), a packet of six
calls whose last two are refused in the first run and in the reissue, and a reissue of six
calls after a first run of two (``journal_six_calls``), 3,000 random packets of up to seven
calls cut short and reissued on 24 contexts, scrub reads that correct, count once and
rewrite a single-bit error and restart a meter after a double-bit error, a burst of 48 rows
with up to four bad codewords each read back to back, and scrub reads under traffic. The
journal cases compare the token counts of every meter they use with the model after each
step, and the counter case compares the ``mtr_cnt_refused`` pulses with the refused calls.

.. list-table::
   :header-rows: 1

   * - Measurement (``make test-mtr``)
     - Result
   * - Issue rate with a request offered every cycle, scrub reads offered too
     - 2.000 cycles per operation, scrub reads wait (at most one taken before the first request)
   * - Result latency from acceptance
     - 11 cycles for every operation, so 11.00 on average
   * - Mean latency from issue at about a packet's rate
     - 11.45 cycles
   * - ECC burst of 48 rows
     - 113 corrected and 43 uncorrectable codewords counted, as expected, in 137 cycles
   * - Scrub reads taken in 20,000 cycles of traffic at 60% offered load
     - 1,587
   * - Table initialization
     - 32,779 cycles from the pulse to ``mtr_init_busy`` low

Synthesis
---------

``make synth-mtr`` synthesizes ``kn_mtr`` alone in the reference flow with the configuration
in ``syn/mtr`` and then times the netlist at the slow corner with ideal clocks. The build goes
to ``build/mtr/syn``. Each bank has its own address and enable registers, so no net drives
more than the eight macros of a bank. The synthesis guide gives the unit's figures under
Results.
