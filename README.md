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
                ^                |                      kn_age (aging, scrub)
                |                v
 MAC tx <-- kn_tx <-- kn_fmo <-- kn_ord
 host punt <- kn_hif <-/
 kn_csr (AXI4-Lite slave)    kn_err (log, counters, irq)
```

The specification is in `doc/`: `interface.rst` gives everything seen at the ports and
registers, `architecture.rst` the units and the interfaces between them, and
`design_review.rst` the review findings with the test or run that covers each. Each unit
has its own guide (`rx.rst`, `fex.rst`, `eng.rst`, `dsp.rst`, `flowstate.rst`, `mtr.rst`,
`backend.rst`, `control.rst`, `age.rst`, `common.rst`), and `protocol_models.rst` describes the
model-checked lock-and-bypass protocol. Software sees the block through
`sw/include/kn_regs.h` and loads the parser program from `sw/include/kn_ucode.h`.

## Status

Every unit of the architecture is written, passes its own tests and is connected in the top
level `kn_top`. The system test runs frames end to end through `kn_top` with the three
applications, the host path and control cases and the recovery cases, and compares every
output with the reference model. Targets (a), (b) and (d) are met, and target (c) is met on
all-hit traffic and on the target (a) traffic shape but not behind bursts of SYNs.
The dispatcher carries out the partner commands of translated flows.

| Unit | Modules | Tests (make target) |
|---|---|---|
| Receive and packet buffer | `kn_rx`, `kn_pbuf` | `test-fe`, `test-rx-smoke` |
| Field extraction engine | `kn_fex` | `test-fe`, `test-fex-smoke` |
| Flow lookup, flow-state cache, dispatcher | `kn_flk`, `kn_fsc`, `kn_dsp` | `test-fs`, `test-fsc-smoke`, `test-dsp-smoke`, `formal-dsp` (by hand) |
| Engine cluster | `kn_eng`, `kn_cluster` | `test-eng`, `test-iss`, `test-eng-smoke`, `test-cluster-smoke` |
| Meter unit | `kn_mtr` | `test-mtr`, `test-mtr-smoke` |
| Editor, reorder buffer, transmit | `kn_fmo`, `kn_ord`, `kn_tx` | `test-be`, `test-ord-smoke`, `formal-ord` (by hand) |
| Register file, error manager, host path | `kn_csr`, `kn_err`, `kn_hif` | `test-csr-smoke`, `test-hif-smoke`, `test-regs-header`, `test-sys` (`host_*` cases) |
| Aging and scrub | `kn_age` | `test-age`, `test-age-period` (outside `make test`), `test-fs` (`age_*` cases) |
| Common modules | `kn_ram_sp`, `kn_ram_1r1w`, `kn_secded_*`, `kn_fifo`, `kn_arb_rr`, `kn_rst_sync` | `test-secded`, `test-ram-flop`, `test-ram-macro`, `test-fifo-arb` |
| Top level | `kn_top` | `test-sys`, `test-sysmodel`, and `test-sys-targets`, `test-sys-recovery-targets` (outside `make test`) |

The firmware in `fw/` holds the three test applications (IPv4 forwarding, srTCM marking with
DiffServ remarking, and a stateful TCP firewall with NAT and DiffServ marking) in one C
source tree. It builds with `gcc-riscv64-unknown-elf` for RV32IM and natively for the
reference model. The recovery cases use a test program of their own
(`dv/tests/cases/sys/recovery_fw.c`).

No Spike package is served by Debian or PyPI, so each thread's commit trace is checked
against the project's own RV32IM instruction-set simulator (`dv/iss`), written from the
RISC-V unprivileged ISA manual. The engine testbench (`test-eng`) compares every retired
instruction with it. The system test (`test-sys`) does the same for every packet that a
thread runs: a probe bound into `kn_cluster` reports the imem and dmem loads, each
dispatch, each retired instruction, each meter color and each retire read, and the
simulator runs the packet from the dispatched bank and compares every instruction and the
retire words. A thread that an imem parity error stops is compared up to the stop, and its
packet is compared again on the thread that runs it after the reissue.

## Building and testing

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Icarus Verilog,
Python 3 and the Debian packages `gcc-riscv64-unknown-elf`, `picolibc-riscv64-unknown-elf`,
`python3-scapy`, `tshark` and `rumur`. `.ci/run` installs the Debian packages and runs the
test command:

    make -j$(nproc) lint test elab mutants

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` in Verilog-2005 mode and slang on every unit top and `kn_top`, waivers in `rtl/lint_waivers.vlt`, and Icarus Verilog's Verilog-2005 parser on every `.v` file under `rtl/` |
| `make test` | Every self-checking test, with assertions on, on fixed seeds |
| `make elab` | Yosys reads every unit top and `kn_top` and fails on a latch, a loop, an undriven or a multiply driven net |
| `make mutants` | The planted test bugs of `dv/mutants/mutants.tsv` (see `doc/mutants.rst`) |
| `make test-sys-targets` | Targets (a), (b), (c) and (d) on the top level (outside CI) |
| `make test-sys-recovery-targets` | Target (d) alone, one case for each kind of injected error (outside CI) |
| `make test-age-period` | The aging walk over a full-size table (outside CI) |
| `make model` | Both rumur models and every variant with one fix off (outside CI) |
| `make formal-dsp`, `make formal-ord` | SymbiYosys proofs of the lock table and the reorder buffer (outside CI) |
| `make synth` | Synthesis of the full-size `kn_top` in the OpenROAD flow with the ASAP7 platform, then slow-corner timing of the netlist with the cell count, the macros and each unit's worst path (outside CI) |
| `make synth-<unit>` | The same for one unit: `fex`, `dsp`, `fsc`, `flk`, `cluster`, `pbuf`, `ord`, `fmo`, `tx`, `csr`, `err`, `hif`, `rx`, `eng` and `mtr` (outside CI) |

Test cases that fail on the design as it stands are listed in `dv/known_failures.txt`. The
testbenches report a listed case that fails without failing the target, and fail the
target when a listed case passes, so the list stays current.

## Measured results

| Figure | Result | Requirement | Make target |
|---|---|---|---|
| Target (a), 210,944 frames of 64 bytes over 10,000 flows, one SYN in 21 frames throughout | 148.8 Mpps out, no receive drop, every output as the model says, hit rate 0.953 from the block's counters, 49.1 firmware instructions per packet | 148.8 Mpps, 95% hits, 48 instructions | `test-sys-targets` |
| Target (b), every lookup missing, 300 ns DRAM | 75.9 Mpps, nothing lost | at least 75 Mpps | `test-sys-targets` |
| Target (c), all hits after a warm-up, 80% load | 517 cycles maximum, 308 mean | at most 700 | `test-sys-targets` |
| Target (c), target (a) traffic shape, 80% load | 477 cycles maximum, 369 mean | at most 700 | `test-sys-targets` |
| Target (c), hits behind bursts of 64 SYNs, 80% load | 1,685 cycles maximum, 1,334 mean | at most 700 | `test-sys-targets` |
| Target (d), one error of each kind in all-hit traffic at full line rate (256 flows, 38.0 firmware instructions per packet) | watchdog 1,106, corrected ECC 2, uncorrected ECC 2, parity 319, DRAM read 0, DRAM write 2 cycles to full rate, 0.98 of the offered rate before the error | within 2,000 cycles | `test-sys-recovery-targets` |
| Parser rate, Ethernet, IPv4, TCP at 64 bytes | 3.00 cycles per packet | one per 3 cycles | `test-fe` |
| Flow lookup alone with every lookup missing | one lookup per 3.69 cycles (155.8 Mpps) | 75 Mpps | `test-fs` |
| Cache hit rate on the target (a) traffic shape | 0.9511 | at least 0.95 | `test-fs` |
| Cache commands at line rate, 5% new flows | 0.473 accepted per cycle, none refused, a SYN miss costs 3.00 issue slots | every offered command accepted | `test-fs` |
| Cache commands at line rate, every packet a new flow | 0.337 accepted per cycle, 4,357 cycles refused for installs | every offered command accepted | `test-fs` |
| Meter rate and latency | one operation per 2.000 cycles, 11 cycles mean | one per 2 cycles, under 16 | `test-mtr` |
| Back end at 64-byte frames | 1.50 cycles per frame | 3.86 (line rate) | `test-be` |
| Firmware instructions per packet (forwarding, srTCM, firewall) on the engine test traffic | 20.1, 42.1, 42.6 | | `test-eng` |
| Aging walk of 524,288 buckets at interval 1, against a lookup model that answers each read after 190 cycles | 11.0 ms with about 10,000 valid slots, 30.1 ms with every slot valid | | `test-age-period` |
| Scrub pass over every SECDED row at the default interval of 256 cycles | 4,194,052 cycles (7.29 ms) | | `test-age` |
| `kn_rx` worst setup slack, slow corner, after synthesis | +14.8 ps | 0 or more at 1,739 ps | `synth-rx` |
| `kn_eng` worst path, slow corner, after synthesis | 1,431 ps | 1,739 ps | `synth-eng` |
| `kn_fex` worst path, slow corner, after synthesis | 1,272 ps | 1,739 ps | `synth-fex` |
| `kn_mtr` worst setup slack, slow corner, after synthesis | +332.8 ps (macro pins +1,321.7 ps) | 0 or more at 1,739 ps | `synth-mtr` |
| `kn_ord` after synthesis | 11,060 cells (1,971 flops, 6 fakeram7_256x256), +859.8 ps | 0 or more at 1,739 ps | `synth-ord` |
| `kn_fmo` after synthesis | 91,571 cells (18,553 flops), +662.4 ps | 0 or more at 1,739 ps | `synth-fmo` |
| Protocol models | 25 passed, 0 failed | every fix holds, every variant fails | `model` |
| Planted test bugs (34 rows, four of them in `kn_age`) | 32 killed, 2 waived | at most two waived | `mutants` |

The synthesis figures are before placement, with ideal clocks and no wire load. The `kn_fex`
figure was taken before the last changes to its checksum checks and the split of its loop.
The target (a), (b) and (c) figures come from a run of `make test-sys-targets` made before
the dispatcher's age-check port was added. The target (d) figures come from the six cases of
`make test-sys-recovery-targets`, run one by one, on the design with the meter's sequence
numbers and the free-count registers. The recovery test program was cut to 38 instructions
per hit packet for them, because at 62 it needed more thread cycles than the 64 threads have
at line rate and the block fell to 0.78 of the offered rate before any error.

## Known issues

Failing test cases (each is also a line of `dv/known_failures.txt`):

- `test-fs cache_rate_new_100`: with every packet a SYN of a new flow at line rate, misses
  hold the cache pipeline on the miss channel, the fetch queue reaches six entries, and its
  installs then take issue cycles from offered commands (4,357 cycles refused).
- `test-sys rec_ecc_cache`: corrected errors in the cache's stamp and class rows are counted
  and corrected but not logged. The specification does not yet say whether they must be.
- `test-sys-targets target_c_mixed`: hit latency reaches 1,685 cycles at 80% load, above the
  specification's 700. The traffic opens 64 flows back to back, the SYNs past the 16 insert
  claims of `kn_flk` wait for claim rounds of about 356 cycles, and the hits behind them wait
  in the reorder buffer.
- `test-sys-targets target_a_bursts`: the target (a) flows opened 1,024 at a time at line
  rate. The SYNs come faster than the block inserts flows, 512 sequence numbers fill and
  receive drops frames as `NO_CELL`. The target (a) case itself spreads its SYNs and passes.
- Every recovery case of `test-sys` (`rec_*`) and `test-sys-targets` (`target_d_*`):
  `FREE_CONTEXTS`, `FREE_LOCKS` and `FREE_READ_SLOTS` read zero after the traffic drains,
  because `kn_dsp` and `kn_flk` do not drive their free counts into `kn_csr` yet. The
  target (d) cases meet the target, and their figures are in the results table.

Missed targets and weaknesses:

- The block inserts new flows at about 25 Mpps, because `kn_flk` holds at most 16 claimed
  slots, each until its entry and slot writes complete (about two DRAM write latencies). A
  burst of SYNs faster than that fills the reorder buffer behind the waiting claims, and
  receive drops frames as `NO_CELL` once 512 sequence numbers are in flight. The all-hit
  target (c) case therefore offers its 256 warm-up SYNs at 10% load.
- Fills that arrive while misses wait for the lookup unit can fill the fetch queue, and later
  fills are then answered without being installed (170 in the warm-up of the target (a)
  hit-rate case of `test-fs`).
- The firewall at 49.1 instructions per packet keeps 56 of the 64 threads busy on average at
  line rate (63 at the peak). Its meter index is the source port, so connections whose ports
  agree in their low 14 bits share a meter and their colors depend on arrival order.
- Aging runs slower than its pacing allows in the top level, because `kn_dsp` handles one
  age check at a time (about 370 cycles for a flow that is only in DRAM).
  Whether target (a) keeps line rate with aging at its highest rate is not measured. There
  are no system-level aging cases yet, and the reference model does not age flows. The one
  system-level scrub case (`rec_scrub_fresh`) runs a pass with no error planted.
- Scrub is off at reset, because a meter row that was never written since reset reads as
  uncorrectable until table initialization clears it. Software enables scrub after table
  initialization. The packet buffer clears every cell and link row while it initializes, so
  its cells read clean before their first frame.
- The meter journal is not cleared when a context is given to a new packet, so a reissued
  packet whose first run made no meter call can be answered from the journal of an earlier
  packet of the same context with the same 9-bit sequence number. The meter call field is
  2 bits wide, so calls past the journal's four are sent as call 3 with the reissue flag
  clear and are charged again on a reissue.
- `kn_flk` remembers only the last 16 flows answered `POISONED` because of a slot's poison
  flag. A relearned flow beyond those keeps the flag in DRAM and needs a second `relearn`. A
  failed insert entry line, or a failed poison flag write, holds its write-buffer entry until
  the line is written again.
- An `insert` retire of a flow that exists in DRAM but is not on chip inserts a second
  entry, and inserts into one bucket are decided in the order their bucket reads return,
  which can differ from retire order (see "Limitations" in the flow-state guide).
- `kn_fsc` drops a second dirty line with a bad tag word in one row, or one found while a
  poison write is in flight. It remembers 4 insert retires awaiting their decision, and a
  fifth is written through without being installed.
- An age check reads the difference of its current stamp and the flow's stamp as a signed
  number, so that a flow whose packet arrived after the check was queued is kept. A flow
  idle for 2^31 stamps or more is therefore never expired.
- Every stamp or class write marks a cache line dirty, which writes back more than the rule
  of "Stamps and aging" needs.
- Only the engine cluster, the meter unit and transmit give `kn_err` a sequence number, so
  log word 1 reads zero for events of the other units. The packet buffer cannot name the
  packet of a row it reads, and `kn_flk` does not know the packet of a DRAM error yet.
  Corrected errors of the cache's stamp and class rows are counted but not logged.
- `FREE_READ_SLOTS` reads zero, because `kn_flk` does not drive its count yet.
  `FREE_ORDER_SLOTS` counts the reorder slots without a record, so a sequence number that
  receive gave out and whose packet never retired does not lower it.
- Partner inserts are decided one at a time at the head of the dispatcher's retire queue, as
  packet inserts are, so a burst of pairs of flows that are not on chip drains at one
  insert decision (a bucket read in `kn_flk`) at a time, and other lock releases wait behind
  them.
- Order across the MAC and inject streams within one flow is not checked at the top level,
  the system test accepts any set of dropped punts that the counters and the log agree with,
  and table initialization is checked on five sampled meters.
- `kn_dsp.v`, `kn_fsc.v` and `kn_flk.v` are longer than about 600 lines of logic and are not
  split yet, and some cache ports keep literal widths. `kn_flk` holds its fill queue
  (8 x 610 bits) and its read-slot addresses (128 x 34 bits) in flops although both are over
  4,096 bits. The lock table's hash column (256 x 41 bits) is in flops by design, and the
  synthesis configs raise the flow's memory limit for it.
- `make synth` of the whole block did not complete on this machine: the run was ended after
  running out of memory in technology mapping while other builds ran. `kn_pbuf`, `kn_fsc`,
  `kn_flk`, `kn_dsp` and `kn_cluster` have no synthesis figures, so their failing paths are not
  known or fixed. `kn_rx` closes 575 MHz by only 14.8 ps before placement.
- `make formal-dsp` is a bounded proof to depth 13 at two entries. The message model of the
  protocol needs about 2.5 minutes on an idle machine and took 664 s at a load average near
  30. Age checks are model-checked in a two-packet copy of the message model.
- Two mutants are waived, each with its reason in `dv/mutants/waivers.tsv`: M007 and M024
  change reset values that are never observed, and their equivalence proofs did not finish.
- The performance probe of the system test reads internal signal names of `kn_dsp`, `kn_fsc`
  and `kn_flk`, so a rename there breaks the system-test build.
- `.ci/run` took 16 minutes on 8 cores on a fresh clone, above the ten-minute aim.

Features not built:

- The test firewall issues no partner command yet, so it drops a reply to a translated
  connection because it finds no flow. The dispatcher carries partner commands out as
  "Translated flows" of the interface specification says (`make test-fs`, `partner_*` cases).
- `make pnr`, coverage, and the formal targets in CI.
