Control and host path
=====================

Three units connect Kalocsa-NPU to software. ``kn_csr`` is the 32-bit AXI4-Lite slave. It
holds every register of the map, the event counters and the load windows into the
parser microcode, the engine memories and the meters, and it drives each setting to its unit
as a ``cfg_*`` wire. ``kn_err`` collects error events from the units into the error log,
keeps the interrupt causes and drives ``irq``, and it quarantines an engine whose
instruction memory reports a parity error. ``kn_hif`` queues punted packets towards the host
stream and passes injected packets from the host into receive.

The register map, reset values and codes are given in the interface specification. This
guide covers how the registers behave under access, the field widths, the windows, the
error log and the host queues.

Bringing the block up
---------------------

When reset ends, receive is disabled and every engine is quarantined. The slave serves
accesses from the first cycle after reset ends, so you can load the block while it
initializes its internal tables. You bring it up as follows:

1. Poll ``STATUS`` until ``INIT_DONE`` is set.
2. Write the parser microcode through the microcode window.
3. Write the firmware into every engine, either with the imem and dmem broadcast windows or
   engine by engine, and write the 16 ``DISPATCH`` entries.
4. Write ``SEED_LO``, ``SEED_HI``, the table bases and ``BUCKET_LOG2``, configure the meters
   through the meter window, and set ``MAL_ACTION``, ``MIN_FRAME``, ``MAX_FRAME`` and the
   aging registers (``AGE_CTRL``, ``AGE_TIMEOUT``).
5. Write ``CTRL`` with ``TABLE_INIT`` set, also when the DRAM table is already clear, and
   wait until ``STATUS.TABLE_INIT_BUSY`` is clear or interrupt cause 5 is set.
6. Write ``SCRUB_CTRL``.
7. Clear the ``QUARANTINE`` bits of the engines you want in service.
8. Write ``CTRL`` with ``RX_ENABLE`` set.

Register access
---------------

Every access is a whole word. The slave takes one transaction at a time and answers it
before it accepts the next. When a read and a write are offered in the same cycle, the write
is served first. The two low address bits are ignored. A write to a read-only register is
ignored and answered OKAY, and a read of ``LOG_POP`` or of a broadcast window returns zero
with OKAY.

A write has no effect and is answered SLVERR in these cases:

* its ``wstrb`` is not all ones,
* its address is not in the map,
* it targets the microcode window while ``CTRL.RX_ENABLE`` is set,
* it targets the imem or dmem of an engine whose ``QUARANTINE`` bit is clear,
* it targets a broadcast window while any ``QUARANTINE`` bit is clear,
* it targets ``MTR_INDEX``, ``MTR_CIR``, ``MTR_CBS``, ``MTR_EBS`` or ``MTR_CMD`` while
  ``MTR_CMD`` bit 31 is set.

A read of an address that is not in the map returns zero with SLVERR. Reads of the windows
are allowed at any time. A window read that gets no answer within 1,024 cycles is answered
SLVERR with zero data, so the bus is never held by a unit that does not respond. An answer
that arrives after the timeout is discarded.

Field widths
~~~~~~~~~~~~

Bits outside the fields below are not stored and read as zero.

.. list-table:: Stored bits of the read-write registers
   :header-rows: 1

   * - Register
     - Stored bits
     - Notes
   * - ``CTRL``
     - 1:0
     - Bit 2 starts table initialization and reads as 0
   * - ``QUARANTINE``, ``ENG_FAILED``
     - 15:0
     - A parity quarantine sets its bit even when a write clears it in the same cycle
   * - ``WATCHDOG``
     - 15:0
     -
   * - ``SEED_LO``, ``SEED_HI``
     - 31:0
     -
   * - ``BUCKET_BASE_LO``, ``ENTRY_BASE_LO``
     - 31:6
     - Bits 5:0 read as zero, so the bases stay 64-byte aligned
   * - ``BUCKET_BASE_HI``, ``ENTRY_BASE_HI``
     - 7:0
     - Address bits 39:32
   * - ``BUCKET_LOG2``
     - 4:0
     - Values above 19 are not supported
   * - ``MIN_FRAME``, ``MAX_FRAME``
     - 15:0
     -
   * - ``AGE_CTRL``, ``SCRUB_CTRL``
     - 31, 23:0
     - ``SCRUB_CTRL`` resets to 0x00000100, so scrub is off until software enables it
   * - ``AGE_TIMEOUT[c]``
     - 31:0
     -
   * - ``DISPATCH[k]``
     - 12:0
     -
   * - ``MAL_ACTION_LO``
     - 31:2
     - Bits 1:0 belong to code 0 and read as zero
   * - ``MAL_ACTION_HI``
     - 31:0
     -
   * - ``MTR_INDEX``
     - 13:0
     -
   * - ``MTR_CIR``, ``MTR_CBS``, ``MTR_EBS``
     - 23:0
     -
   * - ``MTR_CMD``
     - 2:0
     - The last command written. Bit 31 reads as 1 while a command is in progress.
   * - ``MTR_TC_LO``, ``MTR_TE_LO``, ``MTR_LAST_LO``
     - 31:0
     - Loaded by a read command and also writable
   * - ``MTR_TC_HI``, ``MTR_TE_HI``
     - 7:0
     -
   * - ``MTR_LAST_HI``
     - 15:0
     -
   * - ``IRQ_ENABLE``, ``IRQ_CAUSE``
     - 6:0
     - ``IRQ_CAUSE`` is write-one-to-clear

``HOST_QUEUE`` (0x000C8) is read-only. Bits 7:0 give the beats held in the punt queue and
bits 15:8 the beats held in the inject queue.

Counters 30 and 31 exist in the counter window and no unit counts on them.

Load windows
------------

The microcode window holds 64 words. A write sends one word to the parser on
``csr_ucode_we``, and a read waits for the parser's answer.

The imem window of engine e starts at 0x20000 + 0x2000 × e and the dmem window of thread t
of engine e at 0x80000 + 0x2000 × e + 0x800 × t. Each write is passed to the cluster as one
word on ``csr_imem_we`` or ``csr_dmem_we`` with the engine and the word address. For dmem the
word address carries the thread in bits 10:9. A write to the imem broadcast window goes out
once with ``csr_imem_all`` set. A write to the dmem broadcast window goes out four times in
consecutive cycles, once for each thread, with ``csr_dmem_all`` set, so every thread of every
engine receives the same word. Window writes are answered as soon as they are issued. Every
window output (request, engine, broadcast flag, address and data) is zero in reset and keeps
its value between requests.

Note that a broadcast is refused as a whole while any engine is in service. To reload a
single engine after a parity error, you use that engine's own windows.

Meter window
------------

To configure a meter, you write ``MTR_INDEX``, ``MTR_CIR``, ``MTR_CBS`` and ``MTR_EBS``, then
write ``MTR_CMD`` with bit 0 set, and bit 2 set for color-aware mode. To read a meter, you
write ``MTR_INDEX`` and then ``MTR_CMD`` with bit 1 set. When both bits are set, the
configure is done. A command is offered to the meter unit on ``csr_mtr_valid`` until it is
accepted. ``MTR_CMD`` bit 31 stays set until the meter unit answers, and a read command then
loads ``MTR_TC_*``, ``MTR_TE_*`` and ``MTR_LAST_*``. You poll bit 31 before the next command.
If the meter unit accepts a command but does not answer within 1,024 cycles, bit 31 clears
and the token registers keep their old values.

Table initialization
--------------------

A write of ``CTRL`` with ``TABLE_INIT`` set pulses ``cfg_table_init_start`` for one cycle
only if all of these hold when the write is executed: ``CTRL.RX_ENABLE`` is clear and the
same write leaves it clear, ``STATUS.RX_ENABLE`` is clear, ``STATUS.DRAINED`` is set,
no age check is in flight (``STATUS.AGE_BUSY`` and the ``age_busy`` input both low) and no
initialization is running. Otherwise the bit is ignored and the write is still answered
OKAY. ``STATUS.DRAINED`` is set when receive, the parser, the dispatcher, flow lookup, the
reorder buffer and transmit all report idle and ``age_busy`` is low.
``STATUS.TABLE_INIT_BUSY`` is set from the pulse until every unit that takes part has
dropped its busy signal. Interrupt cause 5 is set when it clears.

Note that the age-busy check covers only checks already in flight. ``kn_age`` must not start
a new age check while ``csr_table_init_busy`` (``STATUS.TABLE_INIT_BUSY``) is high.

Counters
--------

Each unit raises bits of its own ``cnt_event`` vector, one cycle per event, and each vector
has a port of its own on ``kn_csr``. The meter unit has four single-bit ports instead
(``METER_OPS``, ``ECC_CORRECTED``, ``ECC_UNCORRECTED`` and ``METER_REFUSED``). ``kn_csr`` registers every
vector, adds the raised bits of each counter across all sources in the next stage, and adds
that sum to the counter in the stage after, so every event is counted however many units
raise one counter in the same cycle, and in every cycle. A count shows in the register
three cycles after its event. The counters are 32 bits, wrap, and are cleared only by reset.

Transmit raises ``PUNT_FRAMES`` when a punt leaves for the host queue, which can still drop
it, so ``kn_csr`` ignores that bit of transmit's vector and takes ``PUNT_FRAMES`` from
``kn_hif`` alone.

Free counts
-----------

The ``FREE_*`` registers show how many cells, contexts, lock entries, DRAM read slots, idle
threads and reorder slots are free. Each count is a plain wire from its unit, which
``kn_csr`` registers once. The idle threads come as one bit per thread and are counted in
two more register stages, eight threads per group and then the eight groups, so
``FREE_THREADS`` shows the threads as they were three cycles earlier. The registers take the
reset values of the register map while ``rst_n`` is low and follow their units from the
first cycle after it, so during initialization they show what the units report. Writes
are ignored and answered OKAY.

A count is a snapshot and can change between two reads. You compare the counts with their
reset values only after ``STATUS.DRAINED`` is set, where any difference is a leak.

Error log and interrupt
-----------------------

``kn_err`` takes events on nine source ports. Each event carries a code (``KN_EV_*``), the
reporting unit (``KN_UNIT_*``), an engine, a thread, a sequence number, an address or row,
and a syndrome. Events are registered as they arrive and placed in a four-entry queue for
each source. The queues are emptied into the log one entry per cycle in round-robin order,
so nine events in one cycle are all logged. An event that finds its source queue full, or
that leaves its queue while the log is full, is lost and sets cause bit 6.

.. list-table:: Event sources
   :header-rows: 1

   * - Port
     - Source
   * - 0
     - Packet buffer (``kn_pbuf``)
   * - 1
     - Flow-state cache (``kn_fsc``)
   * - 2
     - Flow lookup (``kn_flk``)
   * - 3
     - Engine cluster (``kn_cluster``)
   * - 4
     - Meter unit (``kn_mtr``)
   * - 5
     - Transmit (``kn_tx``)
   * - 6
     - Host path (``kn_hif``)
   * - 7
     - Aging and scrub (``kn_age``)
   * - 8
     - Dispatcher (``kn_dsp``)

A unit that can raise two events in one cycle reports them in consecutive cycles. In the top
level each field of each source is a wire named after its unit (``tx_ev_valid``,
``dsp_ev_seq`` and so on). A field that a unit does not drive is tied there to zero, or to
its unit code, and the unit's own output replaces the tie when it has one.

.. list-table:: Error log entry
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 4:0
     - Event code
   * - 0
     - 11:8
     - Unit
   * - 0
     - 19:16
     - Engine
   * - 0
     - 21:20
     - Thread
   * - 1
     - 8:0
     - Sequence number, or zero
   * - 2
     - 31:0
     - Address or row
   * - 3
     - 31:0
     - Syndrome or extra data

``LOG_DATA`` shows the oldest entry, and all four words read as zero when the log is empty.
A write to ``LOG_POP`` removes that entry, and a pop of an empty log has no effect.

The cause bits are set from the registered events, before they are queued, so a lost
entry never loses its cause. Bit 0 is set in every cycle the log holds an entry, so you can
clear it only after you have emptied the log. ``irq`` is registered and follows
``IRQ_CAUSE & IRQ_ENABLE`` one cycle later.

.. list-table:: Events that set cause bits
   :header-rows: 1

   * - Cause bit
     - Set by
   * - 0
     - The log holding at least one entry
   * - 1
     - ``KN_EV_ECC_UNCORR``
   * - 2
     - ``KN_EV_PARITY``
   * - 3
     - ``KN_EV_THREAD_FAULT``
   * - 4
     - ``KN_EV_AXI_RD_ERR`` and ``KN_EV_AXI_WR_ERR``
   * - 5
     - The end of table initialization
   * - 6
     - A lost event

A ``KN_EV_PARITY`` event also raises ``quarantine_set`` for its engine in the next cycle.
``kn_csr`` sets that bit in both ``QUARANTINE`` and ``ENG_FAILED``, so the engine leaves
service even when no entry could be logged.

Host path
---------

Punted frames arrive from transmit on ``tx_hif_t*``, which carries the frame length in bytes
on ``tx_hif_tlen`` with every beat. The punt queue holds 64 beats. At the first beat of a
frame, ``kn_hif`` admits the frame if all of its beats fit in the free part of the queue, or
if the queue is empty. Otherwise the whole frame is taken from transmit and discarded, and
it is counted in ``PUNT_DROPS`` and reported as a ``KN_EV_PUNT_DROP`` event whose address
word is the length and whose syndrome holds ``tuser`` bits 15:0. An admitted frame is never
cut short on ``m_host_t*``. The host can hold ``m_host_tready`` low for any time.

An admitted frame that fits in the free space never holds off transmit. A frame longer than
64 beats (4,096 bytes) is admitted only into an empty queue, and it holds off transmit while
the host is slower than the frame. ``PUNT_FRAMES`` counts each frame whose last beat is
taken by the host.

``tx_hif_tready`` comes from a flop. A beat that the admission stage cannot take is held in
a one-beat input register, and ``tx_hif_tready`` is low while that register is full. The
admission stage decides on the held beat first, so the punt stream keeps one beat per cycle,
and a long frame that fills the queue is held off one beat later than the queue fills. The
register keeps the admission compare on ``tx_hif_tlen`` out of the ready that ``kn_tx``
uses, because in the block that path would run from the length queue of ``kn_tx`` through
``kn_hif`` and back into the transmit stream.

Injected frames from ``s_host_t*`` pass through a four-beat queue to the second source of
receive (``s_inj_t*``) with ``tuser`` bits 3:0 set to 15. ``s_host_tready`` stays low while
the logic is in reset and until ``STATUS.INIT_DONE`` is set. Receive gives MAC beats
priority, so the inject stream is held off while a MAC frame is being received.

Ports
-----

``kn_csr`` has the AXI4-Lite slave ports ``s_axil_*`` of the top level without ``awprot`` and
``arprot``. Its other ports are listed below. Every output is a register except the AXI
ready signals.

.. list-table:: kn_csr ports
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``cfg_rx_enable``, ``cfg_auto_insert``
     - out
     - 1
     - ``CTRL`` bits 0 and 1
   * - ``cfg_table_init_start``
     - out
     - 1
     - One-cycle start of table initialization
   * - ``cfg_quarantine``, ``cfg_watchdog``, ``cfg_min_frame``, ``cfg_max_frame``
     - out
     - 16
     - Register values
   * - ``cfg_seed``
     - out
     - 64
     - Flow hash seed
   * - ``cfg_bucket_base``, ``cfg_entry_base``
     - out
     - 40
     - Table byte addresses
   * - ``cfg_bucket_log2``
     - out
     - 5
     - Log2 of the bucket count
   * - ``cfg_age_ctrl``, ``cfg_scrub_ctrl``
     - out
     - 32
     - ``AGE_CTRL`` and ``SCRUB_CTRL``
   * - ``cfg_age_timeout``
     - out
     - 256
     - ``AGE_TIMEOUT[c]`` in bits 32c+31:32c
   * - ``cfg_dispatch``
     - out
     - 208
     - ``DISPATCH[k]`` in bits 13k+12:13k
   * - ``cfg_mal_action``
     - out
     - 64
     - Action of code m in bits 2m+1:2m
   * - ``status_init_done``, ``status_rx_enable``
     - in
     - 1
     - ``STATUS.INIT_DONE`` and ``STATUS.RX_ENABLE``
   * - ``rx_idle``, ``fex_idle``, ``dsp_drained``, ``flk_idle``, ``ord_idle``, ``tx_idle``
     - in
     - 1
     - Idle outputs of the units, for ``STATUS.DRAINED``
   * - ``age_busy``
     - in
     - 1
     - An age check is in flight (``STATUS.AGE_BUSY``)
   * - ``flk_init_busy``, ``mtr_init_busy``
     - in
     - 1
     - Units running table initialization
   * - ``csr_table_init_busy``
     - out
     - 1
     - ``STATUS.TABLE_INIT_BUSY``, for ``kn_age``
   * - ``rx_cnt_event``, ``pbuf_cnt_event``, ``fex_cnt_event``, ``dsp_cnt_event``, ``fsc_cnt_event``, ``flk_cnt_event``, ``cl_cnt_event``, ``fmo_cnt_event``, ``tx_cnt_event``, ``hif_cnt_event``, ``age_cnt_event``
     - in
     - 32 each
     - Counter events of each unit
   * - ``mtr_cnt_ops``, ``mtr_cnt_corrected``, ``mtr_cnt_uncorrected``, ``mtr_cnt_refused``
     - in
     - 1
     - Counter events of the meter unit
   * - ``err_quarantine_set``
     - in
     - 16
     - From ``kn_err``
   * - ``hif_queue_status``
     - in
     - 32
     - ``HOST_QUEUE`` value from ``kn_hif``
   * - ``csr_err_*``, ``err_csr_*``
     - out, in
     - see ``kn_err``
     - Cause clear, enable write, log pop and table initialization end, and the values read back
   * - ``csr_ucode_we``, ``csr_ucode_re``, ``csr_ucode_addr``, ``csr_ucode_wdata``
     - out
     - 1, 1, 6, 32
     - Microcode window
   * - ``fex_csr_rvalid``, ``fex_csr_rdata``
     - in
     - 1, 32
     - Microcode read answer
   * - ``csr_imem_we``, ``csr_imem_re``, ``csr_imem_engine``, ``csr_imem_all``, ``csr_imem_addr``, ``csr_imem_wdata``
     - out
     - 1, 1, 4, 1, 11, 32
     - imem window
   * - ``csr_dmem_we``, ``csr_dmem_re``, ``csr_dmem_engine``, ``csr_dmem_all``, ``csr_dmem_addr``, ``csr_dmem_wdata``
     - out
     - 1, 1, 4, 1, 11, 32
     - dmem window
   * - ``cl_csr_rvalid``, ``cl_csr_rdata``
     - in
     - 1, 32
     - imem and dmem read answer
   * - ``csr_mtr_valid``, ``csr_mtr_ready``
     - out, in
     - 1
     - Meter command handshake
   * - ``csr_mtr_write``, ``csr_mtr_aware``, ``csr_mtr_index``, ``csr_mtr_cir``, ``csr_mtr_cbs``, ``csr_mtr_ebs``
     - out
     - 1, 1, 14, 24, 24, 24
     - Configure (1) or read (0), and the configuration
   * - ``mtr_csr_rvalid``, ``mtr_csr_tc``, ``mtr_csr_te``, ``mtr_csr_last``
     - in
     - 1, 40, 40, 48
     - Answer to every command
   * - ``pbuf_free_count``, ``dsp_free_contexts``, ``dsp_free_locks``, ``flk_free_slots``, ``ord_free_slots``
     - in
     - 12, 9, 9, 8, 10
     - Free counts of the units, shown in the ``FREE_*`` registers
   * - ``cl_dsp_idle``
     - in
     - 64
     - Idle threads, counted into ``FREE_THREADS``

.. list-table:: kn_err ports
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``ev_valid``
     - in
     - 9
     - One event per source and cycle
   * - ``ev_code``, ``ev_unit``, ``ev_engine``, ``ev_thread``, ``ev_seq``
     - in
     - 5, 4, 4, 2, 9 per source
     - Entry fields, source s in the s-th slice
   * - ``ev_addr``, ``ev_syndrome``
     - in
     - 32 per source
     - Entry words 2 and 3
   * - ``table_init_done``
     - in
     - 1
     - From ``kn_csr``, sets cause bit 5
   * - ``csr_err_cause_clear``
     - in
     - 7
     - Bits written as 1 to ``IRQ_CAUSE``, for one cycle
   * - ``csr_err_enable_we``, ``csr_err_enable_wdata``
     - in
     - 1, 7
     - ``IRQ_ENABLE`` write
   * - ``csr_err_log_pop``
     - in
     - 1
     - ``LOG_POP`` write
   * - ``err_csr_cause``, ``err_csr_enable``, ``err_csr_log_count``
     - out
     - 7, 7, 6
     - Register values
   * - ``err_csr_log_data``
     - out
     - 128
     - Oldest entry, word i in bits 32i+31:32i
   * - ``quarantine_set``
     - out
     - 16
     - Engines to quarantine
   * - ``irq``
     - out
     - 1
     - Interrupt

.. list-table:: kn_hif ports
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``init_done``
     - in
     - 1
     - ``STATUS.INIT_DONE``
   * - ``tx_hif_t*``
     - in
     - 512 data
     - Punt stream from transmit, with ``tx_hif_tlen`` (14) the frame length
   * - ``m_host_t*``
     - out
     - 512 data
     - Punt stream to the host
   * - ``s_host_t*``
     - in
     - 512 data
     - Inject stream from the host
   * - ``s_inj_t*``
     - out
     - 512 data
     - Inject stream to receive
   * - ``cnt_event``
     - out
     - 32
     - Counter events ``PUNT_FRAMES`` and ``PUNT_DROPS``
   * - ``hif_ev_valid``, ``hif_ev_code``, ``hif_ev_unit``, ``hif_ev_addr``, ``hif_ev_syndrome``
     - out
     - 1, 5, 4, 32, 32
     - Punt drop event for ``kn_err``
   * - ``hif_queue_status``
     - out
     - 32
     - ``HOST_QUEUE`` value

Verification
------------

``make test-csr-smoke`` drives ``kn_csr`` and ``kn_err`` through the bus with the bound
checkers enabled. It covers an access in the first cycle after reset, every reset value,
the stored bits of every read-write register, every SLVERR case above, the write-first
rule, table initialization (refused while any unit is busy, while receive is enabled and
during an age check), ``DRAINED`` and ``AGE_BUSY``, every window, the bus timeout, the meter
commands, quarantine by parity, the cause bits, every field of every error source in the
log, the log with a burst and an overflow, and the free counts (random counts and idle
vectors read back, writes ignored, and a count that changes every cycle read within five
cycles). The counters are checked against a count of
the events driven: every source raising every counter in the same cycle for 200 cycles,
random events on every source at three densities for 3,000 cycles each, and events held
while the bus reads.
``make test-hif-smoke`` sends punted frames of 60 to 9,100 bytes against a host that is
always ready, slow or mostly stalled, and injected frames under receive backpressure. A
model of the admission rule decides which frames must arrive, and every arriving beat,
the drop and frame counts, and the inject port are checked. ``make test-regs-header``
checks every value of the C register header against the RTL, and it fails on any name
that is missing on one side.

``make test-sys`` also runs the host path and control cases on the whole block, each
compared with the reference model frame by frame, with the counters, the flow table and
the port protocols checked at the end.

.. list-table:: Host path and control cases of the system test
   :header-rows: 1

   * - Case
     - What it does
   * - ``host_punt_full``
     - Long punted frames behind a host that is ready in 3% of cycles. Punts are dropped,
       ``PUNT_DROPS`` equals the punts that never arrive, and each drop is logged while the
       log has room.
   * - ``host_backpressure_full_rate``
     - 256-byte frames at line rate from the MAC, one in eight punted, while the host holds
       the punt stream low for 300 cycles at a time, on average once every 100 ready cycles.
       Receive is never held off, and every forwarded frame arrives.
   * - ``host_inject_interleaved``
     - MAC frames that are forwarded and injected frames that are punted back, offered on
       both streams at once. ``INJECT_FRAMES`` counts every injected frame.
   * - ``host_inject_to_mac``
     - MAC and injected frames on both streams at once, all forwarded to the MAC. Each
       output is matched by its ``tuser`` and bytes, because which of two frames that end
       close together on the two streams is numbered first is not visible at the ports, and
       order is checked within each stream.
   * - ``host_inject_malformed``
     - The malformed, truncated, runt and oversize frames of the parser cases, from the host
       alone, with the malformed actions of the ``malformed`` case.
   * - ``host_engine_reload``
     - Writes to the imem and dmem of an engine in service, the broadcast windows and the
       microcode while receive is enabled are refused with SLVERR and change nothing. One
       engine is quarantined, reloaded and read back, the microcode is reloaded with
       receive disabled, and the traffic is then run again on that engine alone.
   * - ``host_table_init``
     - ``TABLE_INIT`` is ignored while receive is enabled and while packets are in flight,
       then runs. Every bucket and the sampled meters are cleared, and the same traffic
       behaves as on a fresh table.
   * - ``host_reset_ports``
     - A reset while both input streams carry traffic. A frame on each input stream and a
       read on the slave are offered in the first cycle after ``rst_n`` rises. No port is
       ready before the logic leaves reset, the read is answered, both frames are dropped
       as ``RX_DROP_DISABLED``, and traffic on both streams passes after a new bring-up.
