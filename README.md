# Kalocsa-NPU

Kalocsa-NPU is a stateful packet-processing subsystem for one 100 GbE port. It sits between
the MAC and host DMA, parses every frame, keeps per-flow state for up to 4 million
connections in DRAM behind a 4,096-entry on-chip cache, and runs firmware on 16 RV32IM
engines with 64 threads to decide what each packet becomes. It is written in Verilog-2005
for ASAP7 at one 575 MHz clock, with a C++ testbench on Verilator.

```
 MAC rx --> kn_rx --> kn_fex --> kn_dsp <--> kn_fsc <--> kn_flk <--> AXI4 master (DRAM)
 host inject -^ |                |  ^                      ^
 (via kn_hif)   v                v  | retire               |
             kn_pbuf        kn_cluster (16 x kn_eng) <--> kn_mtr
                ^                |
                |                v
 MAC tx <-- kn_tx <-- kn_fmo <-- kn_ord
 host punt <- kn_hif <-/
 kn_csr (AXI4-Lite slave)    kn_err (log, counters, irq)
```

The specification is in `doc/`: `interface.rst` gives everything seen at the ports and
registers, `architecture.rst` the units and the interfaces between them, and
`design_review.rst` the review findings with the test or run that covers each. Each unit
has its own guide (`rx.rst`, `fex.rst`, `eng.rst`, `dsp.rst`, `flowstate.rst`, `mtr.rst`,
`backend.rst`, `control.rst`, `common.rst`), and `protocol_models.rst` describes the
model-checked lock-and-bypass protocol. Software sees the block through
`sw/include/kn_regs.h` and loads the parser program from `sw/include/kn_ucode.h`.

## Status

Every unit of the architecture except aging and scrub (`kn_age`) is written, passes its own
tests, and is connected in the top level `kn_top`. The system test runs frames end to end
through `kn_top` with the three applications and compares every output with the reference
model. The system targets are partly measured: see Measured results and Known issues.

| Unit | Modules | Tests (make target) |
|---|---|---|
| Receive and packet buffer | `kn_rx`, `kn_pbuf` | `test-fe`, `test-rx-smoke` |
| Field extraction engine | `kn_fex` | `test-fe`, `test-fex-smoke` |
| Flow lookup, flow-state cache, dispatcher | `kn_flk`, `kn_fsc`, `kn_dsp` | `test-fs`, `test-fsc-smoke`, `test-dsp-smoke`, `formal-dsp` (by hand) |
| Engine cluster | `kn_eng`, `kn_cluster` | `test-eng`, `test-iss`, `test-eng-smoke`, `test-cluster-smoke` |
| Meter unit | `kn_mtr` | `test-mtr`, `test-mtr-smoke` |
| Editor, reorder buffer, transmit | `kn_fmo`, `kn_ord`, `kn_tx` | `test-be`, `test-ord-smoke`, `formal-ord` (by hand) |
| Register file, error manager, host path | `kn_csr`, `kn_err`, `kn_hif` | `test-csr-smoke`, `test-hif-smoke`, `test-regs-header`, `test-sys` (`host_*` cases) |
| Common modules | `kn_ram_sp`, `kn_ram_1r1w`, `kn_secded_*`, `kn_fifo`, `kn_arb_rr`, `kn_rst_sync` | `test-secded`, `test-ram-flop`, `test-ram-macro`, `test-fifo-arb` |
| Top level | `kn_top` | `test-sys`, `test-sys-targets` and `test-sys-recovery-targets` (outside `make test`), `test-sysmodel` |

The firmware in `fw/` holds the three test applications (IPv4 forwarding, srTCM marking with
DiffServ remarking, and a stateful TCP firewall with NAT) in one C source tree. It builds
with `gcc-riscv64-unknown-elf` for RV32IM and natively for the reference model.

No Spike package is served by Debian or PyPI, so each thread's commit trace is checked
against the project's own RV32IM instruction-set simulator (`dv/iss`), written from the
RISC-V unprivileged ISA manual. The engine testbench (`test-eng`) compares every retired
instruction with it. The system test (`test-sys`) does the same for every packet that a thread
runs: a probe bound into `kn_cluster` reports the imem and dmem loads, each dispatch, each
retired instruction of the trace ports, each meter color and each retire read, and the
simulator runs the packet from the dispatched bank and compares every instruction and the
retire words. The meter colors are taken as the meter unit returned them. In the last run it
compared 83,480 instructions of 2,635 packets over the 12 cases.

## Building and testing

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Python 3 and the
Debian packages `gcc-riscv64-unknown-elf`, `picolibc-riscv64-unknown-elf`, `python3-scapy`,
`tshark` and `rumur`. `.ci/run` installs the Debian packages and runs the test command:

    make -j$(nproc) lint test elab mutants

It sets `KN_SYS_BUILD_JOBS=6`, the build jobs of the system model (otherwise `KN_BUILD_JOBS`,
2), and `KN_SYS_JOBS=4`, the number of system test cases run at once (otherwise one at a time).

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` in Verilog-2005 mode and slang on every unit top and `kn_top`, waivers in `rtl/lint_waivers.vlt`, and Icarus Verilog's Verilog-2005 parser on every `.v` file under `rtl/` |
| `make test` | Every self-checking test, with assertions on, on fixed seeds |
| `make elab` | Yosys reads every unit top and `kn_top` and fails on a latch, a loop, an undriven or a multiply driven net |
| `make mutants` | The planted test bugs of `dv/mutants/mutants.tsv` (see `doc/mutants.rst`) |
| `make test-sys-targets` | Targets (a), (b), (c) and (d) on the top level (outside CI) |
| `make test-sys-recovery-targets` | Target (d) alone, one case for each kind of injected error (outside CI, about 7 minutes) |
| `make model` | Both rumur models and every variant with one fix off (outside CI, about 5 minutes) |
| `make formal-dsp`, `make formal-ord` | SymbiYosys proofs of the lock table and the reorder buffer (outside CI) |
| `make synth` | Synthesis of the full-size `kn_top` in the OpenROAD flow with the ASAP7 platform, then slow-corner timing of the netlist with the cell count, the macros and each unit's worst path (outside CI) |
| `make synth-<unit>` | The same for one unit: `fex`, `dsp`, `fsc`, `flk`, `cluster`, `pbuf`, `ord`, `fmo`, `tx`, `csr`, `err`, `hif`, and `rx`, `eng`, `mtr` from their own configs (outside CI) |

Test cases that fail on the design as it stands are listed in `dv/known_failures.txt`. The
testbenches report a listed case that fails without failing the target, and fail the
target when a listed case passes, so the list stays current.

## Measured results

| Figure | Result | Requirement | Make target |
|---|---|---|---|
| Target (b), every lookup missing, 300 ns DRAM | 75.9 Mpps offered, nothing lost | at least 75 Mpps | `test-sys-targets` |
| Target (b) at a higher offered load | 104.2 Mpps with nothing lost (`--load 0.7`), drops at 118.9 Mpps | | `test-sys-targets` |
| Target (a), 210,944 frames over 10,000 flows, SYNs spread through the run | 148.8 Mpps out with no receive drop and every output as the model says, hit rate 0.953 (0.957 after the warm-up), 49.1 firmware instructions per packet | 148.8 Mpps, 95% hits, 48 instructions | `test-sys-targets` |
| Target (a) traffic with 1,024 SYNs back to back every 21 rounds | receive drops 13,357 frames | | `test-sys-targets` |
| Target (c), all hits after a warm-up, 80% load | 517 cycles maximum, 308 mean | at most 700 | `test-sys-targets` |
| Target (c), target (a) traffic shape, 80% load | 478 cycles maximum, 368 mean | at most 700 | `test-sys-targets` |
| Target (c), hits behind bursts of 64 SYNs, 80% load | 1,665 cycles maximum, 1,330 mean | at most 700 | `test-sys-targets` |
| Target (d), recovery after each kind of injected error at full line rate | not measured: the output is below full rate before any error | within 2,000 cycles | `test-sys-recovery-targets` |
| Target (d) at 80% load (`--load 0.8`), below the target's condition | watchdog 1,105, corrected ECC 8, uncorrected ECC 8, parity 390, DRAM read 5, DRAM write 6 cycles | | `test-sys-recovery-targets` |
| Parser rate, Ethernet, IPv4, TCP at 64 bytes | 3.00 cycles per packet | one per 3 cycles | `test-fe` |
| Meter rate and latency | one operation per 2.000 cycles, 11 cycles (11.45 from issue) | one per 2 cycles, under 16 | `test-mtr` |
| Flow lookup alone with every lookup missing | one lookup per 3.69 cycles (155.8 Mpps) | 75 Mpps | `test-fs` |
| Cache hit rate on target (a) traffic shape (1,024 live flows of 10,000, after a warm-up) | 0.9511 | at least 0.95 | `test-fs` |
| Cache commands at line rate, 5% new flows | 0.473 accepted per cycle, none refused, a SYN miss costs 3.00 issue slots | every offered command accepted | `test-fs` |
| Cache commands at line rate, every packet a new flow | 0.337 accepted per cycle, 4,357 cycles refused for installs | every offered command accepted | `test-fs` |
| Meter rate and latency | one operation per 2.000 cycles, 11 cycles | one per 2 cycles, under 16 | `test-mtr` |
| Back end at 64-byte frames | 1.50 cycles per frame | 3.86 (line rate) | `test-be` |
| Firmware instructions per packet (forwarding, srTCM, firewall) | 20.1, 42.1, 42.6 | about 48 | `test-eng` |
| `kn_rx` worst setup slack, slow corner, after synthesis | +14.8 ps | 0 or more at 1,739 ps | `synth-rx` |
| `kn_eng` worst path, slow corner, after synthesis | 1,431 ps | 1,739 ps | `synth-eng` |
| `kn_fex` worst path, slow corner, after synthesis | 1,272 ps | 1,739 ps | `synth-fex` |
| `kn_mtr` worst setup slack, slow corner, after synthesis | +332.8 ps (macro pins +1,321.7 ps) | 0 or more at 1,739 ps | `synth-mtr` |
| Protocol models | 25 passed, 0 failed | every fix holds, every variant fails | `model` |
| `kn_ord` after synthesis: cells, worst setup slack into flops | 11,060 cells (1,971 flops, 6 fakeram7_256x256), +859.8 ps | 0 or more at 1,739 ps | `synth-ord` |
| `kn_fmo` after synthesis: cells, worst setup slack into flops | 91,571 cells (18,553 flops, no macro), +662.4 ps | 0 or more at 1,739 ps | `synth-fmo` |
| Protocol models | 21 passed, 0 failed | every fix holds, every variant fails | `model` |
| Planted test bugs (30 rows, 16 in control logic) | 28 killed, 2 waived | at most two waived | `mutants` |

The synthesis figures are before placement, with ideal clocks and no wire load. The `kn_fex`
figure was taken before the last changes to its checksum checks.

## Known issues

Failing test cases (each is also a line of `dv/known_failures.txt`):

- `test-fs cache_rate_new_100`: with every packet a SYN of a new flow at line rate, misses
  fill the cache's miss queue and hold its pipeline, the fetch queue reaches six entries, and
  its installs then take issue cycles from offered commands.
- `test-fs cache_rate_new_100`: with every packet a SYN of a new flow at line rate, misses hold
  the cache pipeline on the miss channel, the fetch queue reaches six entries, and its installs
  then take issue cycles from offered commands.
- `test-sys-targets target_c_mixed`: hit latency reaches 1,615 cycles at 80% load, above the
  specification's 700.
- `test-sys-targets target_c_hits`: with the warm-up offered at 40% load, outputs from packet
  246 on differ in the IPv4 checksum and 248 are missing. It is not yet known whether receive
  drops or an edit or state fault cause it.
- `test-sys-targets target_a`: receive drops frames at full load, so 146,627 outputs are
  missing and the rate cannot be measured. The traffic sends its SYNs throughout, and the
  cache stalls on inserts (below).
- `test-fs cache_tag_error_dirty`: `kn_fsc` sends the poison write of a dirty line whose tag
  word is uncorrectable, but `kn_flk` does not act on it yet, so the flow's next packet sees its
  older DRAM state instead of `POISONED`.
- `test-fs cache_rate_new_100`: with every packet a SYN of a new flow at line rate, misses hold
  the cache pipeline on the miss channel, the fetch queue reaches six entries, and its installs
  then take issue cycles from offered commands.
- `test-sys-targets target_c_mixed`: hit latency reaches 1,665 cycles at 80% load, above the
  specification's 700. Its traffic opens 64 flows back to back, and the SYNs past the 16
  insert claims of `kn_flk` wait for claim rounds of about 356 cycles, with the hits behind
  them held in the reorder buffer.
- `test-sys-targets target_a_bursts`: the target (a) flows opened 1,024 at a time at line
  rate. The SYNs come faster than the block inserts flows, 512 sequence numbers fill and
  receive drops 13,357 frames as `NO_CELL`.
- `test-sys rec_watchdog_dirty`: thread faults are logged with sequence number 0 instead of
  the killed packet's. The kill, the punt, the state and the lock handoff are right.
- `test-sys rec_data_uncorrectable_key`: a double-bit error in the key bytes of a dirty line
  gives `ALIAS`, so the packet is passed unmodified instead of being dispatched `POISONED`.
- `test-sys rec_parity_reissue`: the meter journal is not built, so reissued packets are
  charged again, and later colors and token counts differ.
- `test-sys rec_dram_write_error`: after a failed write-back only the first lookup reads
  `POISONED`, the next one reads the lost state as `HIT`, and the failed write never leaves
  the write buffer, so `STATUS.DRAINED` stays clear.
- `test-sys rec_ecc_cache`: corrected errors in the stamp and class rows are counted but not
  logged.
- `test-sys rec_parity_reissue`, `rec_full_pool_reissue`: the commit-trace check compares a
  thread that an imem parity error stopped with the ISS, which runs on, and reports a
  mismatch. The recovery itself passes (order, state, first meter colors, quarantine, log).
- `test-sys-targets target_d_watchdog`, `target_d_ecc_corrected`, `target_d_ecc_uncorrected`,
  `target_d_parity`, `target_d_dram_read`, `target_d_dram_write`: all-hit traffic at full line
  rate runs at about 0.75 of the offered rate and about 450 outputs are missing before any
  error, so recovery cannot be measured.

Weaknesses and missed targets:

- Fills that arrive while misses wait for the lookup unit can fill the fetch queue, because
  installs then find few issue cycles, and later fills are answered without being installed.
  In the warm-up of the target (a) hit-rate case (one SYN of a new flow every 16 cycles), 170
  fills are dropped this way, and those flows miss once more later.
- Targets (a), (c) and (d) are not met or not measured. Target (d) needs error injection in
  the system test, which is not written.
- `kn_rx` closes 575 MHz by only 14.8 ps before placement. `kn_pbuf`, `kn_fsc`,
- `test-sys-targets target_c_mixed`: hit latency reaches 1,665 cycles at 80% load, above the
  specification's 700. Its traffic opens 64 flows back to back, and the SYNs past the 16
  insert claims of `kn_flk` wait for claim rounds of about 356 cycles, with the hits behind
  them held in the reorder buffer.
- `test-sys-targets target_a_bursts`: the target (a) flows opened 1,024 at a time at line
  rate. The SYNs come faster than the block inserts flows, 512 sequence numbers fill and
  receive drops 13,146 frames as `NO_CELL`.

Weaknesses and missed targets:

- A burst of fills faster than the cache installs them (one install at a time, in idle issue
  cycles) fills the fetch queue, and later fills are answered without being installed. The
  target (a) hit-rate case therefore paces its warm-up.
- `make lint` fails. Icarus Verilog in its Verilog-2005 mode finds SystemVerilog `[size]`
  array dimensions in `kn_dsp.v` (line 802), `kn_dsp_lock.v` (lines 43 to 46) and
  `kn_fsc_rewrite.v` (lines 24 and 25), and Verilator reports the unused parameter
  `FS_WR_POISON` of `kn_fsc_defs.vh` for `kn_flk`, `kn_fsc` and `kn_top`.
- Two arrays of `kn_flk` are over 4,096 bits but are not behind a RAM wrapper: the fill queue
  (8 x 610 bits) and the read slots' line addresses (128 x 34 bits). Synthesis admits them only
  because its flop-array limit is raised to the lock table's 10,496 bits.
- The cache accepts fewer than one packet per 3 cycles while many flows are inserted: a SYN
  that misses takes four issue slots, and the one-port tag array blocks the issue stage for
  the install's tag write. Receive then drops frames as `NO_CELL`.
- The block inserts new flows at about 25 Mpps, because `kn_flk` holds at most 16 claimed
  slots, each until its entry and slot writes complete (about two DRAM write latencies). A
  burst of SYNs faster than that fills the reorder buffer behind the waiting claims, and
  receive drops frames as `NO_CELL` once 512 sequence numbers are in flight. The all-hit
  target (c) case therefore offers its 256 warm-up SYNs at 10% load.
- The firewall meters every packet it forwards and marks AF traffic by color, which brings it
  to 49.1 instructions per packet on the target (a) traffic. At line rate that keeps 56 of the
  64 threads busy on average (63 at the peak), so the cluster has little room left. The
  meter index is the packet's source port, so connections whose ports agree in their low 14
  bits share a meter and their colors are order-free.
- Target (a) is met. Target (c) is met on all-hit traffic and on the target (a) shape but
  not behind bursts of SYNs. Target (d) is measured only below full line rate. The all-hit traffic of target (d) keeps its rate at 80% load and loses
  frames at 90% (72 outputs missing) and at full rate (446 missing).
- The block exposes no free count of cells, contexts, locks or read slots. The recovery cases
  check `STATUS.DRAINED` and read the packet buffer's free list through its RAM model, so a
  leaked lock or read slot would show only as a hang.
- `kn_rx` closes 575 MHz by only 14.8 ps before placement. `kn_mtr`'s memory address nets
  fail by 1,351 ps before placement because they are unbuffered. No synthesis of
  `kn_pbuf`, `kn_fsc`, `kn_flk`, `kn_dsp`, `kn_cluster` or the full-size `kn_top` has finished
  yet. On the shared machine, `synth-fsc` and `synth-dsp` were still in technology mapping after
  half an hour, and `make synth` was still in coarse synthesis after an hour, so no worst path
  of these units is known.
- Two mutants are waived, each with its reason in `dv/mutants/waivers.tsv`: M007 and M024
  change reset values that are never observed, and their equivalence proofs did not finish.
- `make formal-dsp` is a bounded proof to depth 13 at two entries. The unbounded proof did
  not finish in 10 minutes.
- Every stamp or class write marks a cache line dirty, which writes back more than the rule
  needs.
- `kn_flk` remembers only the last 16 flows answered `POISONED` because of a slot's poison
  flag. A relearned flow beyond those keeps the flag in DRAM and needs a second `relearn`
  after its next lookup from DRAM. A failed insert entry line, or a failed poison flag write,
  holds its write-buffer entry until the line is written again.
- `kn_hif` is tested only by its own smoke test and the system test.
- The dispatcher and aging error sources are tied to zero at the top level until the units
  drive them. The cluster and `kn_tx` give `kn_err` a sequence number, and the other sources
  leave log word 1 at zero.
- `kn_hif` has no testbench of its own beyond its smoke test. The system test covers it in
  the `host_*` cases (punt queue full, host backpressure at line rate, interleaved, forwarded
  and malformed injection, reset with a transfer offered on every port).
- Which of two frames that end close together on the MAC and inject streams gets the lower
  sequence number is not visible at the ports. `host_inject_interleaved` therefore punts
  every injected frame back to the host, and `host_inject_to_mac` matches each MAC output by
  its `tuser` and bytes and checks order only within each input stream, with forwarding
  traffic that keeps no flow state. Order across the two streams within one flow is not
  checked.
- The system test accepts any set of dropped punts as long as `PUNT_DROPS` and the log
  agree with it. Which punts the admission rule drops is checked only by `test-hif-smoke`.
  `host_table_init` reads back five sampled meters, not all 16,384.
- Only the engine cluster and transmit give `kn_err` a sequence number, so log word 1 reads
  zero for events of every other unit. The top level ties these fields, and the dispatcher
  and aging sources, to zero until the units drive them.
- `kn_top` merges the ECC counter events of three units through a backlog of 15 per counter,
  which no test exercises.
- `kn_eng.v`, `kn_dsp.v`, `kn_fsc.v`, `kn_flk.v` and `kn_fex_loop.v` are longer than about
  600 lines of logic and are not split yet.
- The meter journal is not cleared when a context is given to a new packet. If the first run
  of a reissued packet made no meter call, its reissued calls are answered from the journal of
  an earlier packet of the same context when that packet had the same 9-bit sequence number.
- The meter call field is 2 bits wide, so the engines send every call past the journal's four
  as call 3 with the reissue flag clear, which keeps such calls charged on every run. The
  reissue flag on the meter network therefore differs from bank word 0 bit 28 for those
  calls.
- `kn_eng.v`, `kn_dsp.v`, `kn_fsc.v` and `kn_flk.v` are longer than about 600 lines of logic
  and are not split yet.
- The message model of the protocol runs in about 2.5 minutes only with rumur's state packing
  off, and a loaded machine pushes it past the 5-minute limit: with a load average near 30 it
  took 664 s. Age checks are model-checked only in a two-packet copy of the message model.

Features not built:

- Aging and scrub (`kn_age`): age checks are not issued, and only the packet buffer and the
  cache are scrubbed or rewritten after a corrected error. `kn_mtr` takes scrub reads, but
  nothing drives its scrub port yet.
  cache are scrubbed or rewritten after a corrected error. `kn_flk` serves the aging reads,
  but `kn_dsp` has no age-check port (`age_dsp_*`, `dsp_age_*`) yet, so the age-check
  counterexamples of the protocol model have no `test-fs` case.
- Redirect entries for translated flows: the firewall cannot match a reply to a
  source-translated connection (see "Translated flows" in the interface specification).
- The meter journal: a packet reissued after an engine failure charges its meters again.
- `make pnr`, `make synth` of the whole design, coverage, the formal targets in CI, and the
  commit-trace check in the system test.
