# Kununurra-DCLS

Kununurra-DCLS is a dual-core lockstep and rollback subsystem for a pair of
RV64GC cores that each retire up to two instructions per cycle. It runs the
cores either independently (split mode) or in delayed lockstep with 1 to 4
cycles of skew, checks each epoch with a CRC-64 retirement signature, compares
every outbound request field by field, and holds stores in a 64-entry gated
store buffer until their epoch verifies. In rollback mode it keeps a shadow
of the architectural state with an undo bank per checkpoint, and a mismatch
restores both cores to the last verified boundary instead of raising the fault
pair. It is written in synthesizable SystemVerilog for one clock (target
575 MHz on ASAP7) and attaches to the SoC through AXI4 masters, an APB4
register slave, interrupt lines and a two-rail fault pair.

## Block Diagram

```
            core 0                                  core 1
   retire  data  fetch  restore            retire  data  fetch  restore
      |      |     |       ^                  |      |     |       ^
 +----v------v-----v-------|------------------v------v-----v-------|-----+
 |  ingress: capture, routing, record format, skew lines (lead -> trail) |
 |     |            |             |                     |                |
 |  policy --> signature (CRC-64 x2)   compare (lead vs trail requests)  |
 |     |            |                         |                          |
 |  shadow --> checkpoint (8 slots, undo banks) <-- verified epochs      |
 |                  |                                                    |
 |  store buffer (64, SEC-DED, gated drain)   io (drain points, replay)  |
 |                  |                          |                         |
 |  rollback sequencer (start, entry, exit, escalation)                  |
 |                  |                          |                         |
 |  bus: AXI4 set 0 (fetch, data) and set 1 (split only)                 |
 |  control: APB4 registers, counters, clock enables, fault pair         |
 +------|-------------------|-----------------|-------------------|------+
     AXI set 0           AXI set 1          APB4           fault_o[1:0]
```

## Features

The table gives each feature and its state in this repository.

| Feature | State |
|---|---|
| Split mode: two independent cores, each on its own AXI set | Built, tested at the top level |
| APB4 registers, first-error log, event and stall counters, fault pair | Built, tested |
| AXI4 masters with 16 outstanding per direction (a top-level parameter, with the store-buffer depth and the shadow CSR count), atomic engine, error mapping, lockstep refusal of device-range fetches | Built, tested |
| Lockstep with detection only: skew lines, request compare with self-test, CRC-64 signatures, policy, shadow, checkpoint slots, gated store buffer with ECC and forwarding, drain points, mode entry and exit, escalation | Built, tested at the top level at skews 1 to 4 |
| Lockstep with rollback: halt, quiesce, squash of unverified stores, parallel restore from the undo banks with SEC-DED, counter mirrors for minstret and mcycle, resume with the skew, forced post-rollback boundary, retry counting and escalation, device replay, interrupt hold, the bank of every free slot kept in retention, no AXI read issued after detection, switch between the lockstep modes at a boundary | Built, tested at the top level at skews 1 to 4 |
| Scan test mode input that holds the checking clock gate open | Built, tested at the top level with the input high from reset (scan shift not simulated) |

The interface is specified in `doc/interface.rst`, the design in
`doc/architecture.rst` and `doc/units.rst`, the protocol models in
`doc/model_checking.rst`, and the open items in `doc/known_issues.rst`.

## Repository

| Folder | Content |
|---|---|
| `rtl/` | The RTL, one module per file, and the file lists (`rtl/kun_dcls.f` for the whole design) |
| `dv/` | cocotb testbench: core models, AXI and APB models, reference model, unit and top-level tests, test programs (`dv/tests/cases/`), Murphi models (`dv/model/`), mutants (`dv/mutants/`) |
| `doc/` | Specification and design documents (reStructuredText) |
| `syn/` | Elaboration script, and the OpenROAD flow configuration, constraints and timing script for ASAP7 |
| `sw/include/` | `kun_dcls_regs.h`, the register header for software |

## Running

The test command is `make ci`. It runs `lint`, `elab`, `mutants` and
`top-build` side by side, then `formal-ci`, `test-unit` and
`test-top-landing` (together `make test`) side by side, then the coverage merge of those tests,
and prints each target's output when that target ends. Each stage keeps
going past a failed target, and the tests of the second stage run at a lower
priority than the formal runs. `.ci/run` installs what the run needs (the
RISC-V cross compiler and ccache from Debian and the Python packages of `dv/requirements.txt`) and then
calls it with `JOBS` set to the number of cores. Every Verilator build
compiles through ccache when it is installed, with the cache in
`build/ccache`, so only the first builds of a run compile the Verilator
runtime library.

`make test` is the per-landing set: every unit test and every top-level test
not marked `full`, the last two of which merge the cover points of the
session's runs. The tests marked `full` are the long sweeps and the lock
program in split mode, and they run in `make test-top` and in the sweep
targets below. A per-landing run lists them at its end and in
`build/top/full_only.txt`, and section 2.12 of the verification plan gives
each one with its reason. `JOBS` (4 by default) sets
the simulations, unit test workers and mutants run at once. Every top-level
run writes its simulated cycles, wall time and CPU time to `timing.json` in its
run folder, and each session writes them, with the time of the top-level
build, to `build/top/timing.txt`. Every unit and top-level model is built
with Verilator line coverage, and every run writes its coverage file into its
own folder for `make coverage`.

The table lists the make targets.

| Target | What it does |
|---|---|
| `make ci` | The per-landing run: lint, elaboration, mutants, formal, `make test` and the coverage merge |
| `make lint` | Verilator `-Wall` and slang on the simulation build, on the macro build (`KUN_SRAM_MACRO`) and on the reduced sizes of `REDUCED`, waivers in `rtl/lint_waivers.vlt` |
| `make elab` | Yosys (slang front end) elaborates the whole design at the default and at the reduced sizes and checks for latches other than the clock gate, loops, undriven and multiply driven nets |
| `make test` | `make test-unit` and `make test-top-landing`, cocotb on Verilator with assertions and line coverage on and fixed seeds |
| `make coverage` | `make test`, then merges the coverage files of its runs with `verilator_coverage`, prints the line and branch figures of each `rtl/` folder, and fails below 90% of the lines or of the branches of the whole RTL; exclusions, each with its reason, in `dv/coverage/exclusions.txt`, unreached lines and branches in `build/coverage/unreached.txt` |
| `make test-unit` | Every unit test (`dv/unit`) |
| `make test-top-landing` | The top-level tests (`dv/top`) not marked `full`: 247 tests in 263 runs, with the cover-point merge of those runs |
| `make top-build` | The top-level Verilator models alone (default and reduced sizes), built beside the mutants in `make ci` |
| `make mutants` | The mutants of the units enabled in `dv/mutants/ci_units.txt`, each applied to a copy and run against its test |
| `make test-top` | Every top-level test, 304 tests in 315 runs, with the cover-point merge of every mode, outside CI |
| `make test-targets` | Every team program at skews 1 and 4 in error-free mode 2, each again on core 0 alone in split mode with the same seed, and the split-mode gating runs (32, 32 and 10 runs), outside CI; `make test` runs 13 of the programs at both skews, the split-mode runs of store_loop and 7 of the gating runs |
| `make test-random` | Every fixed seed of the random programs (19 runs), and `RANDOM_SEEDS=n` more lockstep seeds and split pairs, outside CI; `make test` runs 8 of the fixed seeds |
| `make test-lockstep` | Every program at every skew in mode 1 (56 runs) with the other detection-only tests, outside CI; `make test` runs eight programs, one skew each |
| `make test-rollback` | Every directed mode 2 mismatch at every skew (80 top-level runs), outside CI; `make test` runs 33 of them |
| `make inject` | The full single-transient injection campaign in mode 2 (64 runs from a fixed seed list), outside CI; `make test` runs a fixed subset |
| `make model` | The Murphi models with rumur from Debian on two threads (outside CI, about fifteen minutes) |
| `make formal` | SymbiYosys, `JOBS` runs at once: checkpoint stack, restore and forced boundary at four slots (abc pdr) and restore target against a reference (k-induction), store gate of a four-entry store buffer against a reference (k-induction), split carries of the counter mirrors and the signature retirement count (k-induction), all unbounded, with cover runs; a counterexample, an undecided proof, an error or a time-out of 3,000 s fails it |
| `make formal-ci` | The runs of `make formal` without the checkpoint cover run, which needs 58 steps; part of `make ci` |
| `make synth` | OpenROAD flow synthesis of the whole design (or of `UNIT=<module>`, at reduced sizes with `SIZES="NAME=VALUE ..."`) on ASAP7 and timing at the slow corner before placement, outside CI (about 40 minutes) |
| `make pnr` | OpenROAD flow from synthesis to routed layout of `UNIT=<module>`, timed at the slow and fast corners, outside CI |
| `make pnr-report` | One line per finished layout of `UNITS` in `PNR_BUILD` (the `make pnr` work folder by default): cells, area, worst setup and hold slack with their corners, router DRC count, unrouted nets, reset recovery and removal; a missing report or figure fails it |
| `make gate-sim` | The netlist of `make synth` (built with the same `SIZES`) runs a mode 2 store-data mismatch with rollback against Spike in Icarus, outside CI |
| `make gate-reset` | The same netlist starts from X in Icarus and must leave reset with every control output known, outside CI |

Spike comes from the PyPI package `spike`, which ships the simulator binary.
Test programs are compiled with Debian's `gcc-riscv64-unknown-elf`.

## Measured Results

The figures below come from the runs named with them. Every other target of
the requirements is unmeasured and listed in `doc/known_issues.rst`. The
testbench memory answers after 40 cycles in every run below.

| Figure | Target | Measured | Run |
|---|---|---|---|
| Recovery time, detection to the first fetch at the restored PC, less AXI waits | 200 cycles | worst 71, mean 64.4 cycles over 37 rollbacks in 33 runs at skews 1 to 4 (`make test-top` on the final RTL, the same runs as `make test`); worst 71, mean 63.2 over 92 rollbacks in the full sweep on earlier RTL | `make test` (`test_rollback.py`), `make test-rollback` |
| Single transient injections recovered | 99%, every miss printed | 100.0% of 1,060 fired injections (547 recovered, 513 masked, 0 escalated, 0 silent corruption), 28 of the 1,088 drawn found no site and are counted neither way, longest recovery 73 cycles, on earlier RTL (before the read stop at detection and the sequencer fixes; the five runs then marked for a read after the halt were repeated and pass); the subset of 48 gives 100.0% on the final RTL (19 recovered, 29 masked, longest recovery 72 cycles) | `make inject` |
| Subsystem-caused stall in error-free mode 2 | 3% | unmet: worst 12.22% (store_loop at skew 4, full store buffer), 0.79% over all 32 runs of 16 programs at skews 1 and 4. store_loop cannot reach 3% with this testbench memory, because each store is one W beat and WREADY is high in 70% of cycles, which leaves at least about 7% | `make test-targets` |
| Undo banks out of the active state in error-free mode 2 | 70% of bank-cycles | at least 85.0% in every run (lowest: csr at skew 1) | `make test-targets` |
| Checking clock gated in split mode | 99% of cycles | 100.00% of cycles after reset in every split program run (CNT_GATED against CNT_CYCLES) | `make test-targets` (`SplitPrograms`) |
| Unit tests | | 112 pass | `make test-unit` |
| Top-level tests | | 269 pass and 3 expected failures (the store_loop stall target at two skews, the interrupt-boundary stimulus gap) on the final RTL, every cover point hit except those listed as not reached | `make test-top` |
| Per-landing CI time | ten minutes (aim), half an hour for the full set (aim) | not measured on a free machine since the formal runs and coverage joined `make ci`; the run on the shared development machine is given in the known issues, section 3 | `make ci` |
| Line and branch coverage of `rtl/` | 90% of lines, 90% of branches | 99.9% of lines (3,612 of 3,617), 99.7% of branches (1,265 of 1,269), 5 exclusions taking out 47 lines and 29 branches; the figures of the 299 runs of one `make ci JOBS=3`, with the control unit tests run again after a test was added | `make coverage` |
| Formal proofs | every proof unbounded and every cover reached | failed: checkpoint `prove` and `ghost`, store buffer `cover` and split carries pass; checkpoint `cover` and store buffer `gate` reached their 1,800 s time-out at a load average of 24 to 30 on the shared machine; run again at a load of 8 to 17, `gate` passed in 381 s and `cover` timed out at step 56 of 58 | `make formal JOBS=3` |
| Mutants | 30 rows, every one caught, proved equivalent or waived (at most two) | 31 rows: 27 caught by their tests, 3 proved equivalent by Yosys `equiv_simple` and `equiv_induct` (eqy not needed), 1 waived with its reason (rows 14 and 33 left the table when their lines changed, and row 38 was drawn) | `make mutants` |
| Synthesized size, whole design | | 443,452 cells, 67,571 um^2, 32 RAM macros (16 `fakeram7_128x64`, 16 `fakeram_512x8`) | `make synth` |
| Setup slack at 575 MHz, slow corner, before placement | no negative slack | met: worst +214.0 ps (instret counter mirror), total negative slack 0 ps; the whole design has not been laid out (doc/physical.rst, sections 3 and 4) | `make synth` |
| Layout of `kun_control` at 575 MHz | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | all nets routed, 0 DRC violations, worst setup slack +407.5 ps (slow), worst hold slack +21.3 ps (fast), 17,992 cells, on older RTL | `make pnr UNIT=kun_control` |
| Layout of `kun_ingress` at 575 MHz | same | all nets routed, 0 DRC violations, worst setup slack +132.5 ps (slow), worst hold slack +30.0 ps (fast), 32,439 cells, on older RTL | `make pnr UNIT=kun_ingress CORE_UTILIZATION=15` |
| Layout of `kun_policy` at 575 MHz | same | unmet: stopped in clock-tree synthesis with worst hold slack -114.3 ps after hold repair reached the flow's buffer limit, on older RTL | `make pnr UNIT=kun_policy CORE_UTILIZATION=30` |

The whole
design is past the 40,000 cells of one layout, so `make pnr` is run unit by
unit from one configuration and constraint file. The layouts above were made
before the rollback sequence was built and have not been repeated, and the
units past 40,000 cells and the whole design have not been laid out.
