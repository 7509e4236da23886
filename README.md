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
model-checked lock-and-bypass protocol. `coverage.rst` describes the coverage target. Software sees the block through
`sw/include/kn_regs.h` and loads the parser program from `sw/include/kn_ucode.h`.

## Status

Every unit of the architecture is written, passes its own tests and is connected in the top
level `kn_top`. The system test runs frames end to end through `kn_top` with the three
applications, the host path and control cases, the recovery cases, the aging and scrub cases
and the translated-flow cases, and compares every output with the reference model. Targets
(b) and (d) are met. Target (a) is met on the firewall with DiffServ marking on one flow in 4,
and also when one flow in 40 is source-translated.
Target (c) is met on all-hit traffic and on the target (a) traffic shape but not behind
bursts of SYNs. Translated flows are built: the dispatcher carries out partner commands, and
the firewall translates replies from the reply entry.

The flow table never holds two entries of one key: an `insert` retire looks its key up before
it claims a slot. A DRAM write that fails is repaired from its own write-buffer entry, a
`relearn` clears the poison of any number of flows, a dirty line whose tag word is lost is
written back poisoned and never dropped, and the meter journal belongs to one packet. The
system test checks after every case that no bucket in DRAM holds two entries of one key.
Its lock handoff cases (`lock_*`) sweep a flow's next packet across its lock release and its
insert decision, and run aging at interval 1, inserts on shared buckets, a nearly full lock
table (248 of 256 entries) and partner commands met by replies.

The block does not yet meet 575 MHz. Synthesis below gives the figures, and Known issues says
what fails.

| Unit | Modules | Tests (make target) |
|---|---|---|
| Receive and packet buffer | `kn_rx`, `kn_pbuf` | `test-fe`, `test-rx-smoke` |
| Field extraction engine | `kn_fex` | `test-fe`, `test-fex-smoke` |
| Flow lookup, flow-state cache, dispatcher | `kn_flk`, `kn_fsc`, `kn_dsp` | `test-fs`, `test-fsc-smoke`, `test-dsp-smoke`, `formal` (proof `lock`) |
| Engine cluster | `kn_eng`, `kn_cluster` | `test-eng`, `test-iss`, `test-eng-smoke`, `test-cluster-smoke` |
| Meter unit | `kn_mtr` | `test-mtr`, `test-mtr-smoke` |
| Editor, reorder buffer, transmit | `kn_fmo`, `kn_ord`, `kn_tx` | `test-be`, `test-ord-smoke`, `formal` (proofs `ord4`, `ord8`) |
| Register file, error manager, host path | `kn_csr`, `kn_err`, `kn_hif` | `test-csr-smoke`, `test-hif-smoke`, `test-regs-header`, `test-sys` (`host_*` cases) |
| Aging and scrub | `kn_age` | `test-age`, `test-age-period` (outside `make test`), `test-fs` (`age_*` cases), `test-sys` (`age_*`, `scrub_*` cases) |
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

    make -j$(nproc) lint test elab coverage formal mutants

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` in Verilog-2005 mode and slang on every unit top and `kn_top`, waivers in `rtl/lint_waivers.vlt`, and Icarus Verilog's Verilog-2005 parser on every `.v` file under `rtl/` |
| `make test` | Every self-checking test, with assertions on, on fixed seeds |
| `make elab` | Yosys reads every unit top and `kn_top` and fails on a latch, a loop, an undriven or a multiply driven net |
| `make coverage` | Every test of `make test` again on models built with Verilator's line and user counters, in `build/coverage`, merged with `verilator_coverage` into one report with a row per unit (see the coverage guide). With `test` in the same make call, as in CI, the tests run only once, with the counters, and both targets take their verdict from that run; fails below 90% of lines or branches for a unit or the whole RTL, on a file of `rtl/kn_top.f` without data, or on a missed cover point of a test plan, unless the gap is listed in `dv/coverage/known_gaps.tsv` |
| `make coverage-report` | The coverage report again from the data of the last run |
| `make formal` | SymbiYosys proofs of the lock table (`lock`) and the reorder buffer (`ord4`, `ord8`), all unbounded, one line per proof with its engine, depth and result; a counterexample, an undecided proof or a proof past `FORMAL_TIMEOUT` (600 s) fails it. `make formal-dsp` and `make formal-ord` run one unit's proofs |
| `make mutants` | The planted test bugs of `dv/mutants/mutants.tsv` (see the mutants guide) |
| `make test-sys-targets` | Targets (a), (b), (c) and (d) on the top level (outside CI) |
| `make test-sys-recovery-targets` | Target (d) alone, one case for each kind of injected error (outside CI) |
| `make test-age-period` | The aging walk over a full-size table (outside CI) |
| `make model` | The rumur models (message, pipeline, age-check and partner-command runs) and every variant with one fix off (outside CI) |
| `make synth` | Synthesis of the full-size `kn_top` in the OpenROAD flow with the ASAP7 platform, bottom up (each unit in its own run), then slow-corner timing of the linked netlists with the cell count, the macros and each unit's worst path (outside CI); `make synth-sta` times existing netlists again |
| `make synth-<unit>` | The same for one unit: `fex`, `dsp`, `fsc`, `flk`, `cluster`, `pbuf`, `ord`, `fmo`, `tx`, `csr`, `err`, `hif`, `rx`, `eng`, `mtr` and `age` (outside CI); the synthesis guide describes the flow |
| `make synth-stat-<unit>` | The generic gates of every module of `kn_dsp`, `kn_flk` or `kn_fsc` before flattening, Yosys without ABC (outside CI) |
| `make pnr` | Layout of every unit of the layout list (`PNR_UNITS` in `mk/pnr.mk`) in the OpenROAD flow with the ASAP7 platform, one at a time, then one row per unit with cells, unrouted nets, router DRC violations and worst setup and hold slack at the slow and fast corners (outside CI); `make pnr-<unit>` lays out and reports one unit, `make pnr-report` prints the rows again |
| `make gate` | Gate-level checks of the synthesized netlists (outside CI): `gate-xreset` starts the netlists of `kn_ord`, `kn_tx`, `kn_csr`, `kn_err`, `kn_hif` and `kn_age` from X in Icarus Verilog and checks that every control output is known during and after reset, `gate-ord-smoke` runs the back-end smoke test with the `kn_ord` netlist in place of its RTL, and `gate-sys` runs 21 system cases on `kn_top` with the netlists of `kn_ord`, `kn_tx`, `kn_csr`, `kn_err`, `kn_hif` and `kn_age` in place of their RTL |

Test cases that fail on the design as it stands are listed in `dv/known_failures.txt`. The
testbenches report a listed case that fails without failing the target, and fail the
target when a listed case passes, so the list stays current.

## Measured results

| Figure | Result | Requirement | Make target |
|---|---|---|---|
| Target (a), 210,944 frames of 64 bytes over 10,000 flows, one SYN in 21 frames throughout, one flow in 4 AF-marked | 148.8 Mpps out, no receive drop, every output as the model says, hit rate 0.953 from the block's counters, 48.4 firmware instructions per packet after the warm-up, hit latency 482 mean and 599 maximum cycles | 148.8 Mpps, 95% hits, 48 instructions | `test-sys-targets` (`target_a`) |
| Target (a) traffic with one flow in 40 source-translated and one in 3 AF-marked | 148.8 Mpps out, no receive drop, every output as the model says, hit rate 0.951 (0.956 after the warm-up), 50.3 firmware instructions per packet, hit latency 501 mean and 756 maximum cycles | 148.8 Mpps, 95% hits, 48 instructions | `test-sys-targets` (`target_a_translated`) |
| Target (a) with aging at interval 1 | 148.8 Mpps out, hit rate 0.953, every output as the model says; 4,190 age checks (53 skipped on a held lock) in 851,005 cycles | line rate kept | `test-sys-targets` (`target_a_aging`) |
| Target (b), every lookup missing, 300 ns DRAM | 75.9 Mpps, nothing lost, latency mean 625 and maximum 631 cycles | at least 75 Mpps | `test-sys-targets` (`target_b`) |
| Target (c), all hits after a warm-up, 80% load | 470 cycles maximum, 280 mean | at most 700 | `test-sys-targets` (`target_c_hits`) |
| Target (c), target (a) traffic shape, 80% load | 515 cycles maximum, 381 mean | at most 700 | `test-sys-targets` (`target_c_spread`) |
| Target (c), hits behind bursts of 64 SYNs, 80% load | 782 cycles maximum, 463 mean | at most 700 | `test-sys-targets` (`target_c_mixed`) |
| Target (d), one error of each kind in all-hit traffic at full line rate (256 flows, 38 firmware instructions per packet) | watchdog 1,109, corrected ECC 0, uncorrected ECC 0, parity 319, DRAM read 1, DRAM write 0 cycles to full rate; 148.0 to 148.4 Mpps and 0.98 of the offered rate before the error | within 2,000 cycles | `test-sys-recovery-targets` |
| Parser rate, Ethernet, IPv4, TCP at 64 bytes | 3.00 cycles per packet | one per 3 cycles | `test-fe` |
| Flow lookup alone with every lookup missing | one lookup per 3.22 cycles (178.5 Mpps) | 75 Mpps | `test-fs` |
| Inserts with every packet a SYN of a new flow, DRAM writes answered after 173 cycles | one per 5.79 cycles (99.4 Mpps), 2.00 DRAM writes per insert | line rate | `test-fs` (`insert_rate`, `insert_rate_stated`) |
| The same with writes answered after 40 cycles | one per 3.86 cycles (149.0 Mpps) | line rate | `test-fs` (`insert_rate_fast_writes`) |
| Aging reads beside all-miss lookups | 0.0442 per cycle (0.0447 alone), lookups one per 3.16 cycles, as alone | | `test-fs` (`age_read_rate`) |
| Cache hit rate on the target (a) traffic shape | 0.9521 | at least 0.95 | `test-fs` |
| Cache commands at line rate, 5% new flows | 0.473 accepted per cycle, none refused, a SYN miss costs 3.00 issue slots | every offered command accepted | `test-fs` |
| Cache commands at line rate, every packet a new flow | 0.513 accepted per cycle, none refused for installs, a SYN costs 2.43 issue slots | every offered command accepted | `test-fs` |
| 100 DRAM write errors under line-rate traffic (60 insert entry lines, 20 slot words, 20 evictions) | the block drains with every free count at its reset value, then 2,000 hits at one dispatch per 3.87 cycles | line rate | `test-fs` (`write_errors_free_entries`) |
| 100 failed write-backs and 50 failed poison flag writes among hits at line rate | every output as the model says, hits at 1.000 of the offered line rate after the errors, `STATUS.DRAINED` and every free count at its reset value | full rate again | `test-sys` (`int_write_errors_100`) |
| Meter rate and latency | one operation per 2.000 cycles, 11 cycles mean | one per 2 cycles, under 16 | `test-mtr` |
| Back end at 64-byte frames | 1.50 cycles per frame | 3.86 (line rate) | `test-be` |
| Firewall instructions per packet on the engine test traffic | 48.4 | | `test-eng` |
| Firewall hit paths on one bank each | 43 plain, 53 translated, 61 AF-marked, 71 both; a SYN 57, a translated SYN 94; a FIN 62 plain and 65 translated; a last ACK 67 plain (the first one, which keeps the entry) or 63 (the other side's, which deletes it), and 63 or 68 translated | | `test-sys` (`nat_model`) |
| Aging walk of 524,288 buckets at interval 1, against a lookup model that answers each read after 190 cycles | 11.0 ms with about 10,000 valid slots, 30.1 ms with every slot valid | | `test-age-period` |
| Scrub pass over every SECDED row at the default interval of 256 cycles | 4,194,052 cycles (7.29 ms) | | `test-age` |
| Scrub pass at interval 1 on the top level | about 32,770 cycles | | `test-sys` (`scrub_arrays`) |
| Protocol models on 2 threads | Whole target without the poisoned-flow run and with the pipeline model without insert decisions: 36 runs passed, 0 failed (message model 12,843,807 states in 547 s, age-check run 2,516,659, partner message run 1,167,370, and each of the 31 variants with a fix off fails). Run alone: the poisoned-flow run, 2,024,046 states, its 3 variants failing (4 passed); the pipeline model with insert decisions, 704,908 states, with decision slots 737,258, the partner pipeline runs 2,409,067 and 2,571,143, and the variants without the same-bucket hold failing (14 passed) | every fix holds, every variant fails | `model`, and `model` with `KN_MODELS` naming the runs run alone |
| Planted test bugs (34 rows, four of them in `kn_age`) | 32 killed, 2 waived (M007 and M024, with their reasons in `dv/mutants/waivers.tsv`) | at most two waived | `mutants` |
| Line and branch coverage of the RTL over the tests of `make test` | lines 99.2% (1,147 of 1,156 points), branches 99.0% (2,799 of 2,828), every unit at least 90.0% of lines and 91.7% of branches (`kn_hif`), every other unit at least 97.0% and 97.8%; 38 of 38 bound checker cover points and 485 of 488 testbench cover points hit, 248 of 265 test plan rows with a cover point | 90% of lines and branches, each unit and in total | `coverage` |
| Formal proofs | `lock` (k-induction, closes at k = 1), `ord4` and `ord8` (abc pdr), all unbounded and passed | every proof passes | `formal` |
| Netlists started from X in Icarus Verilog (8 reset cycles, 2,000 after) | `kn_ord`, `kn_tx`, `kn_csr`, `kn_err`, `kn_hif`, `kn_age`: every control output known from the second reset cycle on | control outputs known after reset | `gate-xreset` |
| Back-end smoke test with the synthesized `kn_ord` | 53,505 checks passed, 0 failed | | `gate-ord-smoke` |
| System test on `kn_top` with six unit netlists (`kn_ord`, `kn_tx`, `kn_csr`, `kn_err`, `kn_hif`, `kn_age`, 162,996 cells) in place of their RTL | 21 system cases (forwarding, marking, firewall, host punt and inject, register reset, aging and scrub) pass against the reference model, in two runs of 17 and 4 cases | the netlist passes one top-level test | `gate-sys` |
| `kn_csr` layout with the split port budgets (15,953 cells, 91 x 91 µm die, 35% utilization, 3 router threads) | every net routed (22,068), 0 router DRC violations after five iterations, setup −154.7 ps at WC and −77.3 ps at BC on three paths from `rst_n` to the AXI4-Lite ready outputs, hold +5.4 ps at WC and +0.6 ps at BC, reset recovery and removal positive at both corners; 38 minutes, 7.3 GB | every net routed, no DRC violation, slack 0 or more at WC and BC | `pnr-csr` |

The `test-sys-targets` figures come from one run of that target on the current design. It
includes the target (d) cases of `make test-sys-recovery-targets`. The recovery test program
takes 38 instructions per hit packet, so that its thread cycles fit in what the 64 threads have
at line rate.

The walk period of aging follows from the target (a) aging run: 0.00492 age checks per cycle,
so a full table of 4,194,304 entries is walked every 853.3 million cycles (1.48 s). Its table
holds about a thousand live flows in 16,384 buckets, so the figure for a full table is an
extrapolation.

### Synthesis

`make -j4 synth` builds every unit netlist in the OpenROAD flow with the ASAP7 platform and
the glue of `kn_top`, and times the linked block at the slow corner before placement, with
ideal clocks and no wire load, against 1,739 ps. It ran from scratch in 15 minutes on 8 cores.
Each unit is timed alone against its own constraints (`make synth-sta-<unit>`), whose port
budgets split the period: every input may arrive at 40% of the period and every output must
leave by 40%, so that the receiving unit has the other 60%. `kn_dsp`, `kn_fsc` and `kn_flk`
keep their hierarchy in synthesis, so that ABC maps them in parts, and the others are flat.
Run times are those of the flow's Yosys step, with up to four runs side by side.

| Unit | Cells | Flip-flops | Macros | Into flops | Into macro pins | To outputs | Run time | Make target |
|---|---|---|---|---|---|---|---|---|
| `kn_rx` | 42,799 | 8,991 | 25 fakeregfile_32x46 | +126.7 ps | +496.4 ps | −241.5 ps | 46 s | `synth-sta-rx` |
| `kn_pbuf` | 38,936 | 6,469 | 31 fakeram7_2048x39, 32 fakeregfile_128x64 | +167.7 ps | +316.4 ps | −136.0 ps | 1 min 5 s | `synth-sta-pbuf` |
| `kn_fex` | 182,103 | 36,621 | none | +497.4 ps |  | +248.7 ps | 3 min 5 s | `synth-sta-fex` |
| `kn_dsp` | 238,041 | 47,165 | 4 fakeram7_256x256, 7 fakeram_256x128, 9 fakeram_256x64, 30 fakeregfile_128x64, 25 fakeregfile_64x64 | +120.2 ps | −55.2 ps | −246.4 ps | 9 min 50 s | `synth-sta-dsp` |
| `kn_fsc` | 413,712 | 40,463 | 30 fakeram7_2048x39, 56 fakeram_512x8, 36 fakeregfile_128x64 | −298.1 ps | −325.3 ps | −543.1 ps | 6 min 44 s | `synth-sta-fsc` |
| `kn_flk` | 316,363 | 35,060 | 19 fakeram7_64x28, 20 fakeregfile_128x64, 26 fakeregfile_32x46 | +80.3 ps | +66.6 ps | −327.2 ps | 7 min 4 s | `synth-sta-flk` |
| `kn_eng` | 86,624 | 10,721 | 2 fakeram7_2048x39 | +239.9 ps | +176.4 ps | +220.9 ps | 2 min 9 s | `synth-sta-eng` |
| `kn_cluster` with 16 engines | 1,440,713 | 182,505 | 32 fakeram7_2048x39 | +239.9 ps | +176.4 ps | +462.1 ps | 52 s (glue) | `synth-sta-cluster` |
| `kn_mtr` | 25,788 | 4,720 | 64 fakeram7_2048x39, 4 fakeram_64x20 | +427.0 ps | +1,283.0 ps | −183.2 ps | 48 s | `synth-sta-mtr` |
| `kn_ord` | 11,080 | 1,991 | 6 fakeram7_256x256 | +670.7 ps | +679.3 ps | +394.7 ps | 15 s | `synth-sta-ord` |
| `kn_fmo` | 91,960 | 18,652 | none | +460.8 ps |  | −243.6 ps | 1 min 0 s | `synth-sta-fmo` |
| `kn_tx` | 47,873 | 8,993 | none | +513.3 ps |  | −254.1 ps | 27 s | `synth-sta-tx` |
| `kn_csr` | 15,953 | 2,914 | none | +604.3 ps |  | −71.5 ps | 22 s | `synth-sta-csr` |
| `kn_err` | 36,978 | 6,906 | none | +830.4 ps |  | +215.1 ps | 27 s | `synth-sta-err` |
| `kn_hif` | 24,713 | 4,970 | 10 fakeregfile_64x64 | +300.6 ps | +372.6 ps | −69.5 ps | 8 s | `synth-sta-hif` |
| `kn_age` | 26,399 | 4,795 | 7 fakeregfile_64x64 | +430.4 ps | +1,146.8 ps | +348.6 ps | 36 s | `synth-sta-age` |

`make synth-sta` times the whole block over these netlists and the glue of `kn_top`: 2,953,417
cells, 411,217 flip-flops and 473 macros, worst slack −298.1 ps into flops and −325.3 ps into
macro pins (both in `kn_fsc`), +416.6 ps to the output ports, total negative slack
−1,377,751 ps. Only `kn_fsc` has failing paths in the block, all inside the unit. `kn_flk` has
+80.3 ps into flops and +66.6 ps into macro pins there, and every other unit has at least
+167.7 ps into flops (`kn_pbuf`).
The timing run took about 5 minutes. The synthesis guide gives the failing paths, the paths
from an input to an output port of each unit, and the gates of `kn_dsp`, `kn_flk` and `kn_fsc`
by module (`make synth-stat-<unit>`).

## Known issues

Failing test cases (each is also a line of `dv/known_failures.txt`):

- `test-fs insert_rate`: every DRAM write holds a write-buffer entry until its response
  (about 175 cycles), and an insert needs 2.00 writes, so the 64-entry write buffer holds
  inserts below line rate. The buffer size is the architecture's.
- `test-sys-targets target_c_mixed` and `target_a_bursts` (86.1 Mpps, 4,975
  frames dropped): bursts of SYNs arrive faster than `kn_flk` inserts, so the SYNs and the
  hits behind them wait.

Timing and layout:

- The block does not meet 575 MHz, because `kn_fsc` fails inside the unit, alone and in the
  whole block (`synth-sta-fsc`, `synth-sta`). Its paths run from the execute stage's context
  and the tag stage's command registers through the execute stage's stall and the deferred
  install write's claim of the arrays (`pend_go`, whose net selects the write data of all 576
  data bits) into the line state's poison bits, and through the scrub and rewrite port claims
  into the data array's address. Deciding that claim from registered state is the next step.
- Timed alone with the split port budgets, ten units fail at their outputs (`synth-sta-<unit>`,
  with the figures under Synthesis): `kn_tx`, `kn_dsp`, `kn_fmo`, `kn_rx`, `kn_mtr`, `kn_flk`,
  `kn_pbuf`, `kn_fsc`, `kn_csr` and `kn_hif`. Each has a path from an input port to an output
  port (a ready or valid that depends on the other side's valid), which gets no share of the
  period under the split and fails by its own delay. `kn_dsp` also misses from its
  `cl_dsp_failed` input to a RAM's chip enable, and the worst output paths of `kn_fsc` and
  `kn_flk` run from flops to their ready outputs. Every one of these paths passes in the whole
  block, where it is timed from flop to flop. Registering these outputs, or budgets per port
  for the paths through a unit, would close them.
- In the whole block (`synth-sta`), `u_tx` has +351.0 ps and `u_hif` +668.6 ps into flops,
  0.5 ps and 0.4 ps less than with the netlists of `kn_dsp` and `kn_flk` before their
  registered RAM enables, partner mark and kept ready select. Both paths pass a gate of
  `kn_hif` that ANDs a ready with `rst_n`. The reset net is not buffered before placement,
  so its slew grows with every reset flop that the two units add, and the timer carries that
  slew through the gate. The paths themselves are unchanged.
- The slack of `kn_dsp` and `kn_flk` timed alone moves by tens of picoseconds with any edit
  inside the unit, because ABC maps each kept part of the flattened unit anew. Over runs of
  `synth-flk` on equivalent versions of `kn_flk` that are not in the tree, the slack into flops
  ranged from −32.5 ps to +80.3 ps.
- `make pnr` has no passing layout. `kn_csr` routed every net with no DRC violation and met
  hold at both corners, but missed setup by 154.7 ps at WC and 77.3 ps at BC on three paths
  from `rst_n` to its AXI4-Lite ready outputs, which it holds low in reset. The layout of
  `kn_ord` with a macro halo of 2 µm fails in global routing with congestion near the die's
  left edge (total overflow 595, `pnr-ord`, the better of two attempts). The layout settings
  keep the platform's halo of 10 µm and a lower core utilization for the units with macros,
  and no unit with macros has been laid out with them. `kn_err`, `kn_hif`, `kn_age`, `kn_mtr`,
  `kn_pbuf` and the reduced `kn_rx` have not been laid out. `kn_tx`, `kn_fmo`, `kn_eng`, `kn_cluster`, `kn_fex`,
  `kn_dsp`, `kn_flk` and `kn_fsc` exceed 40,000 cells and have no layout config.
- The top-level netlist test (`gate-sys`) replaces only six units by their netlists. A build
  that also replaced `kn_rx`, `kn_pbuf` and `kn_mtr` ran out of memory in Verilator, and no case
  has run with the netlists of `kn_fmo`, `kn_fex`, `kn_cluster`, `kn_dsp`, `kn_fsc` or `kn_flk`.
  The bound checkers of the six replaced units and the occupancy probe are left out of that
  build. `gate-xreset` covers six small units, holds inputs at 0 and checks only the control
  outputs named in the synthesis guide. Verilator takes two flop types from `dv/gate/cells`,
  because it evaluates the platform's table-based flop models in the same step as their loads.

Coverage, formal and CI:

- Verilator's coverage points count `always` blocks, the arms of their decisions and the
  conditional operators of continuous assignments. Plain continuous assignments, which hold
  much of the RTL's logic, are not measured, so the coverage figures overstate how much of the
  data path the tests exercise. The files of continuous assignments only have no point and
  are listed in `dv/coverage/exclusions.tsv`.
- 17 of the 265 test plan rows have no cover point, each listed with its reason in
  `dv/coverage/known_gaps.tsv`: 8 test the reference models alone, 8 are target cases outside
  `make test`, and `rec_scrub_fresh` happens only inside `kn_age` and needs a cover property in
  its bound checker. A testbench cover point counts its event only while its own case runs.
- Three of the 488 testbench cover points are never hit, because their cases never reach the
  situation that their rows name, and all three are listed in `dv/coverage/known_gaps.tsv`:
  `test-fs` `random_many_flows` never has more than 266 sequence numbers in flight, although
  its row names 512 packets in flight, `test-sys` `rec_evict_in_flight` never sends a packet of
  its flow while that flow's entry-line write is open at the DRAM port, so that case does not
  show the eviction-in-flight corner case, and `test-sys` `dram_refused_entry_lines_held` never
  has an output with status `POISONED` (`output_status_poisoned`). Under the interface
  specification's table of DRAM write errors, a refused insert line and a later write of that
  line queued before the insert's write succeeds never poison the flow, so `HIT` is the only
  outcome of that case.
- `kn_hif` has 90.0% of its line points and 91.7% of its branch points covered, at the
  limit of the coverage target. Its uncovered points
  are listed in `build/coverage/uncovered.txt` after a coverage run.
- `.ci/run` on a fresh clone of the current design (8 cores, HOME unset, beside a target run)
  passed in 14 minutes: lint 51 passed, test 27 passed (one run with coverage counters), elab
  31 passed, coverage passed, formal 3 passed and 34 mutant rows with 32 killed and 2 waived.
  Its time on 2 cores has not been measured, so it is not shown that CI fits the 120 minutes
  of a CI run on 2 cores.
- The lock table proof covers `kn_dsp_lock` alone at 2 entries, 4 contexts and 2-bit hashes.
  The context pool, which has no size parameters, is not proved, and the proof reads internal
  signal names of `kn_dsp_lock`.

Flow state and data integrity:

- At most four inserts at retire (partner inserts included) wait for their decisions at a
  time, one for each insert line that the cache holds, so a burst of more than four pairs of
  flows that are not on chip holds the dispatcher's retire queue head until a decision
  returns. A fifth insert retire is written through without being installed.
- Inserts into one bucket are decided by `kn_flk` in the order their bucket reads return,
  which can differ from retire order (see "Limitations" in the flow-state guide).
- An `insert` retire that finds a poisoned entry of its key writes nothing, so that retire's
  aging class and stamp are not stored.
- A DRAM write that keeps failing is retried without end and holds its write-buffer entry, so
  the block does not drain until DRAM accepts it. Every insert into a bucket whose delete
  keeps failing reads the bucket again until the delete succeeds.
- A lookup whose bucket read returned before a failed line's poison flag was queued, and whose
  entry read then waits until that line has left the write buffer (one write round trip),
  would read the older line as found. No case forces this order.
- The poison marks of `kn_flk` are 1,024 bits indexed by the low entry index bits, so a mark
  shared by two entries can cause a flag write that changes nothing.
- With a DRAM slave that takes few reads at once, `kn_flk` takes a new miss only while its
  four-entry queue of new bucket reads has room, not up to its limit of lookups in flight, so a
  burst holds the parser back with under a third of the contexts in use and receive drops
  frames as `NO_CELL`. At line rate, 200 ACKs of distinct flows lost 223 of 400 frames with a
  one-read slave and 124 with a four-read slave. The heavy DRAM slave cases therefore offer
  their traffic below the slave's read rate.
- A line write that takes over the claim of an unanswered insert line keeps it, so it is
  written again after a failure even when the insert line's own write then succeeds.
- When a DRAM read error and a DRAM write error are reported in the same cycle, `kn_flk` logs
  only the read error.
- Fills that arrive while misses hold the cache's execute stage can fill the fetch queue,
  because installs are issued only in free cycles, and later fills are then answered without
  being installed. With every packet a SYN of a new flow, 6,893 of 12,000 fills are answered
  so (`test-fs`, `cache_rate_new_100`); their retires write the lines through or install them.
- Each logged cache error holds the cache's issue for a few cycles while its event queue
  drains, and while four or more sets with lost tag words of dirty lines wait for their poison
  writes, no command or scrub read is taken.
- Every stamp or class write marks a cache line dirty, which writes back more than the rule
  of "Stamps and aging" needs. Building the rule needs a read of the stamp and class rows
  before they are written.
- `kn_dsp` handles one age check at a time (about 370 cycles for a flow that is only in DRAM),
  which sets the walk's pace in the top level. An age check reads the difference of its
  current stamp and the flow's stamp as a signed number, so a flow idle for 2^31 stamps or
  more is never expired.
- Scrub is off at reset. The cache's tag rows and the meters hold power-up content until
  table initialization, so software enables scrub after it.
- A context's last journal write cannot land after the journal row's clear only because
  retire, context release and a parse lie between them. No assertion checks this.
  `METER_OPS` counts refused calls as well as charged and journaled ones.

Firmware:

- The firewall's meter index is the source port, so connections whose ports agree in their
  low 14 bits share a meter and their colors depend on arrival order. A poisoned reply entry
  is relearned only by a new SYN from inside.
- Each entry of a translated connection sees one side only, so the firewall cannot tell when
  both sides have closed. A FIN moves its entry to the closing class and both entries are
  removed by aging, so a closed translated connection holds two slots for `AGE_TIMEOUT` of
  class 3, and a stray packet in that time is forwarded. In a half-close the closing side
  refreshes its entry only when it acknowledges data, so a pause of the other side longer
  than that timeout ages the entry out and later ACKs are dropped.
- An untranslated connection that closes the ordinary way keeps its entry in the closing
  class until aging deletes it, because without the acknowledgment number the firewall cannot
  tell whether the other side will send a last ACK too. Crossed FINs are covered by
  `nat_simultaneous_close_plain`.

Testbench and other weaknesses:

- `insert_rate_stated` holds inserts to one per 5.99 cycles on one flow set only. Over the
  twelve flow sets 1,000,000 to 12,000,000 (`--flow-base`) the rate is 5.78 to 6.05 cycles,
  mean 5.89, and two sets are slower than 5.99. Between stalls the block takes 32 inserts per
  about 181 cycles (5.66), the limit of 64 write-buffer entries at two 173-cycle writes per
  insert. Two stalls spread the figure. A write of `kn_fsc` waits until the write buffer has
  more than 8 free entries, with misses behind it, and under these inserts it is refused for
  500 to 700 cycles at a time. A bucket read that the DRAM model's random return order leaves
  waiting for 3,093 to 3,540 cycles fills all 512 sequence numbers and holds back due packets
  for 485 to 1,486 cycles per run. The bench's window of sequence numbers is the
  specification's, and the DRAM model's return order is one the interface specification
  allows, so the real block would see the same. The 181-cycle steps and the refusals of the
  write come from a probe of the bench that is not in the project, and the other figures from
  `test-fs` (`insert_rate_stated --flow-base=N`). No case bounds the wait of a `kn_fsc` write.
- A poison write that waits at the write channel holds every miss behind it, as the flow-state
  guide specifies. In a trial of `writes_held_responses` with reads answered after 2,000
  cycles, one waited 27,792 cycles for a lookup below the limit, with misses held all that
  time. The committed case leaves poison writes out of that run, and no case bounds the wait.
- `nat_full_bucket` accepts log entries of code 6, which the interface specification says is
  never logged.
- The bound checker's `a_wb_stage_write` on the write buffer's staged line and zero pushes has
  not run in a case that initializes the table, so its zero-line half is untried.
- The parser model compares only the descriptor words of packets with code 6 or 21, and it
  ends the parse at code 6, where the parser goes on as "Microcode" in the parser guide says.
- A `MAX_FRAME` write that takes effect between the beat that passes the old limit and the
  next beat lets a frame be stored whole and taken when its length fits the new limit. The
  cases keep their writes away from a frame's last beat, so a write within about two cycles
  of it is not tested.
- Log entries of the packet buffer, of scrub and of evictions name no packet (log word 1
  reads zero). `FREE_ORDER_SLOTS` counts the reorder slots without a record, so a sequence
  number that receive gave out and whose packet never retired does not lower it.
- Order across the MAC and inject streams within one flow is not checked at the top level,
  the system test accepts any set of dropped punts that the counters and the log agree with,
  and table initialization is checked on five sampled meters.
- `int_journal_reuse` cannot show at the ports that the reissued packet took the earlier
  packet's context; `test-mtr`'s `journal_context_reuse` checks that rule at the unit.
  `int_write_errors_100` sends its hits through a firmware path without a meter call, because
  the counting path of its test program (72 instructions) cannot keep up with line rate.
- `kn_flk.v` and `kn_fsc.v` have about 1,080 lines each (about 360 of logic) because of their
  port lists. The read-slot addresses of `kn_flk` (128 x 34 bits) stay in flops, because every
  write-buffer push is compared with every outstanding read's line. The lock table's hash
  column (256 x 41 bits) is in flops by design, and the synthesis configs raise the flow's
  memory limit for them.
- The partner runs of the protocol models leave out age checks and errors, and the
  poisoned-flow run leaves out age checks (with them it runs far past five minutes), so
  no model checks aging classes or age checks together with partner commands. The models keep
  the marker of a poisoned line intact, so a marker that the error itself changed is not
  checked.
- Two mutants are waived, each with its reason in `dv/mutants/waivers.tsv`: M007 and M024
  change reset values that are never observed. The equivalence check of M007 did not finish,
  and that of M024 (`dv/mutants/prove_equivalent.py`, which follows `dv/mutants/moved.tsv`
  to `kn_dsp_handoff.v`) reports a difference only on a data output in the reset cycle, while
  its valid is low in both copies, so neither proof settles its mutant.
- The lock handoff cases of `make test-sys` (`lock_*`) fill the lock table with distinct flows.
  Two keys that share the lock hash also share a cache line and end in `ALIAS`, which the
  reference model leaves undecided, so lock sharing between keys is not pressed. The system
  reference model follows only one SYN auto-insert overtaking a run of inserts at retire in a
  bucket, so these cases keep to one late SYN per bucket.
- `dv/fs/kn_fs_cases_partner.cpp` keeps its own copies of the setup helpers that the other
  flow-state case files take from the bench header, and the close cases of
  `dv/sys/kn_sys_nat.cpp` (`nat_half_close`, `nat_simultaneous_close`, `nat_fin_outside_first`,
  `nat_simultaneous_close_plain`) repeat their opening and per-session checks instead of
  sharing them.
- The flow-state reference decides an `insert` retire before any `pair` still pending in the
  same bucket, and no case lets the two meet on a bucket with one free slot. It recognizes a
  `pair` that fails on `ALIAS` or `LOOKUP_ERROR` by the dispatcher's `PAIR_FAILED` log entry,
  so a log entry that arrived after the partner key's next dispatch would be reported as an
  error, and it accepts `SKIPPED` for any age check of a partner key while a command on it is
  pending.
- The flow-state case `insert_retire_order` relies on DRAM jitter to return the later
  insert's bucket read first and does not count the rounds in which it did, so a round can
  pass without testing the same-bucket hold. Three directed cases of the poisoned-flow model
  run (a `pair` onto a poisoned original-direction entry, a `relearn` with a `pair` onto a
  poisoned reply entry, poison kept through an eviction and read from the write buffer) have
  no flow-state case of their own. The flow-state cases of an insert over an existing key
  store the key in DRAM directly, because no path through `kn_dsp` alone was found that
  reaches it.
- The system reference model takes the other slot order of an auto-insert and a retire-time
  insert or `pair` in one bucket only for packets less than 1,024 sequence numbers apart, and
  a model that aging has changed is not replayed, so the aging cases take no slot choice.
- The performance probe of the system test and the lock proof read internal signal names of
  `kn_dsp`, `kn_fsc` and `kn_flk`, so a rename there breaks their builds.
- The Verilator model of the cache's line state evaluates all 512 sets every cycle.

Features not built: none of the requirements' features is missing, but release 1.0 is not
declared, because the block does not meet its clock and `make pnr` has no passing layout.
