Engine cluster
==============

The engine cluster (``kn_cluster``) holds 16 engines (``kn_eng``). Each engine runs RV32IM
with four hardware threads in a fixed-rotation barrel, so one thread issues in every cycle
and each thread issues in every fourth cycle. Because a thread has at most one instruction
in the pipeline, the engine needs no forwarding and no interlock. The instruction set,
address map, custom instructions, fault codes and watchdog are those of the interface
specification (section "Engines and threads").

Pipeline
--------

.. code-block:: text

    cycle        c        c+1        c+2          c+3            c+4        c+5
    thread t     F        D          E            M              W          trace
    thread t+1            F          D            E              M          W
    thread t+2                       F            D              E          M
    thread t+3                                    F              D          E
    thread t                                                     F          D

    F  imem read at pc, watchdog and fetch checks
    D  parity check, decode, register file read (two copies, one per source)
    E  ALU, branch and jump target, load/store address, four 16x16 partial products
    M  address checks, commit or kill, dmem and I/O bank access, partial product sums,
       custom-0 actions, divider start, meter request
    W  load alignment, high-word carry of MULH*, register write

``kn_eng`` holds F, D, E and W and the register files. The memory stage is
``kn_eng_memory`` (address checks, commit decision, dmem, the I/O bank ``kn_eng_bank``, the
divider ``kn_eng_div`` and the meter request register), and the per-thread state, dispatch
acceptance and retire selection are ``kn_eng_threads``. Decode, ALU and multiplier are
``kn_eng_decode``, ``kn_eng_alu`` and ``kn_eng_mul``. Widths and instruction fields come from
``kn_eng_defs.vh``.

Every architectural effect takes place in the memory stage (M), which decides for each
instruction whether it commits, is killed, or is replayed. A replayed instruction leaves no
effect and its thread fetches the same pc again in its next slot. The program counter of a
thread is written in M, one cycle before the thread's next fetch.

Registers are cleared lazily. A start from dispatch clears a 32-bit valid mask of the
thread, and a register whose valid bit is clear reads as zero, except ``sp`` (x2), which
reads as 0x800.

Memories
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Memory
     - Organization
     - Notes
   * - imem
     - ``kn_ram_sp``, 2,048 × 33
     - One parity bit per word, written by the load window and checked on every fetch
   * - dmem
     - ``kn_ram_sp``, 2,048 × 32
     - Address bits 10:9 are the thread, so each thread has its own 2 KB
   * - Register file
     - Two ``kn_ram_1r1w``, 128 × 32
     - Both copies are written by W
   * - I/O banks
     - Flops, 4 × 32 words
     - Written by dispatch beats and stores, read by retire beats and loads

The dmem macro has no write mask. A byte or halfword store to dmem therefore takes two
issue slots: the first reads the word and the second writes the merged word. Word stores,
loads and every access to the I/O bank take one slot.

The load windows have priority over the engine at both RAM ports. An access from a load
window takes the fetch slot of the thread due in that cycle (imem) or replays the
instruction in M that needed dmem, so you see such accesses only as lost slots.

Timing of a thread
------------------

The latencies below are counted at the cluster ports. The engine ports see dispatch beats
two cycles later and offer retire beats two cycles earlier.

.. list-table::
   :header-rows: 1

   * - Event
     - Latency
   * - Dispatch beat 1 on ``dsp_cl_*`` to the first fetch of the thread
     - 3 to 6 cycles, depending on the thread's slot
   * - ``cl_dsp_idle`` bit low after beat 0 on ``dsp_cl_*``
     - The next cycle
   * - ``done`` in M to retire beat 0 on ``cl_dsp_*``
     - 4 cycles when no other thread is retiring, and beat 1 follows in the next cycle
   * - ``done`` in M to the thread free in its engine and its ``cl_dsp_idle`` bit high
     - 4 and 5 cycles
   * - Division (DIV, DIVU, REM, REMU)
     - 10 issue slots of the thread (40 cycles) instead of one
   * - ``meter`` in M to ``cl_mtr_valid``
     - 2 cycles when no other engine's request is waiting
   * - ``mtr_cl_valid`` to the thread issuing again
     - The first slot of the thread that is at least 2 cycles later
   * - Byte or halfword store to dmem
     - 2 issue slots

When the request is accepted in its first cycle on ``cl_mtr_*`` and answered L cycles later,
a ``meter`` takes ceil((L + 7) / 4) issue slots of its thread. A thread that waits for the divider or the
meter issues nothing in its slots, and the other threads keep their own slots.

Divider
~~~~~~~

Each engine has one radix-2 divider. A division that finds it free starts it in M, and the
thread waits. The divider takes one cycle to form the magnitudes, 32 cycles of one
quotient bit each, and one cycle for the signs, then holds its result until the owning
thread issues the division again and collects it. The owner is woken three cycles before
the result is ready, which is in time for the memory stage of its next slot. A division of another thread that finds
the divider busy is replayed in each of its slots until the divider is free. Division by
zero and the signed overflow case give the RV32M results.

Multiplier
~~~~~~~~~~

E forms four unsigned 16 × 16 partial products and the sign corrections. M reduces them
with carry-save adders into the low word with its two carry bits and the high word without
them, and W adds the carries to the high word. MUL, MULH, MULHSU and MULHU take one issue
slot.

Threads
-------

A thread is free, running, waiting for the divider, waiting for a meter answer, or waiting
for its retire read. Only a running thread fetches.

Dispatch
~~~~~~~~

Beat 0 is accepted only by a free thread of an engine that is not quarantined, and beat 1
is accepted only in the next cycle and for the same thread. Beat 1 writes words 16 to 31,
starts the thread at ``disp_entry``, clears its registers, its instruction count and its
result words, and keeps the ingress timestamp from words 2 and 3 of beat 0 for its meter
requests. Beat 0 also gives the packet's context and sequence number (``disp_ctx``,
``disp_seq``) and the reissue flag (bank word 0 bit 28), which the thread keeps for its
meter requests and its retire. The cluster delays each engine's quarantine bit by the two dispatch slices, so an
engine judges beat 0 by the bit that the dispatcher saw when it sent the beat.

Retire
~~~~~~

A thread that executes ``done`` or is killed waits for its retire read with its bank as it
is. The engine offers one waiting thread at a time, round-robin, with beat 0 and then beat
1, and frees the thread in the cycle after beat 1 is taken. The cluster grants one engine
at a time round-robin (``kn_arb_rr``) and takes both beats of the granted thread in
consecutive cycles, so the retire bus carries at most one thread every two cycles and
never waits.

Meter calls
~~~~~~~~~~~

Each meter request carries the journal fields that the meter unit needs to answer a
reissued packet from its journal: the context, the sequence number, the reissue flag and
the number of calls the thread has made for the packet before this one. The count starts
at zero with each dispatch and stops at ``KN_METER_CALLS`` (4), so every call past the
fourth goes out as call 4, with the reissue flag as dispatched. The meter unit refuses such
a call and the thread receives 3 in rd.

Faults and the watchdog
~~~~~~~~~~~~~~~~~~~~~~~

A killed instruction has no effect and is not reported on the trace ports. The thread goes
to its retire read with the fault code in ``cl_dsp_fault``, ``done`` zero and the result
words emitted so far.

.. list-table::
   :header-rows: 1

   * - Code
     - Cause
     - Where it is found
   * - 1 (watchdog)
     - The thread has executed ``WATCHDOG`` instructions without ``done``
     - At the next fetch, before imem is read
   * - 3 (misaligned)
     - A taken branch or jump whose target has bit 1 set, or a misaligned load or store
     - The branch, jump, load or store itself
   * - 3 (misaligned)
     - A dispatch entry address with bits 1:0 not zero
     - At the fetch
   * - 4 (access)
     - A fetch at 0x2000 or above, or a load or store outside dmem and the bank
     - The fetch, or the load or store
   * - 2, 5, 6
     - Illegal instruction, ECALL, EBREAK
     - At decode
   * - 7 (third emit)
     - A third ``emit`` for one packet
     - The third ``emit``
   * - 8 (parity)
     - The fetched imem word has a parity error
     - At decode, and ``parity_error`` pulses

The watchdog counts committed instructions, including ``done``. A replayed instruction and a
thread waiting for the divider or a meter answer do not count. A fetch fault takes
precedence over a parity error, which takes precedence over a decode fault. A misaligned
access takes precedence over an access outside dmem and the bank. FENCE executes as a no-op,
and every other SYSTEM or unknown opcode is illegal.

A parity error stops only the thread that fetched the word. The thread retires with code 8
(``KN_FAULT_PARITY``) so that its packet can be reissued, and the engine's bit of
``cl_dsp_failed`` is set in the same cycle as the pulse. The bit stays set until the next
imem write to that engine through the load window. The other threads of the engine run on
until they retire or fetch a bad word themselves.

Cluster ports
-------------

The dispatch bus, retire bus and meter network follow the unit interfaces of the
architecture document. Dispatch beats pass through two register slices, the second of
which is one register set per engine. Retire beats pass through two slices after the
engine multiplexer.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronized reset
   * - ``cfg_watchdog``, ``cfg_quarantine``
     - in
     - 16, 16
     - Instruction limit and one quarantine bit per engine
   * - ``dsp_cl_valid``, ``dsp_cl_thread``, ``dsp_cl_beat``, ``dsp_cl_data``, ``dsp_cl_entry``
     - in
     - 1, 6, 1, 512, 13
     - Dispatch bus
   * - ``dsp_cl_ctx``, ``dsp_cl_seq``
     - in
     - 8, 9
     - The packet's context and sequence number, valid with beat 0
   * - ``cl_dsp_valid``, ``cl_dsp_thread``, ``cl_dsp_beat``, ``cl_dsp_data``
     - out
     - 1, 6, 1, 512
     - Retire bus
   * - ``cl_dsp_done``, ``cl_dsp_result0``, ``cl_dsp_result1``, ``cl_dsp_results``, ``cl_dsp_fault``
     - out
     - 32, 32, 32, 2, 4
     - Valid with retire beat 0
   * - ``cl_dsp_idle``, ``cl_dsp_failed``
     - out
     - 64, 16
     - Free threads and engines with an imem parity error
   * - ``cl_mtr_valid``, ``cl_mtr_ready``, ``cl_mtr_thread``, ``cl_mtr_index``, ``cl_mtr_bytes``, ``cl_mtr_color``, ``cl_mtr_ts``
     - out, in, out
     - 1, 1, 6, 14, 16, 2, 48
     - Meter requests, round-robin over the engines, thread = engine × 4 + tid
   * - ``cl_mtr_ctx``, ``cl_mtr_seq``, ``cl_mtr_call``, ``cl_mtr_reissue``
     - out
     - 8, 9, 3, 1
     - Journal fields of the request, as described under Meter calls
   * - ``mtr_cl_valid``, ``mtr_cl_thread``, ``mtr_cl_color``
     - in
     - 1, 6, 2
     - Meter answers, routed to the thread
   * - ``csr_imem_we``, ``csr_imem_re``, ``csr_imem_engine``, ``csr_imem_all``, ``csr_imem_addr``, ``csr_imem_wdata``
     - in
     - 1, 1, 4, 1, 11, 32
     - imem load window, word address
   * - ``csr_dmem_we``, ``csr_dmem_re``, ``csr_dmem_engine``, ``csr_dmem_all``, ``csr_dmem_addr``, ``csr_dmem_wdata``
     - in
     - 1, 1, 4, 1, 11, 32
     - dmem load window, address bits 10:9 select the thread
   * - ``cl_csr_rvalid``, ``cl_csr_rdata``
     - out
     - 1, 32
     - Read answer, 4 cycles after the read
   * - ``cnt_event``
     - out
     - 32
     - ``THREAD_FAULTS`` (codes 1 to 7) and ``PARITY`` (code 8), one pulse per retired thread
   * - ``cl_err_valid``, ``cl_err_code``, ``cl_err_engine``, ``cl_err_thread``, ``cl_err_fault``, ``cl_err_seq``
     - out
     - 1, 5, 4, 2, 4, 9
     - Error event for the error manager, with ``KN_EV_THREAD_FAULT`` or ``KN_EV_PARITY`` and
       the packet's sequence number
   * - ``cl_trace_*``
     - out
     - 16 × engine width
     - The trace ports of the 16 engines, engine e in slice e of each bus

A broadcast write (``csr_imem_all`` or ``csr_dmem_all``) writes every engine whose quarantine
bit is set. A dmem broadcast writes one thread per request, so the control unit sends one
request for each thread. The error event and the counter pulses are raised with retire beat
0 of a killed thread, so at most one of each is raised in a cycle.

Engine ports
------------

The engine ports are those of the architecture document (section "Engine ports"), with
these additions.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``disp_ctx``, ``disp_seq``
     - in
     - 8, 9
     - Context and sequence number, valid with dispatch beat 0
   * - ``ret_seq``
     - out
     - 9
     - Sequence number of the thread on the retire port
   * - ``mtr_req_ctx``, ``mtr_req_seq``, ``mtr_req_call``, ``mtr_req_reissue``
     - out
     - 8, 9, 3, 1
     - Journal fields of the meter request

The trace ports report an instruction one cycle after its W stage, in program
order for each thread. ``csr_rvalid`` comes two cycles after the read, and
``parity_error`` one cycle after the faulting word leaves imem.

Verification
------------

The bound checkers ``kn_eng_chk`` and ``kn_cluster_chk`` check that dispatch reaches only a
free thread in beat pairs, that retire beats come as beat 0 then beat 1 of one thread, that
the idle bits follow the thread states, that a meter answer reaches only a waiting thread,
that grants are one-hot, that load windows write only to quarantined engines, and that a
thread never has two instructions in the pipeline.

.. list-table::
   :header-rows: 1

   * - Target
     - Contents
   * - ``make test-eng-smoke``
     - One engine with hand-assembled programs on four threads: arithmetic, all eight
       multiply and divide operations, sub-word stores, bank and dmem loads, ``meter``,
       ``emit``, ``done``, the load windows, a refused dispatch while quarantined, and every
       fault code including a parity error planted through the RAM backdoor
   * - ``make test-cluster-smoke``
     - The cluster with 64 threads dispatched back to back, imem broadcast, meter network
       with random backpressure and the journal fields of every request, six calls of one
       reissued packet, read answers, a thread fault and a parity error with their events and
       sequence numbers, and the clearing of a failed engine
   * - ``make synth-eng``
     - Synthesis of one engine in the reference flow with the ASAP7 fakeram macros

The full instruction-set check against the reference simulator is the engine testbench
(``make test-eng``).

Synthesis
---------

``make synth-eng`` synthesizes one engine with the ASAP7 library and the fakeram macros and
then times the netlist at the slow corner with ideal clocks and no wire load. The synthesis
guide gives the figures of the engine and of the cluster under Results.
