Field extraction engine
=======================

``kn_fex`` parses the first 128 bytes of every frame and hands the dispatcher a field
vector, a canonical flow key, a seeded 64-bit flow hash, a packet class and a malformed
code. A small microcoded loop walks the header chain, one header per instruction, and
two pipelines beside it build the fields, the key, the hash and the checksum results.

The loop holds four packets, one per slot. Slot ``s`` issues in the cycles where the
cycle count modulo 4 equals ``s``, so each packet issues every fourth cycle and its state
has four cycles to travel round the loop. A slot that finishes a packet takes the next one
in the same cycle, so a packet that needs ``N`` instructions costs ``N`` cycles of loop
time. Ethernet with up to two VLAN tags, IPv4 and TCP or UDP take three instructions.

Ports
-----

Widths are those of the include files. Every handshake transfers in a cycle where valid
and ready are both high.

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
   * - ``cfg_seed``
     - in
     - 64
     - Flow hash seed (``SEED_HI``, ``SEED_LO``)
   * - ``cfg_mal_action``
     - in
     - 64
     - Two bits per malformed code (``MAL_ACTION_HI``, ``MAL_ACTION_LO``)
   * - ``rx_fex_valid``, ``rx_fex_ready``
     - in, out
     - 1
     - New frame
   * - ``rx_fex_desc``, ``rx_fex_hdr``
     - in
     - ``KN_DESC_W``, 1,024
     - Its descriptor and first 128 bytes, zero past the frame's end
   * - ``dsp_fex_ctx_valid``, ``dsp_fex_ctx_ready``, ``dsp_fex_ctx``
     - in, out, in
     - 1, 1, 8
     - Free context from the dispatcher's pool
   * - ``dsp_fex_rei_valid``, ``dsp_fex_rei_ready``
     - in, out
     - 1
     - Reissued packet
   * - ``dsp_fex_rei_ctx``, ``dsp_fex_rei_desc``
     - in
     - 8, ``KN_DESC_W``
     - Its own context and its descriptor
   * - ``fex_pbuf_rd_valid``, ``fex_pbuf_rd_ready``, ``fex_pbuf_rd_cell``
     - out, in, out
     - 1, 1, 11
     - Header cell read for a reissue
   * - ``pbuf_fex_rd_valid``, ``pbuf_fex_rd_data``, ``pbuf_fex_rd_next``, ``pbuf_fex_rd_uncorr``
     - in
     - 1, 1,024, 11, 2
     - Read answer, ``PBUF_RD_LATENCY`` cycles after the request (``pbuf_fex_rd_next`` is not used)
   * - ``fex_dsp_valid``, ``fex_dsp_ready``
     - out, in
     - 1
     - Parsed packet
   * - ``fex_dsp_ctx``, ``fex_dsp_desc``
     - out
     - 8, ``KN_DESC_W``
     - Context and descriptor
   * - ``fex_dsp_fields``
     - out
     - 512
     - Bank words 0 to 15 with the status field zero, bank byte ``b`` in bits ``8b+7:8b``
   * - ``fex_dsp_key``, ``fex_dsp_hash``
     - out
     - 320, 64
     - Flow key (key byte ``k`` in bits ``8k+7:8k``) and flow hash
   * - ``fex_dsp_reissue``
     - out
     - 1
     - The packet is a reissue
   * - ``csr_ucode_we``, ``csr_ucode_re``, ``csr_ucode_addr``, ``csr_ucode_wdata``
     - in
     - 1, 1, 6, 32
     - Microcode window, word address
   * - ``fex_csr_rdata``, ``fex_csr_rvalid``
     - out
     - 32, 1
     - Read answer, one cycle after ``csr_ucode_re``
   * - ``cnt_event``
     - out
     - ``KN_CNT_NUM``
     - Bit ``KN_CNT_MALFORMED`` pulses once for every packet with a malformed code other than 0

The module has one parameter, ``PBUF_RD_LATENCY`` (default 3), which must equal the read
latency of the packet buffer port. ``rx_fex_ready``, ``dsp_fex_ctx_ready`` and
``dsp_fex_rei_ready`` are low in reset and in the first cycle after it.

Microcode
---------

The store holds 64 words of 32 bits. A packet starts at word 0. Each instruction names a
header operation, and the hardware for that operation checks the header, records its
fields and computes a selector from its next-protocol field. The next instruction is
``BASE + selector``, unless the selector's bit in ``STOP`` is set, in which case the packet
ends with the class of this instruction. A malformed header also ends the packet, except
a header whose only failure is the IPv4 header checksum (code 6): the parse goes on, the
packet keeps code 6 and has no flow key.

.. list-table:: Instruction format
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``OP``
     - Header operation, see below
   * - 9:4
     - ``BASE``
     - First word of the jump table
   * - 17:10
     - ``STOP``
     - One bit per selector value. A set bit ends the packet after this header.
   * - 21:18
     - ``CLASS``
     - Packet class if the packet ends here
   * - 22
     - ``CSUM``
     - Verify the L4 checksum of this header
   * - 23
     - ``PORTS``
     - The source and destination ports of this header enter the key
   * - 24
     - ``ECHO``
     - An echo request or reply puts its identifier in both key ports
   * - 31:25
     - 
     - Zero

.. list-table:: Header operations
   :header-rows: 1

   * - OP
     - Name
     - Selector
   * - 0
     - ``END``
     - None. The packet ends with ``CLASS``.
   * - 1
     - ``ETH``
     - 0 IPv4, 1 IPv6, 2 ARP, 3 other EtherType
   * - 2
     - ``IPV4``
     - 0 TCP, 1 UDP, 2 ICMP, 3 other protocol or a non-first fragment
   * - 3
     - ``IPV6``
     - 0 TCP, 1 UDP, 2 ICMPv6, 3 other, 4 extension header (0, 43, 60 or 44)
   * - 4
     - ``EXT``
     - As ``IPV6``, from the extension header's next header. A non-first fragment gives 3.
   * - 5, 6
     - ``TCP``, ``UDP``
     - 0
   * - 7, 8
     - ``ICMP``, ``ICMP6``
     - 0
   * - 9
     - ``ARP``
     - 0

The ``ETH`` operation always reads offset 0 and consumes up to two VLAN tags (TPID 0x8100
or 0x88A8). ``EXT`` reads the extension header whose type is the previous next header,
and a third extension header is malformed. Values 10 to 15 act as ``END``. A packet is
ended after eight instructions with the class of its eighth instruction, so a faulty
program cannot hold a slot.

An L4 operation leaves the header offset where it was, so an instruction after it reads
the same bytes. A program can go on after an L4 header, for example to an ``END`` that
gives the packet its own class. Once an L4 header has passed, each later instruction runs
its own checks and sets the class but records nothing, so the fields, the key and the L4
checksum stay those of the headers up to that L4 header.

Program
~~~~~~~

``sw/include/kn_ucode.h`` holds the program as ``kn_ucode_program``, with the macros that
encode each field and an enumeration that names each word. You load it through the
microcode window while receive is disabled. Words 14 to 63 should be written as zero.

.. list-table:: Standard program
   :header-rows: 1

   * - Word
     - Symbol
     - OP
     - BASE
     - STOP
     - CLASS
     - Flags
   * - 0
     - ``KN_UC_ETH``
     - ``ETH``
     - 1
     - selector 3
     - 0
     - 
   * - 1
     - ``KN_UC_IPV4``
     - ``IPV4``
     - 5
     - selector 3
     - 4
     - 
   * - 2
     - ``KN_UC_IPV6``
     - ``IPV6``
     - 9
     - selector 3
     - 8
     - 
   * - 3
     - ``KN_UC_ARP``
     - ``ARP``
     - 0
     - selector 0
     - 10
     - 
   * - 4
     - ``KN_UC_ETH_OTHER``
     - ``END``
     - 0
     - 
     - 0
     - 
   * - 5
     - ``KN_UC_IPV4_TCP``
     - ``TCP``
     - 0
     - selector 0
     - 1
     - ``CSUM``, ``PORTS``
   * - 6
     - ``KN_UC_IPV4_UDP``
     - ``UDP``
     - 0
     - selector 0
     - 2
     - ``CSUM``, ``PORTS``
   * - 7
     - ``KN_UC_IPV4_ICMP``
     - ``ICMP``
     - 0
     - selector 0
     - 3
     - ``ECHO``
   * - 8
     - ``KN_UC_IPV4_OTHER``
     - ``END``
     - 0
     - 
     - 4
     - 
   * - 9
     - ``KN_UC_IPV6_TCP``
     - ``TCP``
     - 0
     - selector 0
     - 5
     - ``CSUM``, ``PORTS``
   * - 10
     - ``KN_UC_IPV6_UDP``
     - ``UDP``
     - 0
     - selector 0
     - 6
     - ``CSUM``, ``PORTS``
   * - 11
     - ``KN_UC_IPV6_ICMP``
     - ``ICMP6``
     - 0
     - selector 0
     - 7
     - ``CSUM``, ``ECHO``
   * - 12
     - ``KN_UC_IPV6_OTHER``
     - ``END``
     - 0
     - 
     - 8
     - 
   * - 13
     - ``KN_UC_IPV6_EXT``
     - ``EXT``
     - 9
     - selector 3
     - 8
     - 

Words 4, 8 and 12 are never reached, because the selector that points at them stops the
packet. The ``EXT`` instruction uses the IPv6 jump table, so it runs once for each
extension header. The deepest stack the program accepts (two VLAN tags, IPv6, two
extension headers and TCP) takes five instructions.

Pipeline and latency
--------------------

.. list-table:: Instruction loop
   :header-rows: 1

   * - Stage
     - Work
   * - A
     - Read the slot's state. Select 32 bytes at the 8-byte boundary below the header
       offset. Read the microcode word.
   * - B
     - Shift by the low three bits of the offset to a 24-byte window, or take bytes 0 to 23
       for ``ETH``. Compute the bytes left in the frame, in the L3 payload and in the
       128-byte window.
   * - C
     - Decode the header, run its checks and compute the selector and next offset.
   * - D
     - Merge the results into the slot, write the next instruction and offset, or hand the
       packet to the pipelines and install the next packet.

The loop is ``kn_fex_loop``. Stage C's header decode and checks are ``kn_fex_decode``, and
stage D's merge of an instruction's results into the slot's is ``kn_fex_merge``. Both are
combinational and are instantiated once inside the loop.

When a packet ends, its header and parse results pass to an eight-stage pipeline. It
selects the L3 header at offset 14, 18 or 22, sums the IPv4 header and the bytes before
the L4 header in register-bounded adder trees, orders the key, computes the hash as a
two-stage XOR network and finally resolves the malformed code. Results are written into a
16-entry output buffer. New packets are read out in the order they entered, and a
finished reissue is read out ahead of them.

.. list-table:: Measured in the smoke test (``make test-fex-smoke``)
   :header-rows: 1

   * - Traffic
     - Frame
     - Rate
   * - Ethernet, IPv4, TCP
     - 60 bytes
     - One packet per 3.00 cycles
   * - Two VLAN tags, IPv4, TCP
     - 68 bytes
     - One packet per 3.00 cycles
   * - Two VLAN tags, IPv6, two extension headers, TCP
     - 98 bytes
     - One packet per 4.99 cycles (line rate is one per 5.43)

A three-instruction packet leaves 24 cycles after it is accepted when the output is not
backpressured, and a five-instruction packet 8 cycles later.

Checks
------

A packet gets the first code that applies in parse order. Each header is checked for
truncation first, then against the 128-byte window, then for its own fields in the order
of their codes. The IPv4 header checksum ranks after ``IPV4_IHL``
and before ``IPV4_LEN_LONG``, and the L4 checksum after every check of the L4 header.
``BUFFER_ERROR`` ranks first, because the header itself cannot be trusted.

.. list-table:: Checks by header
   :header-rows: 1

   * - Header
     - Codes, in order
   * - Ethernet
     - 1 (the frame is shorter than 14 bytes plus 4 for each TPID found, up to three), 2
   * - IPv4
     - 3, 4, 5, 6, 7, 8
   * - IPv6
     - 9, 10, 11
   * - Extension header
     - 12, 13 (fewer than 2 bytes left), 20 (the first 2 bytes are past the window), 13
       (the header is cut by the frame), 20 (the header ends past the window)
   * - TCP
     - 14, 20 (the 20-byte header ends past the window), 15
   * - UDP
     - 16, 20 (the 8-byte header ends past the window), 17
   * - ICMP, ICMPv6
     - 18, 20
   * - Any L4 with ``CSUM``
     - 19

An extension header is checked against the frame, and TCP, UDP and ICMP against the L3
payload. TCP options are not read, so only the fixed 20 bytes must fit in the window.
For example, a UDP header at byte 126 behind two VLAN tags, IPv6 and a 64-byte Hop-by-Hop
header gets code 20 even when its length field is also wrong.

The L4 checksum is the frame sum from the descriptor, less the bytes before the L4 header,
plus the pseudo-header. Receive ends the frame sum at the L3 end of an IP frame, so
Ethernet padding and any other bytes after the L3 end never reach the check, and it
applies to every unfragmented packet whatever its length. It is skipped for fragments
(IPv4 MF or offset, or an IPv6 Fragment header with M or an offset), for a UDP checksum
of zero, and for the ``ICMP`` operation (ICMP over IPv4) even when its ``CSUM`` bit is
set.
The IPv6 pseudo-header uses the destination address of the IPv6 header even when a
Routing header is present.

Fields and key
--------------

Fields of a header are recorded only when the header passes its checks (the checksum
codes do not count), and every other field is zero. The L3 offset is set for every frame
whose Ethernet header passed, and the protocol and L4 offset for every packet whose IP
header chain passed, including non-first fragments. Word 6 holds the TCP or UDP ports,
or the echo identifier in bits 15:0 for an ICMP or ICMPv6 echo request or reply.

A packet has a flow key when its IPv4 header (including its checksum) or its IPv6 header
and extension headers passed, it is not a non-first fragment, and its code is 0 or its
code's action is 0. Its key type in word 0 is then 1 or 2 and ``fex_dsp_key`` and
``fex_dsp_hash`` hold the key and hash. Otherwise the key type, the direction bit, the key
and the hash are all zero. The class is 9 for every packet with a malformed code other
than 0.

Reissue
-------

A reissue is taken when no other reissue is in progress. ``kn_fex`` reads the head cell,
clears the bytes past the frame length, and installs the packet ahead of any new frame.
If either uncorrectable flag of the answer is set, the packet gets code 21. The reissue
keeps its own context and leaves as soon as it is finished, whatever new packets are
waiting.

Synthesis
---------

``make synth-fex`` runs the reference flow's synthesis on ``kn_fex`` alone for ASAP7 and
writes its reports to ``build/syn_fex``. The figures below are from the slow corner with
ideal clocks, and the asynchronous reset is not timed before placement.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 182,103, of which 36,621 are flip-flops
   * - Cell area
     - 26,952 µm²
   * - Worst setup slack at 1,739 ps into flip-flops
     - +497.4 ps (an L4 checksum adder stage)
   * - Worst setup slack to outputs, with the 60% output budget
     - +248.7 ps (``rx_fex_ready``)
   * - Minimum period
     - 1,242 ps
