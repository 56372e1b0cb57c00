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
| Lockstep with rollback: halt, quiesce, squash of unverified stores, parallel restore from the undo banks with SEC-DED, counter mirrors for minstret and mcycle, resume with the skew, forced post-rollback boundary, retry counting and escalation, device replay, interrupt hold, the bank of every free slot kept in retention, each bank's supply level on `undo_pwr_o` for the SoC's power switches, no AXI read issued after detection, switch between the lockstep modes at a boundary | Built, tested at the top level at skews 1 to 4 |
| Scan test mode input that holds the checking clock gate open | Built, tested at the top level with the input high from reset (scan shift not simulated) |

The documents are in `doc/`: the Interface specification, the Architecture
and Units documents for the design, Model Checking for the protocol models,
Physical Design, the Verification Plan, the Design Review, and Known Issues
for the open items.

## Repository

| Folder | Content |
|---|---|
| `rtl/` | The RTL, one module per file, and the file lists (`rtl/kun_dcls.f` for the whole design) |
| `dv/` | cocotb testbench: core models, AXI and APB models, reference model, unit and top-level tests, test programs (`dv/tests/cases/`), Murphi models (`dv/model/`), mutants (`dv/mutants/`) |
| `doc/` | Specification and design documents (reStructuredText) |
| `syn/` | Elaboration script, and the OpenROAD flow configuration, constraints and timing script for ASAP7 |
| `sw/include/` | `kun_dcls_regs.h`, the register header for software |

## Running

The test command is `make ci`. It starts `formal-ci`, `lint`, `elab`,
`mutants`, `test-unit` and `test-top-landing` (together `make test`) at once
as one make graph, then runs the coverage merge of those tests, and prints
each target's output when that target ends. The top-level tests build the
default and reduced models side by side and start each run as soon as its
model is ready, so no test waits for the mutants or for lint. Make keeps
going past a failed target. The formal runs, the mutants, lint, elaboration
and the top-level builds run at normal priority, because the sby runs and
the mutants have wall-clock time-outs, and the unit tests and top-level
simulation runs run at nice 10 and fill the cores that are left. Each pool
starts its longest work first: the store-gate proof among the formal runs,
the costliest rows among the mutants, the costliest runs among the
top-level tests (the `cost` of each job) and the store-buffer, bus and
checkpoint tests among the unit tests. `.ci/run` calls `make ci` with
`JOBS` set to the number of cores and `CI_INSTALL=ci-install`, which adds
`.ci/install` to the graph: it installs what the run needs (the RISC-V cross
compiler and ccache from Debian and the Python packages of
`dv/requirements.txt`) and checks every tool, beside the formal runs, lint
and elaboration, which need none of them, and the mutants and tests start
when it ends. Every Verilator build compiles through ccache when it is
installed, with the cache in `build/ccache`, so only the first builds of a
run compile the Verilator runtime library.

`make test` is the per-landing set: every unit test and every top-level test
not marked `full`, the last two of which merge the cover points of the
runs of the same pytest run. The tests marked `full` are the long sweeps and the lock
program in split mode, and they run in `make test-top` and in the sweep
targets below. A per-landing run lists them at its end and in
`build/top/full_only.txt`, and section 2.12 of the verification plan gives
each one with its reason. `JOBS` (4 by default) sets
the simulations, unit test workers and mutants run at once. Every top-level
run writes its simulated cycles, wall time and CPU time to `timing.json` in its
run folder, and each pytest run writes them, with the time of the top-level
build, to `build/top/timing.txt`. Every unit and top-level model is built
with Verilator line coverage, and every run writes its coverage file into its
own folder for `make coverage`.

The table lists the make targets.

| Target | What it does |
|---|---|
| `make ci` | The per-landing run: lint, elaboration, mutants, formal, `make test` and the coverage merge |
| `make lint` | Verilator `-Wall` and slang on the simulation build, on the macro build (`KUN_SRAM_MACRO`) and on the reduced sizes of `REDUCED`, waivers in `rtl/lint_waivers.vlt` |
| `make elab` | Yosys (slang front end) elaborates the whole design at the default and at the reduced sizes and the macro build (`KUN_SRAM_MACRO`), and checks for latches other than the clock gate, loops, undriven and multiply driven nets |
| `make test` | `make test-unit` and `make test-top-landing`, cocotb on Verilator with assertions and line coverage on and fixed seeds |
| `make coverage` | `make test`, then merges with `verilator_coverage` the coverage files that the runs of that `make test` listed under its run name in `build/coverage/runs/`, prints the line and branch figures of each `rtl/` folder, and fails below 90% of the lines or of the branches of the whole RTL; a missing or empty list fails it; exclusions, each with its reason, in `dv/coverage/exclusions.txt`, unreached lines and branches in `build/coverage/unreached.txt` |
| `make test-unit` | Every unit test (`dv/unit`) |
| `make test-top-landing` | The top-level tests (`dv/top`) not marked `full`: 405 tests, with the cover-point merge of those runs |
| `make top-build` | The top-level Verilator models alone (default and reduced sizes), side by side; `make test-top-landing` builds them itself |
| `make mutants` | The mutants of the units enabled in `dv/mutants/ci_units.txt`, each applied to a copy and run against its test |
| `make test-top` | Every top-level test, 516 tests, with the cover-point merge of every mode, outside CI |
| `make test-targets` | Every test program at skews 1 and 4 in error-free mode 2 with the testbench memory at full rate (every ready high) and with each ready lowered in 30% of cycles, each again on core 0 alone in split mode with the same seed, and the split-mode gating runs (138 runs and a summary test), outside CI; `make test` runs 46 of them, five of the full-rate runs among them |
| `make test-random` | Every fixed seed of the random programs (19 runs), and `RANDOM_SEEDS=n` more lockstep seeds and split pairs, outside CI; `make test` runs 8 of the fixed seeds |
| `make test-lockstep` | Every program at every skew in mode 1 (56 runs) with the other detection-only tests (80 runs in all), outside CI; `make test` runs eight programs, one skew each |
| `make test-rollback` | Every directed mode 2 mismatch at every skew (80 top-level runs), outside CI; `make test` runs 33 of them |
| `make inject` | The full single-transient injection campaign in mode 2 (64 runs from a fixed seed list), outside CI; `make test` runs a fixed subset |
| `make model` | The Murphi models with rumur from Debian on two threads (outside CI, about fifteen minutes) |
| `make formal` | SymbiYosys, `JOBS` runs at once: checkpoint stack, restore and forced boundary at four slots (abc pdr) and restore target against a reference (k-induction), store gate of a four-entry store buffer against a reference (k-induction), split carries of the counter mirrors and the signature retirement count (k-induction), all unbounded, with cover runs, the checkpoint cover in two tasks; a counterexample, an undecided proof, an error or a time-out of 3,000 s fails it |
| `make formal-ci` | Every run of `make formal`, the two checkpoint cover tasks among them; part of `make ci` |
| `make synth` | OpenROAD flow synthesis of the whole design (or of `UNIT=<module>`, at reduced sizes with `SIZES="NAME=VALUE ..."`) on ASAP7 and timing at the slow corner before placement, outside CI (about half an hour for the whole design); it fails on a negative, missing or unreadable setup, recovery or removal slack |
| `make pnr` | The 18 unit layouts of the table in the `Makefile` (`LAYOUTS`), each by the OpenROAD flow from synthesis to routed layout, timed at the slow and fast corners, then at each corner alone into `6_corners.rpt`, outside CI; a layout with `CUT` holds only the logic of its module outside those submodules, whose nets become its ports; the layouts run one after another (`PNR_JOBS` runs more at once, memory permitting), a finished layout is not run again unless its RTL, constraints or settings changed, and the target fails unless every layout passes the checks of `make pnr-report` |
| `make pnr-<layout>` | One layout of the table, with the same checks |
| `make pnr-corners` | Times every finished layout in `PNR_BUILD` again at each corner alone from its final database and extracted parasitics, into `6_corners.rpt`, outside CI |
| `make pnr-report` | One line per layout of `LAYOUTS` in `PNR_BUILD` (the `make pnr` work folder by default): cells, area, setup slack at the slow corner and hold slack at the fast corner, then setup at the fast and hold at the slow corner, router DRC count, unrouted nets, reset recovery and removal with their corners; a missing or unreadable report or figure, a per-corner report of another run, a negative setup or hold slack at either corner, a negative recovery or removal slack, or a router DRC count above zero fails it, and each failed check is printed |
| `make gate-sim` | The netlist of `make synth` (built with the same `SIZES`) runs a mode 2 store-data mismatch with rollback against Spike in Icarus under a 3,000-cycle limit, outside CI |
| `make gate-reset` | The same netlist starts from X in Icarus and must leave reset with every control output known, outside CI |

Spike comes from the PyPI package `spike`, which ships the simulator binary.
Test programs are compiled with Debian's `gcc-riscv64-unknown-elf`.

## Release Status

This repository is not release 1.0. The RTL is complete, and every target and
sign-off check of the requirements is given below with its figure and the
make target that measured it. On the final RTL, which is the RTL of this
repository, the whole-design synthesis at both sizes, both gate-level runs,
`make test-targets`, `make test-rollback`, `make inject`, `make test-top`
and the per-landing run were made, and 15 of the 18 layouts of `make pnr`
finished, 10 of them in this release. The subsystem-caused stall target is
missed on five programs, and the layouts of `kun_ckpt_restore` and of two of
the shadow array's three slices are unfinished, so `make pnr` fails. Each such check is listed in the Known Issues with its reason
and best figure. The testbench memory answers after 40 cycles in every
simulation below.

| Target or check | Required | Measured | State | Run |
|---|---|---|---|---|
| Recovery time, detection to the first fetch at the restored PC, less AXI waits | 200 cycles | worst 71, mean 62.7 cycles over 92 rollbacks in 80 runs at skews 1 to 4, final RTL | met | `make test-rollback` |
| Single transient injections recovered | 99%, every miss printed | 100.0% of the 1,060 injections that fired over 64 runs recovered or masked (549 recovered, 511 masked, 0 escalated, 0 silent corruption), longest recovery 81 cycles, final RTL; 11 of the 1,060 were classified by the ports alone and not checked against Spike, because they followed an SC that failed after a rollback, whose retry the core models cannot follow (Known Issues); 28 of the 1,088 drawn found no site and never fired | met | `make inject` |
| Subsystem-caused stall in error-free mode 2, memory at full rate: per run, the larger of the counted share (every cause but STALL_BUS over CNT_CYCLES) and the share of cycles added over the same program on core 0 alone in split mode | 3% | 9 of the 32 runs are above 3%, each on its added share: cover 16.82% and 17.46% (skews 1 and 4), device 18.82% and 20.57%, fences 17.46% and 18.67%, outstanding 14.29% and 14.75%, and csr 3.70% at skew 4; the other 23 are at most 2.87% (alu_branch), and the counted share is at most 1.73% (store_loop at both skews), final RTL | missed on cover, device, fences, outstanding and csr at skew 4 | `make test-targets` (five of the runs and their pairs in `make test`) |
| The same with each ready lowered in 30% of cycles, the counted share checked by the mode 2 run and the added share by its split-mode pair | not a target | 10 of the 32 runs are above 3%: store_loop 3.84% and 5.20% (skews 1 and 4) on its counted share, and cover 16.15% and 16.76%, device 18.45% and 19.99%, fences 18.14% and 18.69% and outstanding 12.56% and 13.71% on the added share; the other 22 are at most 2.82% (alu_branch at skew 4), final RTL; each run above 3% is an expected failure listed in the Known Issues | for comparison | `make test-targets` |
| Undo banks out of the active state in error-free mode 2, counted per slot at `undo_pwr_o` (the supply each bank needs) from the counter clear to the CNT_CYCLES read, with CNT_BANK0 to CNT_BANK7 checked against the port, and every slot off in the split-mode program runs | 70% of bank-cycles | at least 82.6% of bank-cycles (store_loop at skew 1, full rate) in the 64 error-free mode 2 runs, CNT_BANK0 to CNT_BANK7 within the supply's lead of the port in every run, and every slot off in every cycle of the 10 split-mode program runs, final RTL | met | `make test-targets` (31 of the runs in `make test`) |
| Checking clock gated in split mode | 99% of cycles | 100.00% of cycles after reset in the 10 split-mode program runs, final RTL | met | `make test-targets` (7 of the runs in `make test`) |
| Lockstep request latency, port handshake to AR | normal load 4 cycles, fetch 2 | normal load 3 cycles, fetch 2, as in split mode for the load (Interface, section 6.5), final RTL | met | `make test` (`dv/top/test_latency.py`) |
| Line and branch coverage of `rtl/` | 90% of lines and of branches, exclusions with reasons | 99.8% of lines (3,889 of 3,896), 99.4% of branches (1,368 of 1,376), 50 lines and 36 branches excluded, merged from the 492 unit and top-level runs of the final `.ci/run` | met | `make coverage` |
| Cover points of the verification plan | every point reached or listed with its reason | every point reached by a passing run of the final `.ci/run` or listed with its reason (the four `outstanding.*.read` points of modes 0 and 1, `stall.1@2`, `stall.3@2`) | met | `make test`, `make test-top` |
| Formal proofs | unbounded, no time-out | every proof proved and every cover reached in `make formal-ci` within the final `.ci/run`: store gate of a four-entry buffer by k-induction in 394 s, checkpoint stack and restore 253 s and the restore target against its reference 147 s, the checkpoint cover in two tasks (149 s and 238 s), the store-buffer cover 35 s and the split carries 1 s | met | `make formal-ci` (every run of `make formal`) |
| Murphi models | no error, each run within five minutes | six runs, no error, on the idle machine: `kun_rollback_safety_irq` 95 s, `kun_rollback_safety_mode` 20 s, `kun_rollback_live_irq` 201 s, `kun_rollback_live_mode` 36 s, `kun_rollback_retry` 52 s and `kun_store_gate` 155 s; two earlier tries of the same models on the loaded machine stopped `kun_rollback_live_irq` at the 300 s limit; the models do not read the RTL and were not run again on the final RTL | met | `make model` |
| Mutants | 30 rows, every one caught, proved equivalent or waived (at most two) | 31 rows: 27 caught by their tests, 3 proved equivalent by Yosys `equiv_simple` and `equiv_induct`, 1 waived with its reason, in the final `.ci/run` | met | `make mutants` |
| Unit and top-level tests | pass | final RTL: 151 unit tests pass; of the 405 top-level tests of the per-landing set, 400 pass and 5 are expected failures (the stall target runs listed in the Known Issues), in the final `.ci/run`; the whole `make test-top` (497 passed and 19 expected failures, its cover-point check of every mode among them), `make test-targets` (120 passed, 19 expected failures), `make test-rollback` (82 passed) and `make inject` (68 passed) were run | met | `make test`, `make test-top`, `make test-targets` |
| Per-landing CI time | ten minutes (aim), half an hour for the full set (aim) | 23.7 minutes (1,423 s) for the last `.ci/run` from a fresh clone with an empty `HOME` on the 8-core machine with nothing else running, which passed; its top-level tests took 23.4 minutes, where the run before took 704 s in all on the same RTL | ten minutes missed, half an hour met | `.ci/run` (`make ci JOBS=8`) |
| Whole-design synthesis at 575 MHz, slow corner, before placement | no negative slack | 455,478 cells, 71,832 um^2, 32 RAM macros, worst setup slack +13.8 ps (from a bit of the configuration register through the policy's store-hold logic into `store_hold_o`), total negative slack 0 ps; the reduced design (32 store-buffer entries, 4 outstanding) 392,375 cells, +297.8 ps; final RTL | met | `make synth`, `make synth SIZES="SB_ENTRIES=32 AXI_OUTSTANDING=4"` |
| Reset recovery and removal, whole design before placement | no negative slack | recovery +1,463.1 ps, removal +198.5 ps from the reset synchronizer's register, with buffers and no wires (reduced design +1,464.6 ps and +197.3 ps), final RTL | met | `make synth`, `make synth SIZES="SB_ENTRIES=32 AXI_OUTSTANDING=4"` |
| Layout of every unit at 575 MHz | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | 15 of the 18 layouts of `make pnr` finished with no violation, setup at the slow and hold at the fast corner. Made on this RTL in this release: `kun_ingress` (+82.2 ps, +4.7 ps), `kun_signature` (+198.3 ps, +21.6 ps), the first shadow array slice (+469.7 ps, +48.5 ps), `kun_policy` (+335.5 ps, +17.6 ps), `kun_io` (+305.3 ps, +39.7 ps), `kun_compare` (+731.6 ps, +30.5 ps), `kun_rollback_seq` (+194.3 ps, +30.8 ps), `kun_ckpt_mirror` (+51.3 ps, +37.7 ps) and the own logic of `kun_dcls_top` (+108.6 ps, +30.2 ps) and `kun_shadow` (+290.4 ps, +34.3 ps). Not run again to the end after the last change of the Makefile, from earlier runs of the same settings on RTL unchanged since: `kun_bus` (+283.5 ps, +37.6 ps), the store buffer at 8 entries (+53.2 ps, +21.9 ps), `kun_ckpt_banks` (+133.5 ps, +31.0 ps), `kun_control` (+449.2 ps, +30.6 ps, a run of this release stopped in detailed routing) and the own logic of `kun_checkpoint` (+123.3 ps, +37.5 ps). Unfinished: `kun_ckpt_restore` (two earlier runs, +30.2 ps and +16.0 ps over both corners after global routing), the second shadow slice (+520.6 ps and +28.4 ps after global routing, stopped at the start of detailed routing) and the third (not run). `make pnr` as a whole was not run (physical design, section 5) | missed | `make pnr-<layout>`, `make pnr-report` |
| Gate-level rollback against Spike | passes | passes on the reduced netlist of the final RTL within the 3,000-cycle limit, recovery 60 cycles; the full-size netlist is not simulated | met at reduced sizes | `make gate-sim SIZES="SB_ENTRIES=32 AXI_OUTSTANDING=4"` |
| Gate-level reset from X | every control output known after reset | 45 control bits known in the last reset cycle and the 200 after it, reduced netlist of the final RTL | met | `make gate-reset SIZES="SB_ENTRIES=32 AXI_OUTSTANDING=4"` |

The whole design is past 40,000 cells, so `make pnr` lays it out unit by
unit from one `syn/config.mk` and `syn/constraint.sdc`. Each unit is laid out
whole at its default sizes or at reduced sizes, the shadow array in three
column slices, and the own logic of `kun_shadow`, `kun_checkpoint` and
`kun_dcls_top` with their parts cut out and their nets made ports. The
settings of the 18 layouts are the `LAYOUTS` table of the `Makefile`, and
section 5.3 of the physical design document gives every unit with its
layout, sizes and state.

The stall figure of each full-rate run is the larger of two shares. The
counted share is every stall cause but STALL_BUS over CNT_CYCLES. The added
share is 1 - split cycles / mode 2 cycles, where the split-mode run is the
same program on core 0 alone with the same memory model and seed. It takes in
the cycles in which a core waits for an answer that the subsystem delays,
which the stall counters do not count. The table gives both shares of every
program at full rate on the final RTL (`make
test-targets`), and for a figure above 3% the request class whose waits the
port accounts measure as the cause. A negative added share is a program that
finished in fewer cycles in mode 2 than in split mode.

| Program | Mode 2 cycles, skew 1 / 4 | Split cycles | Counted share, skew 1 / 4 | Added share, skew 1 / 4 | Figure, skew 1 / 4 | Measured cause |
|---|---|---|---|---|---|---|
| alu_branch | 33,013 / 33,016 | 32,067 | 0.00% / 0.00% | 2.87% / 2.87% | 2.87% / 2.87% | |
| atomics | 5,448 / 5,516 | 5,370 | 0.00% / 0.00% | 1.43% / 2.65% | 1.43% / 2.65% | |
| cover | 3,246 / 3,271 | 2,700 | 0.00% / 0.00% | 16.82% / 17.46% | 16.82% / 17.46% | fences, answered 52 to 53 cycles after the handshake against 6 |
| csr | 240 / 243 | 234 | 0.00% / 0.00% | 2.50% / 3.70% | 2.50% / 3.70% | fetches, AR at 2 cycles against 1, and the skew |
| device | 6,981 / 7,135 | 5,667 | 0.00% / 0.00% | 18.82% / 20.57% | 18.82% / 20.57% | device loads, AR at 32.6 and 34.5 cycles against 16.7 |
| fences | 739 / 750 | 610 | 0.00% / 0.00% | 17.46% / 18.67% | 17.46% / 18.67% | fences, 39.6 and 40.6 cycles each against 25.0 |
| fetch_fault | 274 / 277 | 306 | 0.00% / 0.00% | -11.68% / -10.47% | 0.00% / 0.00% | |
| fp | 1,459 / 1,462 | 1,451 | 0.00% / 0.00% | 0.55% / 0.75% | 0.55% / 0.75% | |
| lock | 97,282 / 97,885 | 96,566 | 0.00% / 0.00% | 0.74% / 1.35% | 0.74% / 1.35% | |
| memcpy | 29,768 / 29,795 | 30,572 | 0.28% / 0.37% | -2.70% / -2.61% | 0.28% / 0.37% | |
| muldiv | 7,581 / 7,584 | 9,261 | 0.00% / 0.00% | -22.16% / -22.11% | 0.00% / 0.00% | |
| outstanding | 553 / 556 | 474 | 0.00% / 0.00% | 14.29% / 14.75% | 14.29% / 14.75% | its one FENCE, 68 cycles against 3 |
| smoke | 170 / 173 | 208 | 0.00% / 0.00% | -22.35% / -20.23% | 0.00% / 0.00% | |
| store_loop | 8,311 / 8,314 | 13,212 | 1.73% / 1.73% | -58.97% / -58.91% | 1.73% / 1.73% | |
| stores | 1,323 / 1,326 | 2,111 | 0.00% / 0.00% | -59.56% / -59.20% | 0.00% / 0.00% | |
| traps | 3,433 / 3,436 | 3,539 | 0.15% / 0.15% | -3.09% / -3.00% | 0.15% / 0.15% | |
