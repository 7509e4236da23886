Firmware
========

The engines run three test applications: IPv4 forwarding, srTCM marking with DiffServ
remarking, and a stateful TCP firewall with source NAT. They share one C source tree under
``fw/``. The same C is built for RV32IM as engine firmware and natively for the reference
model, so the two can be compared packet by packet.

Each application handles a packet in one call. The dispatcher starts the thread at the
entry function of the packet's class, the entry reads the fields and flow state from the
I/O bank, writes any edit values back into the bank, emits zero to two result words, and
ends with ``done``. No application keeps per-packet state in dmem, so every thread can run
any packet and the native build needs only one copy of the tables.

Building
--------

``make fw`` builds every application into ``build/fw/`` with ``riscv64-unknown-elf-gcc
-march=rv32im -mabi=ilp32 -O2 -nostdlib -ffreestanding``. Each application gives these files.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``<app>.elf``
     - Linked program with symbols
   * - ``<app>.imem.bin``, ``.imem.hex``
     - imem image from byte address 0, one 32-bit word per hex line
   * - ``<app>.dmem.bin``, ``.dmem.hex``
     - dmem image from byte address 0 (tables, data and zeroed bss)
   * - ``<app>.dispatch.bin``, ``.dispatch.hex``
     - The 16 ``DISPATCH`` register values, class 0 first
   * - ``<app>.lst``
     - Disassembly

To load an application, you write the imem image to every engine, the dmem image to every
thread (the dmem broadcast window does this in one pass), and the dispatch image to
``DISPATCH[0]`` to ``DISPATCH[15]``, all while the engines are quarantined.

Memory layout
~~~~~~~~~~~~~

The linker script ``fw/kn_fw.ld`` places ``.text`` in imem at address 0, with the start-up
code first. Read-only data, data and bss are placed together in dmem from address 0. The
hardware sets ``sp`` to 0x0800 at dispatch, and the link fails if the dmem image leaves less
than 256 bytes below it for the stack. Because dmem starts at address 0, the linker reaches
any dmem symbol with a single instruction relative to ``x0``.

Start-up code
~~~~~~~~~~~~~

``fw/crt0.S`` holds ``kn_entry_default`` at imem address 0. ``DISPATCH`` resets to 0, so a
class that the loaded firmware does not handle lands there. It emits a punt with reason 63
and ends with ``discard``. An application names this entry in its dispatch table for every
class it leaves alone.

Firmware interface
------------------

``fw/include/kn_fw.h`` is the only header an application needs. It defines the bank word
indices, field macros and codes of the interface specification, and this API.

.. list-table::
   :header-rows: 1

   * - Name
     - RV32IM build
     - Native build
   * - ``kn_bank[i]``
     - Bank word i through a pointer to 0x1000
     - Word i of ``kn_host_bank``, owned by the host harness
   * - ``kn_emit(word)``
     - ``emit`` (custom-0, funct3 2)
     - ``kn_host_emit``
   * - ``kn_meter(index, operand)``
     - ``meter`` (custom-0, funct3 1), returns the color
     - ``kn_host_meter``
   * - ``kn_done(operand)``
     - ``done`` (custom-0, funct3 0), does not return
     - ``kn_host_done``, which returns
   * - ``KN_DISPATCH_TABLE``
     - Entry table in section ``.kn_dispatch``, which is not loaded
     - Array ``kn_dispatch_table``

Because the native ``kn_done`` returns, an entry must end with ``kn_done`` and do nothing
after it. A function that ends the packet itself is declared ``KN_ENDS_PACKET``, which is
``noreturn`` in the RV32IM build and empty in the native one, so its caller must return right
after calling it. The header also gives the partner command bits of the ``done`` operand
(``KN_PAIR``, ``KN_UNPAIR``, ``KN_PARTNER_AGE``), the partner state words (bank word 22 on,
``KN_BW_PARTNER_STATE``) and the fields of bank word 26 (``KN_HW_REPLY``, ``KN_HW_INDEX``). The applications compute the ``done`` operand in one function and pass it to
``kn_done`` in a one-line entry. The bank pointer is produced by an empty ``asm`` statement so
that gcc keeps it in one register instead of rebuilding 0x1000 before every access.

``fw/include/kn_fw_util.h`` adds the IPv4 and MAC literals used by the tables and three
endings shared by the applications: pass to the MAC unmodified, punt with a reason, and drop.
All three use the ``discard`` disposition.

.. list-table:: Punt reasons set by firmware
   :header-rows: 1

   * - Reason
     - Meaning
   * - 1
     - Not IPv4 (forwarding)
   * - 2
     - No route (forwarding)
   * - 3
     - Flow lookup error (firewall)
   * - 4
     - Punted by the class rule (firewall)
   * - 63
     - Class not handled by the loaded firmware

IPv4 forwarding
---------------

``fw/apps/ipv4_fwd.c`` forwards IPv4 packets (classes 1 to 4) on a next-hop table. It uses no
flow state, and every packet ends with ``discard``.

1. A packet whose TTL is 0 or 1 is dropped.
2. The first octet of the destination address indexes a 256-entry route table in dmem. Entry 0
   means no route, and the packet is punted with reason 2.
3. The next-hop entry holds four words in the layout of bank words 18 to 21 (destination and
   source MAC). They are copied into the bank and one result word is emitted with ``DEST`` MAC,
   ``DST_MAC``, ``SRC_MAC`` and ``TTL_DEC``.

Packets of classes 0, 5 to 8 and 10 are punted with reason 1, and malformed packets (class
9) are dropped. The route and next-hop tables are ``const`` data in dmem, so you can change
them through the dmem load window while the engines are quarantined.

srTCM marking
-------------

``fw/apps/srtcm.c`` meters every IP packet (classes 1 to 8) with the meter unit and remarks
its DSCP by color. The meters themselves (CIR, CBS, EBS, color-blind or color-aware) are set
through the meter configuration window.

.. list-table:: srTCM flow state
   :header-rows: 1

   * - State word
     - Contents
   * - 0
     - Bit 31 set when bits 13:0 hold the flow's meter index
   * - 1
     - Green packets
   * - 2
     - Yellow packets
   * - 3
     - Red packets

The meter is chosen as follows.

.. list-table::
   :header-rows: 1

   * - Lookup status
     - Meter
     - Disposition
   * - ``HIT`` or ``NEW`` with a meter in the state
     - The state's meter
     - ``write``
   * - ``HIT`` or ``NEW`` without one
     - Key hash, stored in the state
     - ``write``
   * - ``NOT_FOUND``
     - Key hash, stored in fresh state
     - ``insert``
   * - ``POISONED``
     - Key hash, stored in fresh state
     - ``relearn``
   * - ``TABLE_FULL``, ``LOOKUP_ERROR``, ``ALIAS``
     - Key hash
     - ``discard``
   * - ``NO_FLOW``
     - Meter 0
     - Ignored

The key hash is the XOR of the key words that hold both addresses, both ports, the protocol
and the key type, multiplied by 0x9E3779B1, and its top 14 bits are the meter index. IPv6
keys also fold in the upper 96 bits of both addresses.

The byte count is the frame length from bank word 1. The pre-color comes from a 64-entry
table indexed by the incoming DSCP, which marks AF12, AF22, AF32 and AF42 yellow, AF13, AF23,
AF33 and AF43 red, and everything else green. A color-blind meter ignores it. Green packets
are sent with DSCP 10 (AF11), yellow ones with DSCP 12 (AF12), and red ones are dropped.
Every packet counts its color in the state and retires with aging class 2. Classes 0 and 10
are passed unmodified and malformed packets are dropped.

Stateful firewall with NAT
--------------------------

``fw/apps/firewall.c`` tracks IPv4 TCP connections (class 1) in the flow state. It translates
the source of inside hosts that connect to the outside (source NAT) and the destination of
outside hosts that connect to the published service (destination NAT). The inside network is
10.0.0.0/8. Auto-insert (``CTRL.AUTO_INSERT``) is expected to be on.

A translated connection is kept as two flows, as the specification's "Translated flows"
section describes. The original entry holds the connection under the key of the packet that
opened it, and the reply entry holds it under the key of that packet's first output as
edited. The SYN creates the reply entry with a ``pair`` partner command, so a reply finds its
own entry and is translated back from that entry's state alone.

.. list-table:: Translation
   :header-rows: 1

   * - Connection
     - Original packets
     - Replies
   * - Inside host to an outside address
     - Source set to 198.51.100.128 + (index bits 21:15) and port 0x8000 + (index bits 14:0)
     - Destination set back to the inside host's address and port
   * - Outside host to 198.51.100.1 port 80
     - Destination set to 10.0.0.80 port 8080
     - Source set back to 198.51.100.1 port 80
   * - Inside host to an inside address
     - Not translated
     - Share the original entry

The index is the original entry's index from bank word 26 bits 29:8. It is unique among live
flows, so no two live connections get one translated tuple and no ``pair`` meets the reply
entry of another live connection. A source-translated connection therefore opens only when the
lookup status carries the index (``HIT``, ``NEW`` or ``POISONED``).

.. list-table:: Firewall flow state
   :header-rows: 1

   * - State word
     - Bits
     - Contents
   * - 0
     - 1:0
     - Connection state: 0 none or closing, 1 SYN seen, 2 established
   * - 0
     - 2
     - The entry is a reply entry
   * - 0
     - 3
     - Direction bit of the packets that the entry translates (or of the opening packet)
   * - 0
     - 7:4
     - Result word bits 13:10 (``SRC_ADDR``, ``DST_ADDR``, ``SRC_PORT``, ``DST_PORT``) that the
       entry's packets carry, zero for an untranslated connection
   * - 0
     - 8, 9
     - FIN seen from the side that opened the connection, and from the other side. An entry
       with a FIN recorded is closing, and its connection state is 0.
   * - 0
     - 10, 11
     - Last ACK seen from the side that opened the connection, and from the other side, once
       both FINs are recorded (untranslated connections only)
   * - 0
     - 31:16
     - Port of the edits
   * - 1
     - 
     - Address of the edits, in bank byte order
   * - 2
     - 
     - Packets of the entry
   * - 3
     - 
     - Bytes of the entry (frame lengths)

A TCP packet is handled in this order.

1. ``LOOKUP_ERROR`` is punted with reason 3. ``NO_FLOW`` and ``TABLE_FULL`` are dropped.
2. A packet without a connection (any status but ``HIT``, or a ``HIT`` whose state is 0) opens
   one only if it is a SYN without ACK, RST and FIN, from an inside host or to the published
   service. The state is written with connection state 1 and the packet is sent with
   disposition ``insert`` (``relearn`` for ``POISONED``) and aging class 1. A translated
   connection also sends ``pair`` with aging class 1 for the reply entry, whose state words
   (bank words 22 to 25) hold the reversed edits. Any other packet without a connection is
   dropped, with ``delete`` when auto-insert created the entry for it (``NEW``) and
   ``discard`` otherwise.
3. A packet that carries RST is sent and its entry deleted. An entry of a translated
   connection also sends ``unpair``, which deletes the other entry.
4. A packet that carries FIN is sent, its side's FIN is recorded, the connection state is
   cleared, and the entry is written with aging class 3. Every later packet of the entry takes
   the cold path, as described in "Closing connections".
5. Otherwise the first ACK after the SYN moves the entry to established, the packet and byte
   counts are updated, and the packet is sent with ``write`` and aging class 2 once
   established (1 before). The first ACK of a reply entry also stores the direction bit of
   the replies.

Every packet that is sent is metered by its source port and has its AF drop precedence marked
by the color, as before translation. A packet whose direction bit is not its entry's own is
sent untranslated, because it reached the original entry of a translated connection from the
other side. Other classes follow a per-class rule table in dmem: IPv4 and IPv6 UDP and ICMP
pass, IPv6 TCP and ARP are punted with reason 4, and everything else is dropped. Malformed
packets are dropped.

Closing connections
~~~~~~~~~~~~~~~~~~~

An entry moves through the aging classes below. You set ``AGE_TIMEOUT[c]`` for each class, and
an entry that has been idle for longer than the timeout of its class is deleted by aging.

.. list-table:: Aging classes of the firewall
   :header-rows: 1

   * - Class
     - Entries
   * - 0
     - An entry that a refused packet found with no connection
   * - 1
     - A connection that has seen its SYN, and a reply entry until its first ACK
   * - 2
     - An established connection
   * - 3
     - An entry with a FIN recorded (closing)

A packet of a closing entry is handled as follows.

* A packet with RST is sent and deletes its entry, and a translated connection also sends
  ``unpair`` for the other entry, as for an open connection.
* A packet with FIN is sent and its side's FIN is recorded.
* A SYN without ACK, RST and FIN that finds a closing original entry opens the connection
  again as in step 2 (the status is ``HIT``, so the disposition acts as ``write``). A source
  translation is again derived from the entry index, so the connection gets the same tuple,
  and its ``pair`` replaces the closing reply entry in its slot. You can therefore reuse a
  tuple as soon as the connection has closed.
* In an untranslated connection, once both FINs are recorded, a packet without FIN or SYN is a
  last ACK. It is sent and its side's last ACK is recorded. A last ACK from the other side than
  one already recorded deletes the entry.
* Any other packet is sent, translated as before, and the entry is written with aging class 3.

An untranslated connection is kept in one entry, which sees both sides. The firewall has the
sequence number but not the acknowledgment number of a segment, so it cannot tell whether the
second FIN acknowledged the first one. When it did, only the first side sends a last ACK, and
the entry stays closing until aging deletes it. When the FINs crossed, both sides send one,
and the second deletes the entry. Each entry of a translated connection sees the packets of
one side only, so neither entry can tell when both sides have finished. The two entries are
therefore never deleted by a FIN or an ACK. Each one records the FIN of its own side, keeps
forwarding and translating its side's packets, and is deleted by aging once it has been idle
for ``AGE_TIMEOUT[3]``. This covers every ordinary close:

* In a normal close, with or without a separate ACK of the first FIN and whichever side closes
  first, every packet including the last ACK is forwarded.
* In a half-close, one side sends its FIN and then only acknowledges the data that the other
  side still sends. Its entry is closing, and the other side's entry stays established until
  that side sends its own FIN. Every packet of both sides is forwarded.
* In a simultaneous close, the FINs cross and both last ACKs are forwarded. An untranslated
  connection is then deleted by the second one.

Cold paths
~~~~~~~~~~

The opening and closing paths are kept in one out-of-line function that ends the packet
itself (``KN_ENDS_PACKET`` in ``kn_fw.h``), so that the hit path calls nothing and saves no
registers. Run on the instruction-set simulator with one bank each, a hit of an established,
untranslated connection without AF marking takes 43 instructions, a hit of a translated one
53, a hit with AF marking 61, and a hit with both 71. A SYN takes 57, and one that opens a translated connection
94. Without AF marking, the cold paths of a closing connection take these counts.

.. list-table:: Closing paths without AF marking
   :header-rows: 1

   * - Packet
     - Untranslated
     - Translated
   * - Client FIN
     - 62
     - 65
   * - Server data after the client FIN
     - 58
     - 53 (a hit of the reply entry)
   * - Client ACK after its FIN
     - 58
     - 63
   * - Server FIN after the client FIN
     - 60
     - 70
   * - Client last ACK
     - 67 (keeps the entry)
     - 63
   * - Server last ACK
     - 63 (deletes the entry)
     - 68
   * - Client SYN that opens the closed connection again
     - 57 (a new entry)
     - 105

AF marking adds 18 to every path that sends a packet. The ``nat_model`` case of ``make
test-sys`` prints these counts for every path of a plain and a translated connection, with and
without AF marking.

Limitations of the NAT
~~~~~~~~~~~~~~~~~~~~~~

The entries of a closed translated connection stay in the table until aging deletes them, so
they hold table slots for ``AGE_TIMEOUT[3]`` after the last packet. A stray packet of the
connection in that time is forwarded. The closing side of a half-closed connection refreshes
its entry only when it acknowledges data, so ``AGE_TIMEOUT[3]`` must be longer than the longest
pause of the other side's data that you want to carry. When the entry of one side has aged out
and that side sends again, its packet finds no connection and is dropped. When the original
entry has aged out first, the reply entry stays until aging deletes it or the ``pair`` of the
next connection that gets the same translated tuple replaces it.

The entry of an untranslated connection that closed the ordinary way, with one last ACK, also
stays until aging deletes it, and holds its slot for ``AGE_TIMEOUT[3]``.

A poisoned reply entry is relearned only by a new SYN of the original direction, whose
``relearn`` or ``insert`` carries a ``pair``, because only the original entry knows the inside
tuple. Replies of such a connection are dropped until then. A connection between two inside
hosts is never translated, and UDP and ICMP are never tracked or translated.

Instructions per packet
-----------------------

The budget is 48 instructions per packet on average. The counts below were measured with the
project's instruction-set simulator on the representative traffic that ``make test-iss``
generates (4,000 packets per application, fixed seed), and on the engine RTL by ``make
test-eng`` (600 packets per application, another seed, four threads, random meter latency and
retire backpressure).

.. list-table::
   :header-rows: 1

   * - Application
     - Traffic
     - Simulator
     - Engine RTL
   * - IPv4 forwarding
     - 80% IPv4 (a few with TTL 0 or 1, a few unrouted), 10% IPv6, 10% ARP, other and malformed
     - 20.0
     - 20.1
   * - srTCM marking
     - 48 flows of IPv4 and IPv6 TCP and UDP, 2% lookup errors, ARP, fragments and malformed
     - 39.5
     - 42.1
   * - Firewall with NAT
     - TCP sessions (translated, inside to inside, refused from outside, ended by FIN or RST)
       mixed with 15% UDP, ICMP, IPv6, ARP and malformed
     - 45.0
     - 48.4

The counts include the ``done`` instruction and exclude cycles spent waiting for the meter.
The firewall's sessions are 4 to 12 packets long. Each opens with a SYN on the cold path (94
instructions when it pairs) and ends with a FIN or an RST on the cold path, so its average lies above
its hit path and, on the engine testbench's traffic, just above the budget of 48. Target (a) is
nearly all hits and has no FIN. Its traffic marks one flow in 4 with an AF class, so that the
firewall averages 48.4 instructions a packet after the warm-up (``target_a`` of ``make
test-sys-targets``).

Verification
------------

The reference for the engines is the project's own RV32IM instruction-set simulator
(``dv/iss``), written from the RISC-V unprivileged ISA and the interface specification. It
replaces Spike, which is not served by Debian or PyPI. It models one thread's registers,
``pc``, dmem, I/O bank, result registers and watchdog count, every fault kind, the address map
and the register state at dispatch. It produces one commit record per instruction in the form
of the engine's trace ports, and the harness supplies meter colors through a callback.

``make test-iss`` checks the simulator and the firmware without RTL. It runs the hand-written
cases in ``dv/tests/cases/eng`` against the expected values written in each case, runs random
instruction streams that must end in ``done`` or in the one fault planted in them, and runs
each application natively and on the simulator over the same banks, requiring the same bank,
result words, ``done`` operand and meter requests for every packet.

``make test-eng`` runs ``kn_eng`` on Verilator against the simulator. Every trace record is
compared with the simulator's step of the same thread, and every retire with the simulator's
bank, result words, ``done`` operand and fault code. The groups are the directed cases (each
twice on one thread and then on all four threads), watchdog limits of 1, 10, 37 and 1,000, the
retire port held low until every thread waits for its retire read, an imem parity error
planted through the RAM model, a reset while all four threads run followed by an imem write
in the first cycle after it, random instruction streams on four threads with random meter
latency and retire backpressure, and the three applications. dmem is read back through the
load window and compared after each group.

Interpretations
~~~~~~~~~~~~~~~

The simulator resolves these points of the interface specification. A directed case covers
each of them, so ``make test-eng`` fails if the engine decides one differently.

.. list-table::
   :header-rows: 1

   * - Case
     - Behaviour modelled
   * - Watchdog
     - The thread is killed after exactly ``WATCHDOG`` instructions without ``done``. The last of them
       is traced.
   * - Jump or taken branch to an address that is not a multiple of 4
     - Misaligned fault (code 3) on the jump itself, which is not traced and writes no register
   * - Fetch at 0x2000 or above
     - Access fault (code 4) at the fetch. The jump that led there is traced.
   * - Access that is both misaligned and outside dmem and the bank
     - Misaligned fault (code 3)
   * - ``FENCE``
     - Executes as a no-op
   * - ``FENCE.I``, CSR instructions, ``MRET``, ``WFI``
     - Illegal instruction (code 2)
   * - Meter timestamp
     - Taken from bank words 2 and 3 as dispatched, even after firmware overwrites them
