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
| Register file, error manager, host path | `kn_csr`, `kn_err`, `kn_hif` | `test-csr-smoke`, `test-hif-smoke`, `test-regs-header` |
| Common modules | `kn_ram_sp`, `kn_ram_1r1w`, `kn_secded_*`, `kn_fifo`, `kn_arb_rr`, `kn_rst_sync` | `test-secded`, `test-ram-flop`, `test-ram-macro`, `test-fifo-arb` |
| Top level | `kn_top` | `test-sys`, `test-sys-targets` (outside `make test`), `test-sysmodel` |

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
| `make test-sys-targets` | Targets (a), (b) and (c) on the top level (outside CI) |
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
| Target (c), hits released behind misses, 80% load | 1,615 cycles maximum, 1,186 mean | at most 700 | `test-sys-targets` |
| Target (c) on all-hit traffic, target (a), target (d) | not measured | see Known issues | |
| Parser rate, Ethernet, IPv4, TCP at 64 bytes | 3.00 cycles per packet | one per 3 cycles | `test-fe` |
| Flow lookup alone with every lookup missing | one lookup per 4.91 cycles (117 Mpps) | 75 Mpps | `test-fs` |
| Meter rate and latency | one operation per 2.000 cycles, 11 cycles | one per 2 cycles, under 16 | `test-mtr` |
| Back end at 64-byte frames | 1.50 cycles per frame | 3.86 (line rate) | `test-be` |
| Firmware instructions per packet (forwarding, srTCM, firewall) | 20.1, 42.1, 41.7 | about 48 | `test-eng` |
| `kn_rx` worst setup slack, slow corner, after synthesis | +14.8 ps | 0 or more at 1,739 ps | `synth-rx` |
| `kn_eng` worst path, slow corner, after synthesis | 1,415 ps | 1,739 ps | `synth-eng` |
| `kn_fex` worst path, slow corner, after synthesis | 1,272 ps | 1,739 ps | `synth-fex` |
| `kn_ord` after synthesis: cells, worst setup slack into flops | 11,060 cells (1,971 flops, 6 fakeram7_256x256), +859.8 ps | 0 or more at 1,739 ps | `synth-ord` |
| `kn_fmo` after synthesis: cells, worst setup slack into flops | 91,571 cells (18,553 flops, no macro), +662.4 ps | 0 or more at 1,739 ps | `synth-fmo` |
| Protocol models | 21 passed, 0 failed | every fix holds, every variant fails | `model` |
| Planted test bugs (30 rows, 16 in control logic) | 28 killed, 2 waived | at most two waived | `mutants` |

The synthesis figures are before placement, with ideal clocks and no wire load. The `kn_fex`
figure was taken before the last changes to its checksum checks.

## Known issues

Failing test cases (each is also a line of `dv/known_failures.txt`):

- `test-fs counters`: an `insert` retire of a flow that is not on chip is written through and
  not installed, so the next lookup counts a miss instead of a hit.
- `test-sys-targets target_c_mixed`: hit latency reaches 1,615 cycles at 80% load, above the
  specification's 700.
- `test-sys-targets target_c_hits`: with the warm-up offered at 40% load, outputs from packet
  246 on differ in the IPv4 checksum and 248 are missing. It is not yet known whether receive
  drops or an edit or state fault cause it.
- `test-sys-targets target_a`: receive drops frames at full load, so 146,627 outputs are
  missing and the rate cannot be measured. The traffic sends its SYNs throughout, and the
  cache stalls on inserts (below).

Weaknesses and missed targets:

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
- Targets (a), (c) and (d) are not met or not measured. Target (d) needs error injection in
  the system test, which is not written.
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
- `kn_hif` is tested only by its own smoke test and the system test.
- `kn_top` merges the ECC counter events of three units through a backlog of 15 per counter,
  which no test exercises. `kn_tx` reports no error events to `kn_err`, and no unit gives
  `kn_err` a sequence number.
- `kn_eng.v`, `kn_dsp.v`, `kn_fsc.v` and `kn_flk.v` are longer than about 600 lines of logic
  and are not split yet.
- The message model of the protocol runs in about 2.5 minutes only with rumur's state packing
  off, and a loaded machine may push it towards the 5-minute limit.

Features not built:

- Aging and scrub (`kn_age`): age checks are not issued, and only the packet buffer and the
  cache are scrubbed or rewritten after a corrected error.
- Redirect entries for translated flows: the firewall cannot match a reply to a
  source-translated connection (see "Translated flows" in the interface specification).
- The meter journal: a packet reissued after an engine failure charges its meters again.
- An uncorrectable tag error of a dirty cache line drops the line instead of poisoning the
  flow in DRAM, and a DRAM write error does not write the slot's poison bit.
- `make pnr`, `make synth` of the whole design, coverage, the formal targets in CI, and the
  commit-trace check in the system test.
