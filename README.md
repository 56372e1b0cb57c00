# Kununurra-DCLS

Kununurra-DCLS is a dual-core lockstep and rollback subsystem for a pair of
RV64GC cores that each retire up to two instructions per cycle. It runs the
cores either independently (split mode) or in delayed lockstep with 1 to 4
cycles of skew, checks each epoch with a CRC-64 retirement signature, compares
every outbound request field by field, and holds stores in a 64-entry gated
store buffer until their epoch verifies. It is written in synthesizable
SystemVerilog for one clock (target 575 MHz on ASAP7) and attaches to the SoC
through AXI4 masters, an APB4 register slave, interrupt lines and a two-rail
fault pair.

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
| AXI4 masters with 16 outstanding per direction, atomic engine, error mapping, lockstep refusal of device-range fetches | Built, tested |
| Lockstep with detection only: skew lines, request compare with self-test, CRC-64 signatures, policy, shadow, checkpoint slots, gated store buffer with ECC and forwarding, drain points, mode entry and exit, escalation | Built, tested at the top level at skews 1 to 4 |
| Lockstep with rollback | Undo banks, restore walk and replay buffer built and unit-tested; the rollback sequence itself is not built, so a mismatch in mode 2 escalates |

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

The test command is `make ci`. It runs `lint`, `elab` and `mutants` side by
side, then `test-unit` and `test-top` side by side, and prints each target's
output when that target ends. `.ci/run` installs what the run needs (the
RISC-V cross compiler and ccache from Debian and the Python packages of
`dv/requirements.txt`) and then calls it. Every Verilator build compiles
through ccache when it is installed, with the cache in `build/ccache`, so
only the first builds of a run compile the Verilator runtime library.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build and on the macro build (`KUN_SRAM_MACRO`), waivers in `rtl/lint_waivers.vlt` |
| `make elab` | Yosys (slang front end) elaborates the whole design and checks for latches other than the clock gate, loops, undriven and multiply driven nets |
| `make test` | Unit tests (`dv/unit`) and top-level tests (`dv/top`), cocotb on Verilator with assertions on and fixed seeds |
| `make mutants` | The mutants of the units enabled in `dv/mutants/ci_units.txt`, each applied to a copy and run against its test |
| `make model` | The Murphi models with rumur from Debian on two threads (outside CI, about fifteen minutes) |
| `make formal` | SymbiYosys: checkpoint stack, restore and forced boundary at four slots (abc pdr) and restore target against a reference (k-induction), store gate of a four-entry store buffer against a reference (k-induction), all unbounded, with cover runs, outside CI |
| `make synth` | OpenROAD flow synthesis of the whole design (or of `UNIT=<module>`) on ASAP7 and timing at the slow corner before placement, outside CI (about 40 minutes) |
| `make pnr` | OpenROAD flow from synthesis to routed layout of `UNIT=<module>`, timed at the slow and fast corners, outside CI |

Spike comes from the PyPI package `spike`, which ships the simulator binary.
Test programs are compiled with Debian's `gcc-riscv64-unknown-elf`.

## Measured Results

The figures below come from the runs named with them. Every other target of
the requirements is unmeasured and listed in `doc/known_issues.rst`.

| Figure | Target | Measured | Run |
|---|---|---|---|
| Checking clock gated in split mode | 99% of cycles | 100.00% of cycles after reset in each split program run (CNT_GATED against CNT_CYCLES) | `make test-top`, `SplitPrograms` runs |
| Top-level tests | | 104 pass, 13 expected failures (rollback not built, store threshold in mode 2, one interrupt-boundary stimulus gap), every mode 0 and 1 cover point hit except four listed as unreachable | `make test-top` |
| Mutants | 30 rows, every one caught, proved equivalent or waived (at most two) | 27 caught by their tests, 1 proved equivalent by eqy, 2 waived with reasons | `make mutants` |
| Unit tests | | 91 pass | `make test-unit` |
| Per-landing CI time | ten minutes (aim) | 9 minutes 43 seconds on 8 cores with a light load, 16 minutes with other simulations running (load average 13 to 40) | `.ci/run` from a fresh clone, which calls `make ci JOBS=8` |
| Synthesized size, whole design | | 361,352 cells, 48,441 um^2, 46,910 flops, no RAM macro (the undo banks are removed while the rollback sequence is not built) | `make synth` |
| Setup slack at 575 MHz, slow corner, before placement | no negative slack | worst +206.8 ps, total negative slack 0 | `make synth` |
| Layout of `kun_control` at 575 MHz | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | all nets routed, 0 DRC violations, worst setup slack +407.5 ps (slow), worst hold slack +21.3 ps (fast), 17,992 cells | `make pnr UNIT=kun_control` |
| Layout of `kun_ingress` at 575 MHz | same | all nets routed, 0 DRC violations, worst setup slack +132.5 ps (slow), worst hold slack +30.0 ps (fast), 32,439 cells | `make pnr UNIT=kun_ingress CORE_UTILIZATION=15` |
| Layout of `kun_policy` at 575 MHz | same | unmet: stopped in clock-tree synthesis with worst hold slack -114.3 ps after hold repair reached the flow's buffer limit | `make pnr UNIT=kun_policy CORE_UTILIZATION=30` |

The synthesis and layout figures were measured on the RTL before the latest
timing restructuring (see the physical design document) and have not been
measured again since. The whole design (361,352 cells) is past the 40,000
cells of one layout, so `make pnr` is run unit by unit from one configuration
and constraint file. `kun_control` and `kun_ingress` have been laid out, and
the layout of `kun_policy` failed hold. The units past 40,000 cells (store
buffer, shadow, checkpoint, bus and signature) have not been laid out, nor
has the whole design.

Recovery latency, stall cycles in rollback mode, undo-bank residency,
recovered injections and the layout timing of the whole design have not been
measured.
