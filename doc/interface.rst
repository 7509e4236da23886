Kalocsa-NPU interface specification
===================================

Kalocsa-NPU processes the frames of one 100 GbE port between the MAC and the host.
Every frame you send on the receive stream either leaves on the MAC transmit stream,
leaves on the host punt stream, or is dropped and counted. Firmware that you load into
the engines decides the outcome of each well-formed frame, and the block keeps the flow
state that firmware reads and writes in a flow table in DRAM behind an on-chip cache.

This document gives everything that is seen at the ports and registers. Sizes, codes and
field positions are defined once in the localparam include files of the RTL
(``rtl/include``) and in the C register header (``sw/include/kn_regs.h``). The tables
below repeat them, and a test checks that the C header matches the RTL.

Clock and reset
---------------

The block has one clock (``clk``, 575 MHz) and one asynchronous active-low reset
(``rst_n``). The reset is synchronized on deassertion inside the block, so the logic
leaves reset on the third rising edge after ``rst_n`` rises. There is one clock domain,
so a reset always resets the whole block.

While the logic is in reset, every ``tready``, ``awready``, ``wready`` and ``arready``
output is low, every ``tvalid``, ``awvalid``, ``wvalid``, ``arvalid``, ``bvalid`` and
``rvalid`` output is low, and ``irq`` is low. No port accepts a transfer while the logic
behind it is in reset.

The DRAM controller, the AXI4-Lite master and the partners of the four streams must be in
reset whenever ``rst_n`` is low (AXI4, AXI4-Lite and AXI4-Stream each have one ARESETn for
both ends). A reset of the block alone, with a transfer outstanding at a partner that stays
out of reset, is not supported.

When reset ends the block initializes its free cell list, cache valid bits, lock table and
reorder buffer by itself. This takes at most 4,096 cycles and is reported by
``STATUS.INIT_DONE``. The cache's tag rows and the meters keep their power-up content until
table initialization. The receive and inject streams keep ``tready`` low until
initialization is done. The AXI4-Lite slave serves accesses from the first cycle after
reset ends, including during initialization.

When reset ends, receive is disabled (``CTRL.RX_ENABLE`` is 0) and every engine is
quarantined (``QUARANTINE`` is all ones), so no frame meets unloaded firmware or unset
table registers. You bring the block up in this order:

1. Wait for ``STATUS.INIT_DONE``.
2. Load the microcode, the imem and dmem of the engines, and the dispatch table.
3. Set the table bases, bucket count, hash seed and meter configuration, and run table
   initialization, also when the DRAM table is already clear.
4. Release the engines by clearing their ``QUARANTINE`` bits.
5. Set ``CTRL.RX_ENABLE``.

Ports
-----

.. list-table:: Top-level ports of ``kn_top``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 575 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``s_mac_t*``
     - in
     - 512 data
     - AXI4-Stream receive from the MAC (``tvalid``, ``tready``, ``tdata``, ``tkeep``, ``tlast``, ``tuser``)
   * - ``m_mac_t*``
     - out
     - 512 data
     - AXI4-Stream transmit to the MAC
   * - ``s_host_t*``
     - in
     - 512 data
     - AXI4-Stream of packets injected by the host
   * - ``m_host_t*``
     - out
     - 512 data
     - AXI4-Stream of packets punted to the host
   * - ``m_axi_*``
     - master
     - 512 data, 40 address, 7 ID
     - AXI4 master to the flow-table DRAM
   * - ``s_axil_*``
     - slave
     - 32 data, 20 address
     - AXI4-Lite slave for control, program load and error logs
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, level

Streams
~~~~~~~

All four streams carry whole frames without the FCS. Byte 0 of a frame is in
``tdata[7:0]`` of its first beat, and every beat but the last has all 64 ``tkeep`` bits
set. The last beat has ``tlast`` set and a contiguous run of low ``tkeep`` bits. ``tuser``
is 64 bits wide and is valid on every beat. The block samples it on the last beat of a
received frame and drives the same value on every beat of a transmitted frame, except that
the ``error`` bit of an aborted frame is set on its last beat only, because the error is
found while the frame is already being sent.

.. list-table:: tuser fields
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``port``
     - Ingress port on receive, egress port on transmit. Frames injected by the host are given port 15.
   * - 4
     - ``error``
     - Receive: the MAC saw an error, and the frame is dropped. Transmit and punt: the frame was aborted, and its data is not to be trusted.
   * - 15:8
     - ``reason``
     - Punt stream only: the punt reason code. Zero on the other streams.
   * - 63:16
     - ``timestamp``
     - Ingress time in nanoseconds. Meter refill uses it, so it must not decrease from frame to frame on one source.

The receive stream is never backpressured except in reset and during initialization.
The transmit and punt streams accept backpressure for any time. The inject stream is
backpressured when the inject queue is full, which happens when MAC beats arrive in
consecutive cycles, because receive takes an injected beat only in a cycle without a MAC
beat.

AXI4 DRAM master
~~~~~~~~~~~~~~~~

The master's signals are named ``m_axi_`` followed by the AXI4 name: ``awid``, ``awaddr``,
``awlen``, ``awsize``, ``awburst``, ``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wlast``,
``wvalid``, ``wready``, ``bid``, ``bresp``, ``bvalid``, ``bready``, ``arid``, ``araddr``,
``arlen``, ``arsize``, ``arburst``, ``arvalid``, ``arready``, ``rid``, ``rdata``, ``rresp``,
``rlast``, ``rvalid`` and ``rready``. Other AXI4 signals are not present and take their
defaults. Every transfer is one 64-byte beat (``axlen`` 0, ``axsize`` 6, ``axburst`` INCR) at a
64-byte aligned address. Reads use ``arid`` equal to the read-slot index, up to 128
outstanding, and their data may return in any order across IDs. Writes to one 64-byte
line are issued in order with one AXI ID. Bucket-slot writes use byte strobes. Entry-line
writes set every strobe. ``rresp`` or ``bresp`` of SLVERR or DECERR is handled as
described under Errors.

AXI4-Lite slave
~~~~~~~~~~~~~~~

The slave's signals are ``s_axil_awaddr``, ``awvalid``, ``awready``, ``wdata``, ``wstrb``,
``wvalid``, ``wready``, ``bresp``, ``bvalid``, ``bready``, ``araddr``, ``arvalid``, ``arready``,
``rdata``, ``rresp``, ``rvalid`` and ``rready``, with the ``s_axil_`` prefix on each. There are
no ``prot`` signals. The slave has a 20-bit byte address, 32-bit data and ``wstrb``. Registers are accessed
as whole words and a write with ``wstrb`` other than all ones is answered with SLVERR
and has no effect. The slave accepts one transaction at a time, and a read and a write
that are presented in the same cycle are served write first. An access to an address
that is not in the map returns SLVERR, and a read of it returns zero. The two low address
bits are ignored. A write to a read-only register is ignored and answered OKAY, and a read
of a write-only register or a broadcast window returns zero with OKAY. An access that the
unit behind it does not answer within 1,024 cycles is answered SLVERR.

Register map
------------

.. list-table:: Control and status registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00000
     - ``ID``
     - RO
     - 0x4B4E0100
     - Block identifier and version
   * - 0x00004
     - ``CTRL``
     - RW
     - 0
     - Bit 0 ``RX_ENABLE``, bit 1 ``AUTO_INSERT``, bit 2 ``TABLE_INIT`` (write 1 to start, reads as 0)
   * - 0x00008
     - ``STATUS``
     - RO
     - 0
     - Bit 0 ``INIT_DONE``, bit 1 ``DRAINED``, bit 2 ``TABLE_INIT_BUSY``, bit 3 ``RX_ENABLE`` as seen by receive, bit 4 ``AGE_BUSY`` (an age check is in flight)
   * - 0x0000C
     - ``QUARANTINE``
     - RW
     - 0xFFFF
     - One bit per engine. A set bit keeps the engine out of service.
   * - 0x00010
     - ``WATCHDOG``
     - RW
     - 256
     - Instruction limit per packet for every thread (1 to 65,535)
   * - 0x00014, 0x00018
     - ``SEED_LO``, ``SEED_HI``
     - RW
     - 0
     - 64-bit flow hash seed
   * - 0x0001C, 0x00020
     - ``BUCKET_BASE_LO``, ``_HI``
     - RW
     - 0
     - Byte address of bucket 0 (bits 39:0, 64-byte aligned)
   * - 0x00024, 0x00028
     - ``ENTRY_BASE_LO``, ``_HI``
     - RW
     - 0
     - Byte address of entry 0 (bits 39:0, 64-byte aligned)
   * - 0x0002C
     - ``BUCKET_LOG2``
     - RW
     - 0
     - Log2 of the bucket count, 0 to 19
   * - 0x00030
     - ``MIN_FRAME``
     - RW
     - 60
     - Shorter frames are dropped as runts
   * - 0x00034
     - ``MAX_FRAME``
     - RW
     - 9216
     - Longer frames are dropped as oversize
   * - 0x00038
     - ``AGE_CTRL``
     - RW
     - 0
     - Bit 31 enables aging. Bits 23:0 give the cycles between two bucket visits.
   * - 0x0003C
     - ``ENG_FAILED``
     - RW1C
     - 0
     - One bit per engine that was quarantined by an imem parity error
   * - 0x00040 + 4c
     - ``AGE_TIMEOUT[c]``
     - RW
     - 0
     - Idle timeout of aging class c (0 to 7) in stamp units (2^20 ns)
   * - 0x00060
     - ``SCRUB_CTRL``
     - RW
     - 0x00000100
     - Bit 31 enables scrub. Bits 23:0 give the cycles between two scrub reads. Scrub is off at reset, because rows that were never written since reset read as uncorrectable. You enable it after table initialization.
   * - 0x00064
     - ``FREE_CELLS``
     - RO
     - 2048
     - Free cells of the packet buffer
   * - 0x00068
     - ``FREE_CONTEXTS``
     - RO
     - 256
     - Free packet contexts of the dispatcher, those offered to the parser included. The parser keeps one context while it waits for a frame, so a drained block reads 255.
   * - 0x0006C
     - ``FREE_LOCKS``
     - RO
     - 256
     - Free entries of the lock table
   * - 0x00070
     - ``FREE_READ_SLOTS``
     - RO
     - 128
     - Free DRAM read slots of flow lookup
   * - 0x00074
     - ``FREE_THREADS``
     - RO
     - 64
     - Idle engine threads, those of quarantined engines included
   * - 0x00078
     - ``FREE_ORDER_SLOTS``
     - RO
     - 512
     - Free slots of the reorder buffer (sequence numbers not in flight)
   * - 0x00080 + 4k
     - ``DISPATCH[k]``
     - RW
     - 0
     - Entry byte address in imem for packet class k (0 to 15)
   * - 0x000C0, 0x000C4
     - ``MAL_ACTION_LO``, ``_HI``
     - RW
     - 0
     - Two bits per malformed code: codes 0 to 15 in ``_LO``, 16 to 31 in ``_HI``
   * - 0x000C8
     - ``HOST_QUEUE``
     - RO
     - 0
     - Bits 7:0 beats in the punt queue, bits 15:8 beats in the inject queue
   * - 0x00100 to 0x00128
     - ``MTR_*``
     - RW
     - 0
     - Meter configuration window, see Meters
   * - 0x01000 + 4n
     - ``COUNTER[n]``
     - RO
     - 0
     - 32-bit event counters, wrapping, see Counters
   * - 0x02000
     - ``IRQ_CAUSE``
     - RW1C
     - 0
     - Interrupt cause bits
   * - 0x02004
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Interrupt enable mask
   * - 0x02008
     - ``LOG_COUNT``
     - RO
     - 0
     - Entries in the error log FIFO
   * - 0x0200C + 4i
     - ``LOG_DATA[i]``
     - RO
     - 0
     - Word i (0 to 3) of the oldest error log entry
   * - 0x0201C
     - ``LOG_POP``
     - WO
     - 
     - Any write removes the oldest entry

.. list-table:: Load windows
   :header-rows: 1

   * - Offset
     - Window
     - Description
   * - 0x04000 to 0x040FF
     - Microcode
     - 64 words of parser microcode. Writes return SLVERR while ``CTRL.RX_ENABLE`` is set.
   * - 0x20000 + 0x2000e
     - imem of engine e
     - 8 KB per engine. Writes return SLVERR unless the engine is quarantined.
   * - 0x40000 to 0x41FFF
     - imem broadcast
     - Write only. Writes every engine, and returns SLVERR without writing if any engine is in service.
   * - 0x80000 + 0x2000e + 0x800t
     - dmem of thread t of engine e
     - 2 KB per thread. Writes return SLVERR unless the engine is quarantined.
   * - 0xA0000 to 0xA07FF
     - dmem broadcast
     - Write only. Writes the same offset in every thread of every engine, and returns SLVERR without writing if any engine is in service.

Reads of imem and dmem through the windows return the stored word and are allowed at any
time. An imem read does not check parity.

Malformed actions
~~~~~~~~~~~~~~~~~

Each malformed code has a 2-bit action. Code 0 (no error) always takes action 0.

.. list-table:: Malformed actions
   :header-rows: 1

   * - Value
     - Action
   * - 0
     - Dispatch to firmware with flow handling, as a well-formed packet would be
   * - 1
     - Dispatch to firmware without flow handling (status ``NO_FLOW``, no lock taken)
   * - 2
     - Drop, without dispatch, and count in ``OUT_DROPS``
   * - 3
     - Punt to the host unmodified, without dispatch, with reason 0xC0 + code

Counters
~~~~~~~~

Each counter is 32 bits and wraps. Counter n is read at 0x01000 + 4n.

.. list-table:: Counters
   :header-rows: 1

   * - n
     - Name
     - Counts
   * - 0
     - ``RX_FRAMES``
     - Frames from the MAC given a sequence number
   * - 1
     - ``RX_DROP_MAC_ERROR``
     - Frames dropped because ``tuser.error`` was set
   * - 2
     - ``RX_DROP_NO_CELL``
     - Frames dropped because the buffer ran out of cells or sequence numbers
   * - 3
     - ``RX_DROP_RUNT``
     - Frames shorter than ``MIN_FRAME``
   * - 4
     - ``RX_DROP_OVERSIZE``
     - Frames longer than ``MAX_FRAME``
   * - 5
     - ``RX_DROP_DISABLED``
     - Frames received while ``RX_ENABLE`` was clear
   * - 6
     - ``INJECT_FRAMES``
     - Frames from the host given a sequence number
   * - 7
     - ``MALFORMED``
     - Packets with a malformed code other than 0
   * - 8
     - ``TABLE_FULL``
     - Inserts that found their bucket full
   * - 9
     - ``LOOKUP_ERROR``
     - Lookups ended by a DRAM read error
   * - 10
     - ``INSERTS``
     - Entries inserted
   * - 11
     - ``DELETES``
     - Entries deleted, including by aging
   * - 12
     - ``CACHE_HITS``
     - State lookups served on chip
   * - 13
     - ``CACHE_MISSES``
     - State lookups that read DRAM
   * - 14
     - ``TX_FRAMES``
     - Frames sent to the MAC
   * - 15
     - ``TX_ABORTED``
     - Frames sent with ``tuser.error`` after an uncorrectable buffer read
   * - 16
     - ``PUNT_FRAMES``
     - Frames sent to the host
   * - 17
     - ``PUNT_DROPS``
     - Punts dropped because the punt queue was full
   * - 18
     - ``OUT_DROPS``
     - Packets that left no output (no result word, only drop destinations, or a malformed drop action), once per packet
   * - 19
     - ``THREAD_FAULTS``
     - Threads killed by the watchdog or a fault
   * - 20
     - ``ECC_CORRECTED``
     - Corrected single-bit errors in any SECDED memory
   * - 21
     - ``ECC_UNCORRECTED``
     - Uncorrectable errors in any SECDED memory
   * - 22
     - ``PARITY``
     - imem parity errors
   * - 23
     - ``AXI_ERRORS``
     - SLVERR or DECERR responses from DRAM
   * - 24
     - ``AGED``
     - Flows deleted by aging
   * - 25
     - ``METER_OPS``
     - Meter operations
   * - 26
     - ``AGE_CHECKS``
     - Age checks that reached the lock stage
   * - 27
     - ``AGE_SKIPPED``
     - Age checks skipped because the flow's lock was held
   * - 28
     - ``SCRUB_PASSES``
     - Completed scrub passes over every SECDED memory
   * - 29
     - ``PAIR_FAILED``
     - Partner pair commands that failed
   * - 30
     - ``METER_REFUSED``
     - Meter calls refused because the packet had made four calls in the run

Interrupt and error log
~~~~~~~~~~~~~~~~~~~~~~~

``irq`` is high while any bit of ``IRQ_CAUSE & IRQ_ENABLE`` is set. A cause bit is set by
its event and cleared by writing 1 to it. If an event and a clearing write meet in one
cycle, the bit stays set.

.. list-table:: Interrupt causes
   :header-rows: 1

   * - Bit
     - Cause
   * - 0
     - The error log is not empty
   * - 1
     - An uncorrectable ECC error
   * - 2
     - An imem parity error
   * - 3
     - A thread fault or watchdog kill
   * - 4
     - A DRAM read or write error
   * - 5
     - Table initialization finished
   * - 6
     - An error log entry was lost because the log was full

The error log holds 32 entries of four words. A new event while the log is full is lost
and sets cause bit 6. Word 0 holds the event code (bits 4:0), the unit (bits 11:8), the
engine (bits 19:16) and the thread (bits 21:20). Word 1 holds the sequence number (bits
8:0) or zero. Word 2 holds the address or row and word 3 the syndrome or extra data. For
codes 4 and 5 word 2 is the line address of the failed transfer (byte address bits 37:6).

.. list-table:: Error log event codes
   :header-rows: 1

   * - Code
     - Event
   * - 0
     - Corrected single-bit error in a SECDED memory
   * - 1
     - Uncorrectable error in a SECDED memory
   * - 2
     - imem parity error
   * - 3
     - Thread fault or watchdog kill
   * - 4
     - DRAM read error (SLVERR or DECERR)
   * - 5
     - DRAM write error
   * - 6
     - Not used. A full bucket is counted in ``TABLE_FULL`` and not logged.
   * - 7
     - Punt dropped because the punt queue was full
   * - 8
     - Frame sent with ``tuser.error`` after an uncorrectable buffer read
   * - 9
     - Partner pair command failed
   * - 10
     - Poison write of a dirty line whose tag was lost

The unit field holds 0 receive, 1 packet buffer, 2 parser, 3 dispatcher, 4 cache, 5 flow
lookup, 6 engines, 7 meters, 8 editor, 9 reorder buffer, 10 transmit, 11 host path or 12
aging and scrub. Only codes 1 to 5 set a cause bit of their own.

Engines and threads
-------------------

Each of the 16 engines runs RV32IM with four threads. A thread's data address space
holds its 2 KB dmem at 0x0000 to 0x07FF and its 32-word I/O bank at 0x1000 to 0x107F.
Instructions are fetched from the engine's 8 KB imem at byte addresses 0x0000 to
0x1FFF, which is not reachable by loads and stores. Any other data address, a misaligned
access, an illegal instruction, ECALL, EBREAK, or a fetch outside imem kills the thread.
Loads and stores of bytes, halfwords and words are allowed anywhere in dmem and the bank,
little-endian.

A thread is free, running, or waiting for its retire read. The dispatcher writes the bank
of a free thread, and the thread starts at the entry address that ``DISPATCH`` gives for
the packet's class, with every general register cleared to zero except ``sp``, which is
set to 0x0800. dmem keeps its contents from packet to packet.

Custom instructions
~~~~~~~~~~~~~~~~~~~

The three custom instructions use the custom-0 opcode (0001011) in R-type form with
``funct7`` zero. Any other ``funct3`` or a non-zero ``funct7`` is illegal.

.. list-table:: custom-0 instructions
   :header-rows: 1

   * - Instruction
     - funct3
     - Operands
     - Effect
   * - ``done``
     - 000
     - rs1
     - Ends the packet. rs1 bits 2:0 give the disposition and bits 6:4 the aging class. The thread waits for its retire read.
   * - ``meter``
     - 001
     - rd, rs1, rs2
     - rs1 bits 13:0 give the meter index. rs2 bits 15:0 give the byte count and bits 17:16 the pre-color. The thread stalls until the color (0 green, 1 yellow, 2 red) is written to rd. The fifth and every later call of one run write 3 (``REFUSED``) to rd and charge no meter (see Meters, "Meter journal").
   * - ``emit``
     - 010
     - rs1
     - Writes rs1 to the next result register. A third ``emit`` for one packet kills the thread.

The meter request also carries the packet's ingress timestamp, taken from bank words 2
and 3 as the dispatcher wrote them.

Watchdog
~~~~~~~~

Each thread counts the instructions it executes for one packet. When the count reaches
``WATCHDOG`` without a ``done``, the thread is killed. A thread stalled in ``meter`` or in
the divider does not count while it waits.

Dispositions
~~~~~~~~~~~~

.. list-table:: done dispositions
   :header-rows: 1

   * - Value
     - Name
     - Effect on the flow
   * - 0
     - ``write``
     - The state words (bank words 28 to 31) become the flow's new state.
   * - 1
     - ``discard``
     - The flow's state is left as it was.
   * - 2
     - ``insert``
     - A flow that was not found is inserted with the state words. For a flow that exists it acts as ``write``.
   * - 3
     - ``delete``
     - The flow's entry is removed.
   * - 4
     - ``relearn``
     - The state words replace the flow's state and clear its poison.

Values 5 to 7 act as ``discard``. The aging class is stored with the flow at every
retire, whatever the disposition, unless the flow is deleted. A killed thread has no
``done``, so its packet changes neither the state words nor the aging class, and a packet
dispatched with status ``ALIAS`` changes neither of them in the other flow's line. A packet dispatched with
status ``NO_FLOW`` has no flow, and its disposition is ignored.

I/O bank
--------

The bank is 32 words. The dispatcher writes all 32 before the thread starts, and the
retire read collects all 32 after ``done``. Words are little-endian. Addresses and keys
are kept as byte strings in network order, so their first byte is at the lowest address.
Other values are integers.

.. list-table:: Bank at dispatch
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 3:0
     - Lookup status (see Status codes)
   * - 0
     - 7:4
     - Packet class
   * - 0
     - 15:8
     - Malformed code
   * - 0
     - 19:16
     - Ingress port
   * - 0
     - 20
     - Direction: 1 if the packet's source is address B of the key
   * - 0
     - 22:21
     - Key type (0 none, 1 IPv4, 2 IPv6)
   * - 0
     - 25:24
     - Number of VLAN tags (0 to 2)
   * - 0
     - 26
     - IPv4 options present
   * - 0
     - 27
     - IPv4 fragment (MF set or offset non-zero)
   * - 0
     - 28
     - The packet was reissued after an engine failure
   * - 1
     - 13:0
     - Frame length in bytes
   * - 1
     - 31:16
     - EtherType after the VLAN tags
   * - 2
     - 31:0
     - Ingress timestamp bits 31:0
   * - 3
     - 15:0
     - Ingress timestamp bits 47:32
   * - 3
     - 31:16
     - Outer VLAN TCI, or zero
   * - 4
     - 15:0
     - Inner VLAN TCI, or zero
   * - 4
     - 23:16
     - IPv4 TTL or IPv6 hop limit
   * - 4
     - 31:24
     - IPv4 TOS or IPv6 traffic class
   * - 5
     - 7:0
     - L4 protocol (last next header for IPv6)
   * - 5
     - 15:8
     - TCP flags, or ICMP type
   * - 5
     - 23:16
     - L3 header offset in bytes
   * - 5
     - 31:24
     - L4 header offset in bytes
   * - 6
     - 15:0
     - L4 source port (ICMP identifier for echo)
   * - 6
     - 31:16
     - L4 destination port
   * - 7
     - 31:0
     - TCP sequence number
   * - 8 to 11
     - 
     - Source address (IPv4 in word 8, words 9 to 11 zero)
   * - 12 to 15
     - 
     - Destination address (IPv4 in word 12, words 13 to 15 zero)
   * - 16 to 25
     - 
     - Flow key (40 bytes)
   * - 26 to 27
     - 
     - Hardware word of the entry (valid, poison, aging class, last-seen stamp)
   * - 28 to 31
     - 
     - Flow state (16 bytes)

Fields that the packet does not have are zero. Words 16 to 31 are the flow's 64-byte
entry line as described under Flow table. Word 27 holds the last-seen stamp as it was
before this packet's lookup (zero for ``NEW``), so firmware can see how long the flow was idle. For status ``NOT_FOUND``, ``TABLE_FULL``,
``LOOKUP_ERROR`` and ``NO_FLOW`` the key is the packet's own and words 26 to 31 are zero.

.. list-table:: Bank at retire
   :header-rows: 1

   * - Word
     - Field
     - Used when
   * - 8 to 11
     - New source address
     - A result word sets ``SRC_ADDR``
   * - 12 to 15
     - New destination address
     - A result word sets ``DST_ADDR``
   * - 16
     - New source port (bits 15:0) and destination port (bits 31:16)
     - A result word sets ``SRC_PORT`` or ``DST_PORT``
   * - 17
     - VLAN TCI to push (bits 15:0)
     - A result word sets ``VLAN_PUSH``
   * - 18 to 19
     - New destination MAC (bytes 72 to 77 of the bank)
     - A result word sets ``DST_MAC``
   * - 20 to 21
     - New source MAC (bytes 80 to 85 of the bank)
     - A result word sets ``SRC_MAC``
   * - 28 to 31
     - Flow state
     - The disposition is ``write``, ``insert`` or ``relearn``

The key that is stored with the flow comes from the packet's context, never from the bank,
so firmware can reuse words 16 to 25 for edit values.

Result words and edits
----------------------

Each ``emit`` writes one result word, and each result word describes one output packet. A
packet whose thread emits no result word is dropped. Outputs are sent in emit order, and
both outputs of a packet are sent before any output of the next packet in sequence order.

.. list-table:: Result word
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``DEST``
     - 0 drop, 1 MAC, 2 host, 3 drop
   * - 7:2
     - ``REASON``
     - Punt reason for the host stream (0 to 63)
   * - 8
     - ``DST_MAC``
     - Rewrite the destination MAC
   * - 9
     - ``SRC_MAC``
     - Rewrite the source MAC
   * - 10
     - ``SRC_ADDR``
     - Rewrite the IP source address
   * - 11
     - ``DST_ADDR``
     - Rewrite the IP destination address
   * - 12
     - ``SRC_PORT``
     - Rewrite the TCP or UDP source port
   * - 13
     - ``DST_PORT``
     - Rewrite the TCP or UDP destination port
   * - 14
     - ``TTL_DEC``
     - Decrement the IPv4 TTL or IPv6 hop limit
   * - 15
     - ``DSCP``
     - Replace the DSCP with bits 21:16
   * - 21:16
     - ``DSCP_VALUE``
     - New DSCP
   * - 22
     - ``VLAN_PUSH``
     - Push an 802.1Q tag (TPID 0x8100) with the TCI from bank word 17
   * - 23
     - ``VLAN_POP``
     - Remove the outer VLAN tag

The editor applies the edits in this order: VLAN pop, VLAN push, MAC rewrite, address and
port rewrite, TTL decrement, DSCP. It updates the IPv4 header checksum and the TCP, UDP and
ICMPv6 checksums incrementally (RFC 1624), so an incoming checksum error is preserved. A UDP
checksum of zero over IPv4 stays zero. ICMP over IPv4 has no pseudo-header and is not
changed by address edits. Edits that do not apply to the packet (an address edit on a
non-IP frame, a port edit on a packet without TCP or UDP, a VLAN pop without a tag, a TTL
decrement of zero) are skipped, and the rest of the output is sent. A TTL decrement that
reaches zero still sends the packet, and firmware is expected to check the TTL. A UDP
checksum that becomes zero through an edit is sent as 0xFFFF. A frame that a VLAN pop makes
shorter than 60 bytes is sent without padding. Each output
is edited from the original frame, never from the other output.

Transmitted frames carry the ingress ``timestamp`` in ``tuser``, port 0 on the MAC stream,
and the ingress port and the reason on the punt stream. A packet punted by the hardware (a fault or a
malformed action) is sent to the host unmodified, and its result words are ignored.

Flow state
----------

Flow key
~~~~~~~~

The flow key is 40 bytes. It is the canonical 5-tuple, ordered so that both directions of
a connection give one key.

.. list-table:: Flow key bytes
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 15
     - Address A (IPv4 in bytes 12 to 15, bytes 0 to 11 zero)
   * - 16 to 31
     - Address B
   * - 32 to 33
     - Port A, network order
   * - 34 to 35
     - Port B, network order
   * - 36
     - Protocol
   * - 37
     - Key type (1 IPv4, 2 IPv6)
   * - 38 to 39
     - Zero

A is the source and B the destination when the 18-byte string of the source address and
source port, compared as an unsigned big-endian number, is not greater than that of the
destination. Otherwise they are swapped and the direction bit is set. Protocols other
than TCP and UDP have ports of zero, except ICMP and ICMPv6 echo request and reply, whose
identifier is used as both ports. A packet has a flow key when it is IPv4 or IPv6, is not
a non-first fragment, and has no malformed code (or its code's action is 0). Other packets
are dispatched with status ``NO_FLOW``.

Flow hash
~~~~~~~~~

The 64-bit flow hash is CRC-64 with the ECMA-182 polynomial 0x42F0E1EBA9EA3693,
processed most significant bit first over key bytes 0 to 39 in order, with the register
preset to the 64-bit seed and no final inversion. Its bits are used as follows.

.. list-table:: Flow hash bits
   :header-rows: 1

   * - Bits
     - Use
   * - 8:0
     - Cache set
   * - 40:9
     - Cache tag
   * - 40:0
     - Lock identity. Flows with equal bits 40:0 share a lock.
   * - BUCKET_LOG2-1:0
     - Bucket index
   * - 63:32
     - Bucket signature

Flow table
~~~~~~~~~~

Bucket b is the 64-byte line at ``BUCKET_BASE`` + 64b. Its slot w (0 to 7) is bytes 8w to
8w+7, read as a little-endian 64-bit value: bits 31:0 signature, bit 32 valid, bit 33
poison, the rest zero. Slot w of bucket b owns entry e = 8b + w, the 64-byte line at
``ENTRY_BASE`` + 64e.

.. list-table:: Entry line
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 39
     - Flow key
   * - 40
     - Bit 0 valid, bit 1 poison, bits 4:2 aging class
   * - 41 to 43
     - Zero
   * - 44 to 47
     - Last-seen stamp, little-endian, ingress timestamp bits 51:20
   * - 48 to 63
     - Flow state

Table initialization writes every bucket line with zeros, clears every cache line without
writing it back, and sets every meter to full buckets. It is started by ``CTRL.TABLE_INIT``
and is refused (the bit is ignored) unless receive is disabled and ``STATUS.DRAINED`` is
set. ``STATUS.TABLE_INIT_BUSY`` is set while it runs and cause bit 5 is set when it ends.

Status codes
~~~~~~~~~~~~

.. list-table:: Lookup status
   :header-rows: 1

   * - Value
     - Name
     - Meaning
   * - 0
     - ``HIT``
     - The flow was found. Words 16 to 31 hold its newest line.
   * - 1
     - ``NEW``
     - The flow was inserted by auto-insert for this packet. The state words are zero.
   * - 2
     - ``NOT_FOUND``
     - The flow is not in the table.
   * - 3
     - ``TABLE_FULL``
     - An auto-insert found the bucket full.
   * - 4
     - ``LOOKUP_ERROR``
     - A DRAM read of the lookup returned an error.
   * - 5
     - ``POISONED``
     - The flow's state was lost to an uncorrectable error. Words 28 to 31 are not to be trusted.
   * - 6
     - ``ALIAS``
     - The cache line of the flow's hash holds another flow. Words 16 to 31 hold that flow's line.
   * - 7
     - ``NO_FLOW``
     - The packet has no flow key and took no lock.

Lookup and insert
~~~~~~~~~~~~~~~~~

A lookup first searches the chip, in this order: the line being retired in the same cycle,
the fetch queue, the cache, and the newest write-buffer entry of the line. If none has the
flow, it reads bucket ``hash & (2^BUCKET_LOG2 - 1)``, compares the eight signatures, and
reads the entries of the matching valid slots in slot order until the full key matches.
An entry that auto-insert created stays in the table whatever the packet's thread does
afterwards, including when it is killed. After ``TABLE_FULL`` an ``insert`` retire tries
the bucket again and leaves no entry if it is still full. After ``LOOKUP_ERROR`` every
disposition acts as ``discard``, because the flow's entry may exist. A ``delete`` writes the
slot's eight bytes as zero with byte strobes and leaves the entry line as it was.

When ``CTRL.AUTO_INSERT`` is set and the packet is a TCP segment with SYN set and ACK clear,
a flow that is not found is inserted in the lowest free slot of its bucket, with zero state,
and the packet is dispatched with status ``NEW``. A change of ``AUTO_INSERT`` applies to
lookups that are decided after it. Whether a SYN that is in flight at the change is inserted
is free. A bucket with no free slot gives ``TABLE_FULL``. A ``done`` with the ``insert`` disposition inserts in the same way at retire.

An ``insert`` retire first searches its bucket for the key as a lookup does: the entry line of
every valid slot whose signature matches is read and its key compared. When an entry of the key
exists, the insert claims no slot and writes the retire's line over that entry, as ``write``
does, without a count in ``INSERTS``, and the head waiter is handed that line with that
entry's index. When that entry is
poisoned (the poison flag of its slot or the poison bit of its line is set), the insert writes
nothing, the flow stays poisoned and the head waiter performs its own lookup. Only when no
entry holds the key does the insert claim a slot, even in a full bucket, so a bucket never
holds two entries of one key. An ``insert`` retire and an auto-insert of one key never meet in
a decision, because both are made under the flow's lock. A SYN of the key that arrives while
an ``insert`` retire waits for its decision queues behind it and is dispatched ``HIT`` with the
retire's line when an entry of the key exists afterwards.

Flow order
~~~~~~~~~~

Packets of one flow take the flow's lock in sequence-number order and hold it from lookup
until retire. The next packet of the flow sees exactly the line that the previous packet's
retire left: its written state for ``write``, ``insert`` and ``relearn``, and the unchanged
line for ``discard``. After a ``delete``, or a retire that leaves no entry for the flow, the
next packet performs its own lookup, which may auto-insert. When the next packet has the
same lock identity but a different key, it performs its own lookup. A packet dispatched with
status ``ALIAS`` cannot change the other flow's line, so its ``write``, ``insert`` and
``relearn`` act as ``discard``.

The order in which packets of different flows reach the cache, the meters or the
bucket table is free, except that inserts into one bucket are decided in retire order.
An auto-insert is decided at its lookup, not at a retire, so when it meets an ``insert``
retire or a ``pair`` of another key in one bucket either of them can take the lower free
slot. The entry indices of such flows, and what firmware derives from them, are then free
between those slots.

Table update rules
~~~~~~~~~~~~~~~~~~

These rules were settled with the lock-and-bypass protocol models (see "Lock-and-bypass
protocol models", section "Decisions the specification must record"). They fix what you see
in DRAM and in the lookup status when requests meet on one bucket or one entry.

* A returning bucket or entry read is patched with every write to its line that was pending
  at any time while the read was outstanding, oldest first, and each such write stays pending
  until the read has returned.
* An insert claims the lowest slot that the patched bucket shows free, that no pending insert
  has claimed, and whose delete has completed. Whether an auto-insert sees a delete of
  another flow in its bucket that has retired but whose slot write is still pending is free,
  so it may find the bucket full.
* A lookup treats a claimed slot as valid with its signature until the claim's slot write is
  queued.
* A delete of a flow whose insert is still pending cancels that insert's slot write.
* The write buffer is searched only for the entry line that the bucket points to, after the
  fetch queue and the cache have missed.
* A ``NOT_FOUND`` or ``TABLE_FULL`` lookup installs nothing. An auto-insert dispatches the
  packet as ``NEW`` with the new line.
* An ``insert`` retire reads the bucket again and checks every signature match against its
  entry line's key before it claims a slot (see "Lookup and insert"). The lock stays with the
  packet until the insert is decided, and the head waiter then gets the written line or looks
  up on its own.
* A delete drops the cached line without writing it back, and writes the slot as zero.
* A reissued packet keeps its lock, enters ahead of new packets, and is dispatched with the
  newest line of its flow.
* A victim is chosen among invalid ways first, then among unpinned ways by pseudo-LRU.

Stamps and aging
~~~~~~~~~~~~~~~~

Every lookup and retire of a flow sets its last-seen stamp to the packet's ingress
timestamp bits 51:20, and every retire stores the aging class from ``done``. When either
changes, the line is marked dirty, so the stamp survives an eviction even when firmware
only ever retires ``discard``. The age check of a flow deletes it when the current stamp
less its stored stamp exceeds ``AGE_TIMEOUT`` of its class. The difference is taken modulo
2^32 and read as a signed number, so a stored stamp newer than the current one (a packet that
arrived after the walk read the clock) never expires the flow, and a flow idle for 2^31
stamps or more (about 26 days) is not expired either. A flow whose lock is held is skipped by
the age check.

Uncorrectable tag errors
~~~~~~~~~~~~~~~~~~~~~~~~

A double-bit error in a cache tag hides which flow the line belongs to. When the line is
dirty, the block takes the flow key from the line's data, recomputes its hash and writes the
entry to DRAM with its poison bit set, and lookups to that cache set wait until that write is
in the write buffer. The flow then reads as ``POISONED`` until a ``relearn`` retire. A clean
line with a bad tag is dropped, and the flow is read again from DRAM.

Translated flows
~~~~~~~~~~~~~~~~

A connection whose addresses or ports firmware rewrites (NAT) is kept as two flows. The
original direction has its entry under its own canonical key, and the reply direction has
a reply entry under the canonical key of the original packet's first output as edited.
Each entry has its own lock, cache line, state and aging class, so a packet never needs two
locks. Order is kept within each direction, and the order between the two directions is
free, as it is on the wire. Every update of an entry is made under its own key's lock.

Firmware creates and removes the reply entry with a partner command in ``done``. The
partner key of a packet is the canonical key of its first output as edited: the packet's
key with the addresses and ports that the first result word rewrites (bank words 8 to 16
at retire), ordered in the canonical way. A packet that emits no result word has no partner
key, and its partner command fails.

.. list-table:: Partner command in the ``done`` operand
   :header-rows: 1

   * - Bits
     - Field
   * - 9:8
     - 0 none, 1 ``pair``, 2 ``unpair``
   * - 14:12
     - Aging class of the partner entry (``pair``)

A ``pair`` writes the partner entry under the partner key. Its line holds the partner key,
the hardware byte with valid and the reply marker set and the aging class from bits 14:12,
the packet's stamp, and bank words 22 to 25 at retire as its state words. A ``pair``
inserts the entry when the key is not in the table, and replaces an existing reply entry of
that key, poisoned or not. It fails and changes nothing when the bucket is full or when the
key belongs to an entry without the reply marker (an original-direction flow). A failed
``pair`` is counted in ``PAIR_FAILED`` and logged with ``KN_EV_PAIR_FAILED`` and the
partner key's bucket index. An ``unpair`` deletes the partner entry when its reply marker
differs from that of the retiring packet's flow, and otherwise changes nothing.

The reply marker is bit 5 of the hardware byte (byte 40 of the entry line). It is stored
in DRAM and kept through every path of the line (cache, fetch queue, retire line, eviction,
write-through), so a reply entry stays a reply entry until it is deleted. At dispatch, bank
word 26 bits 29:8 (bytes 41 to 43 of the line, which are zero in DRAM) hold the flow's entry
index when the status is ``HIT``, ``NEW`` or ``POISONED``. The index is unique among live
flows, so firmware can derive a translated address and port from it that no other live
connection uses.

A partner command is carried out after its packet's retire. The retiring packet's lock is
released or handed to its waiter as usual, but its context is not freed. The context
becomes the partner command's context, and the command enters the lock stage on the
partner key's hash before the packet's reorder record is written. A packet of the partner
key that arrives after the retiring packet has left the block therefore queues behind the
command and sees its result. The command then runs as a lookup and an update under the
partner key's lock, with every hazard rule of "Table update rules" unchanged, releases the
lock and frees the context. The outcome for a packet of the partner key that arrives
before the retiring packet has left the block is free.

A killed or faulted packet makes no partner command. A reissued packet makes its command
at its own retire. A ``relearn`` may carry a ``pair``, which replaces a poisoned reply
entry, so recovering the original flow also recovers its reply entry. Each entry ages by
its own aging class, and an age check of one direction does not touch the other.

A ``pair`` whose partner lookup ends in ``LOOKUP_ERROR`` or ``ALIAS`` changes nothing and
is counted as failed. A packet dispatched with ``NO_FLOW`` makes no partner command. The
partner lookup sets the last-seen stamp of an existing entry of the partner key to the
retiring packet's stamp, as any lookup does, also when the ``pair`` then fails.

A ``pair`` whose partner lookup answers ``POISONED`` relearns the entry with the partner line,
whatever marker the lost line held, because that marker may be wrong. A ``POISONED`` answer
carries the hardware byte as it was read. A ``relearn`` of a ``POISONED`` line keeps that
byte's reply marker, and an ``unpair`` whose partner lookup answers ``POISONED`` deletes the
entry when that marker differs from the retiring flow's, as for a found entry. When the error
hit the hardware byte itself, both act on a marker that may be wrong. A ``pair`` into a
full bucket also counts in ``TABLE_FULL``, as every insert that finds its bucket full does,
and the waiter behind the command then looks up on its own. An ``unpair`` takes the retiring
flow's marker from the line its packet was dispatched with, and a packet dispatched without
an entry counts as original-direction. A partner command enters the lock stage only after the
retiring packet's own lock has been freed or handed on, and new packets may enter ahead of a
command that waits, but the retiring packet's reorder record is never written before its
command has entered.

Meters
------

Each of the 16,384 meters is a single-rate three-color marker (RFC 2697). Time is the
packet's ingress timestamp in nanoseconds. The committed rate ``CIR`` is given in units of
2^-16 bytes per nanosecond (so 1 Gb/s is 8,192), and the burst sizes ``CBS`` and ``EBS`` in
bytes. The token counts ``Tc`` and ``Te`` are kept in units of 2^-16 bytes, 40 bits each,
and the time of the last update ``last`` in nanoseconds, 48 bits.

An operation with timestamp t, byte count B and pre-color p does the following, exactly:

1. If t > ``last``: dt = min(t - ``last``, 2^32 - 1), a = dt × ``CIR``,
   ``Tc'`` = min(``Tc`` + a, ``CBS`` × 2^16), ``Te'`` = min(``Te`` + (``Tc`` + a - ``Tc'``), ``EBS`` × 2^16),
   and ``last`` = t. Otherwise the tokens and ``last`` stay as they are.
2. Color-blind: green if ``Tc'`` ≥ B × 2^16 (and ``Tc'`` is reduced by B × 2^16), else yellow if
   ``Te'`` ≥ B × 2^16 (and ``Te'`` is reduced), else red.
3. Color-aware: green only if p is green and ``Tc'`` ≥ B × 2^16. Otherwise yellow if p is green
   or yellow and ``Te'`` ≥ B × 2^16. Otherwise red. Tokens are reduced as above. A pre-color
   of 3 counts as red.

Operations on one meter take effect in the order the meter unit accepts them, and the
order between engines is round-robin and otherwise free.

.. list-table:: Meter configuration window
   :header-rows: 1

   * - Offset
     - Name
     - Description
   * - 0x100
     - ``MTR_INDEX``
     - Meter index (bits 13:0)
   * - 0x104
     - ``MTR_CIR``
     - CIR (bits 23:0)
   * - 0x108
     - ``MTR_CBS``
     - CBS (bits 23:0)
   * - 0x10C
     - ``MTR_EBS``
     - EBS (bits 23:0)
   * - 0x110
     - ``MTR_CMD``
     - Write bit 0 to configure the meter at ``MTR_INDEX`` from the registers above and fill its buckets, with bit 2 selecting color-aware mode. Write bit 1 to read the meter into the registers. Bit 31 reads as 1 until the command is done.
   * - 0x114 to 0x120
     - ``MTR_TC_LO``, ``_HI``, ``MTR_TE_LO``, ``_HI``
     - Token counts read by the last read command
   * - 0x124, 0x128
     - ``MTR_LAST_LO``, ``_HI``
     - Time of the last update read by the last read command

Configuring a meter sets ``Tc`` to ``CBS`` × 2^16, ``Te`` to ``EBS`` × 2^16 and ``last`` to
zero. A command is ordered with the packet operations on the same meter by acceptance.
``METER_OPS`` counts packet operations when their color is returned, whether charged, taken
from the journal or refused, and commands are not counted.

The meter memory is not cleared by reset. A meter that was never configured or initialized
gives a defined but arbitrary answer, usually red with an uncorrectable error logged, so you
must configure every meter that firmware uses, or run table initialization, before
metering. An uncorrectable error in a meter's state restarts it with full buckets and
``last`` set to the operation's timestamp (zero for a read command). One operation that
meets several errors on its row logs one event, the uncorrectable one if there is one.

Meter journal
~~~~~~~~~~~~~

The meter journal lets a packet that is run again after an imem parity error (bank word 0
bit 28 set) get the colors of its earlier run without charging any meter again. It follows
these rules:

1. The journal belongs to one packet. Its entries become invalid when the packet's context
   is given to a new packet, so a first run never takes a color from the journal, and only
   a reissue of the same packet is answered from it.
2. A packet's first ``KN_METER_CALLS`` (4) meter calls in a run are charged and journaled,
   unless they are answered from the journal. Every later call of the same run is refused.
   rd receives 3 (``REFUSED``), no meter is charged or changed, nothing is journaled, and the
   call is counted in ``METER_REFUSED``.
3. A reissued packet gets the journaled colors for its first four calls without charging,
   and 3 for every later call, exactly as in its first run. If an earlier run was cut short
   after n calls (n less than 4), calls n + 1 to 4 of the reissue are charged and journaled,
   and a reissue whose earlier runs made no call is charged like a first run.

Note that a reissue answered from the journal gets the earlier colors even when it calls
other meters or byte counts than the earlier run did.

Errors
------

.. list-table:: Error handling
   :header-rows: 1

   * - Event
     - What you see
   * - Watchdog or thread fault
     - The packet is punted unmodified with reason 0x80 + fault code, the flow state is left as it was before the packet, and the lock passes on as for ``discard``. Counted in ``THREAD_FAULTS`` and logged.
   * - imem parity error
     - The engine is quarantined and its ``ENG_FAILED`` bit set. Its packets are run again on other engines with bank word 0 bit 28 set, in order and with the meter colors of their first run.
   * - Correctable ECC error
     - Corrected, counted, logged and rewritten, in every SECDED array (the cache's stamp and class rows included). Not seen in the data.
   * - Uncorrectable error in a cache line
     - The flow is dispatched with ``POISONED`` until a ``relearn`` retire.
   * - Uncorrectable error in the packet buffer
     - The frame is sent with ``tuser.error`` set and counted in ``TX_ABORTED``. A reissued packet gets malformed code 21.
   * - Uncorrectable error in a meter
     - The meter restarts with full buckets. A lost configuration makes the meter return red until it is configured again.
   * - DRAM read error
     - That lookup ends with ``LOOKUP_ERROR``, and the next packet of the flow looks up again.
   * - DRAM write error
     - Logged and counted for each failed attempt, and repaired as described under "DRAM
       write errors". A flow whose entry line failed reads as ``POISONED`` until a write of
       its entry succeeds.
   * - Punt queue full
     - The punt is dropped and counted in ``PUNT_DROPS``.

Fault codes (the low bits of reason 0x80 + code) are 1 watchdog, 2 illegal instruction,
3 misaligned access, 4 access outside dmem and the bank, 5 ECALL, 6 EBREAK, 7 third
``emit``.

DRAM write errors
~~~~~~~~~~~~~~~~~

Every write that DRAM answers with SLVERR or DECERR is counted in ``AXI_ERRORS`` and logged
with code 5 and the line address, once for each failed attempt. The write is then repaired
as the table below gives, unless a later write of the same bytes was queued before its
response arrived, in which case it is dropped. Every repair write is issued after the writes
queued before it, so writes to one line still reach DRAM in order.

.. list-table:: Repair of a failed write
   :header-rows: 1

   * - Failed write
     - Repair
     - The write-buffer entry is freed
   * - Entry line of an existing flow (an eviction, a write-through, an ``insert`` over an
       existing entry, or a poison write)
     - The poison flag of the flow's slot is written (valid and poison bits, one byte strobe).
       The flow reads as ``POISONED`` from the failed response on, until a line of the flow
       with the poison bit clear reaches DRAM (a ``relearn`` line written back or through).
     - At the response of that flag write, whatever the response
   * - Entry line of an inserted flow, or any later write of that line queued while the
       insert's write has not yet succeeded
     - The line is written again from the same entry. The flow is not poisoned, and lookups
       are served from the pending line meanwhile.
     - At the first successful response
   * - Slot word of an insert or a delete, slot poison flag, zero line of table initialization
     - The write is written again from the same entry, with any poison flag of the same slot
       that was queued after it.
     - At the first successful response

The later writes of the second row are write-throughs, evictions and poison writes of the new
flow's line. They are written again, not flagged, because DRAM may hold no line with the flow's
key until the insert's write succeeds, and a poison flag would leave the slot valid over a line
without it.

A write is written again as often as DRAM refuses it. While it keeps failing it holds one
write-buffer entry, its flow or slot is seen as that pending write describes, and
``STATUS.DRAINED`` stays low. A poison flag that fails keeps the flow ``POISONED``, because
the flag stays pending in the write buffer until it succeeds. When DRAM refuses only single
attempts, every failed write is freed after one more write round trip (the flag or the
retry), so a run of write errors never fills the 64 entries of the write buffer. As for every
write, an entry also stays until the reads of its line that were outstanding while it was
pending have returned.

A ``relearn`` clears the poison of its flow at the first write of its line to DRAM, however
many flows are poisoned: the slot flag of a poisoned entry is written back to valid right
after that line.

Malformed codes
---------------

The parser gives each packet one malformed code, the first that applies in parse order.

.. list-table:: Malformed codes
   :header-rows: 1

   * - Code
     - Name
     - Condition
   * - 0
     - ``NONE``
     - No error
   * - 1
     - ``L2_TRUNC``
     - The frame ends inside the Ethernet header or a VLAN tag
   * - 2
     - ``VLAN_DEPTH``
     - More than two VLAN tags
   * - 3
     - ``IPV4_TRUNC``
     - The frame ends inside the IPv4 header (20 bytes or IHL × 4)
   * - 4
     - ``IPV4_VERSION``
     - EtherType 0x0800 with a version other than 4
   * - 5
     - ``IPV4_IHL``
     - IHL below 5
   * - 6
     - ``IPV4_CSUM``
     - The IPv4 header checksum does not verify
   * - 7
     - ``IPV4_LEN_LONG``
     - Total length exceeds the bytes after the L2 header
   * - 8
     - ``IPV4_LEN_SHORT``
     - Total length is below IHL × 4
   * - 9
     - ``IPV6_TRUNC``
     - The frame ends inside the 40-byte IPv6 header
   * - 10
     - ``IPV6_VERSION``
     - EtherType 0x86DD with a version other than 6
   * - 11
     - ``IPV6_LEN_LONG``
     - Payload length exceeds the bytes after the IPv6 header
   * - 12
     - ``IPV6_EXT_DEPTH``
     - More than two extension headers
   * - 13
     - ``IPV6_EXT_TRUNC``
     - The frame ends inside an extension header
   * - 14
     - ``TCP_TRUNC``
     - The L3 payload ends inside the TCP header
   * - 15
     - ``TCP_OFFSET``
     - TCP data offset below 5 or beyond the L3 payload
   * - 16
     - ``UDP_TRUNC``
     - The L3 payload ends inside the UDP header
   * - 17
     - ``UDP_LEN``
     - UDP length below 8 or above the L3 payload
   * - 18
     - ``ICMP_TRUNC``
     - The L3 payload is shorter than 8 bytes for ICMP or ICMPv6
   * - 19
     - ``L4_CSUM``
     - The TCP, UDP (non-zero) or ICMPv6 checksum does not verify
   * - 20
     - ``BEYOND_WINDOW``
     - A header the parser must read extends past the first 128 bytes
   * - 21
     - ``BUFFER_ERROR``
     - The header read on a reissue had an uncorrectable error

Each header is checked in this order: truncation (the frame ends inside the header), then
the 128-byte window (the header extends past byte 127), then its own fields (version,
lengths, offsets, checksums). ``BUFFER_ERROR`` takes precedence over every other code. For
TCP only the fixed 20 bytes are checked against the window, and options past byte 127 are
not an error. An extension header is checked against the window over its whole length. A
packet whose IPv4 or IPv6 header is malformed has no flow key, whatever its code's action.

The L3 payload is bounded by the IPv4 total length or the IPv6 payload length, not by the
frame, so Ethernet padding and any other bytes after the L3 end are never part of it. An
IPv6 packet is a fragment when it has a Fragment header with M set or a non-zero offset,
and a non-first fragment when the offset is non-zero. The IPv6 pseudo-header uses the
destination address of the IPv6 header, even when a Routing header is present. The L4 checksum is checked only for
unfragmented packets. The recognized IPv6 extension headers are Hop-by-Hop (0), Routing
(43), Destination Options (60) and Fragment (44). Any other next header ends the chain.

.. list-table:: Packet classes
   :header-rows: 1

   * - Class
     - Packets
   * - 0
     - Other EtherTypes
   * - 1, 2, 3, 4
     - IPv4 with TCP, UDP, ICMP, or another protocol (and non-first fragments)
   * - 5, 6, 7, 8
     - IPv6 with TCP, UDP, ICMPv6, or another next header
   * - 9
     - A malformed packet whose action dispatches it
   * - 10
     - ARP (EtherType 0x0806)

Receive and drops
-----------------

A frame from the MAC is dropped at its last beat, counted by the first reason that applies
in this order: receive disabled, MAC error, runt, oversize, no free cell. The check against
``RX_ENABLE`` uses the value when the frame's first beat arrives. A frame that would need
a sequence number while 512 packets are in flight is dropped as ``NO_CELL``. Receive keeps
the descriptors of up to 8 good frames that the parser has not taken yet, and a frame that
ends while all 8 are held is dropped as ``NO_CELL`` too. This happens only when the parser is
held back, for example while every context is in use. Sequence
numbers are 9 bits and are given to good frames of both sources in the order of their last
beat. Injected frames are checked in the same way but their drops are not counted separately
from MAC drops.

Order of outputs
----------------

Output packets leave in sequence-number order across all flows. Within one packet, the
first emitted output leaves first. A dropped packet leaves no output.
