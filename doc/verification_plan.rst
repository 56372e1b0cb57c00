..
   ============================================================================
   verification_plan.rst
   Testbench, tests, targets and sign-off checks
   ============================================================================

===================================
Kununurra-DCLS Verification Plan
===================================

Status is given for every item as it stands in the repository: *exists* means
the item is committed and runs, *planned* means it is not yet written. Split
mode and detection-only lockstep are built and tested at the top level. The
rollback sequence (restore walk driven by the sequencer, replay on
re-execution, retry counting) is not built, so every rollback test at the top
level is planned.

CI runs ``make ci``, which runs lint (Verilator and slang), elaboration, the
mutant run and every unit and top-level test. The Murphi models (``make
model``) and the formal proof (``make formal``) run outside CI. Coverage is not
yet measured.

1 Testbench
===========

The testbench is written in Python on cocotb 2.1 with pyuvm, cocotbext-axi and
cocotbext-apb, and runs on Verilator 5.052. It and the reference model are
written from the interface specification, never from the RTL, and expected
values come from the model or from Spike. The table lists its components.

.. list-table:: Testbench components
   :header-rows: 1
   :widths: 24 58 18

   * - Component
     - Job
     - Status
   * - Test programs
     - Fourteen bare-metal C and assembly programs in ``dv/tests/cases``,
       built with gcc-riscv64-unknown-elf and run on Spike with
       ``--log-commits``
     - Exists
   * - Trace builder and parser
     - Turn a Spike commit log into retirement records and memory accesses
     - Exists
   * - Core model
     - Replays a trace into the retirement, data and fetch ports, answers the
       restore port, checks every load value, and can inject a fault into one
       core's records or requests. It retires a store only while fewer than
       14 retired stores wait to transfer, as the data port allows
     - Exists
   * - AXI memory
     - Slave with 40-cycle latency, random backpressure on every channel,
       programmable SLVERR on reads and writes, and an exclusive monitor that
       can refuse a share of exclusive writes
     - Exists
   * - Device model
     - Device range with counted reads, so a second read of one access is
       visible
     - Exists
   * - APB driver
     - Register reads and writes through cocotbext-apb
     - Exists
   * - Reference model
     - Transaction-level model of the registers, the AXI sets and the store
       and memory image, used as the scoreboard
     - Exists (registers and split mode)
   * - Scoreboard checks
     - Memory image, store stream and device reads against Spike, exactly
       once and in order on AXI, the lockstep port skew, and after an
       escalation only a verified prefix of the stores on AXI
     - Exists
   * - Restored-state check
     - Restored state against Spike's at the rollback point
     - Planned

2 Tests
=======

Every test runs on fixed seeds with random backpressure and, where it applies,
from random initial state with assertions on.

2.1 Unit Tests
--------------

Each unit and the library has its own testbench in ``dv/unit``, and every
one of them runs in CI. The table lists them.

.. list-table:: Unit tests
   :header-rows: 1
   :widths: 22 60 18

   * - Folder
     - Content
     - Status
   * - ``lib``
     - SEC-DED codes (every single error corrected, every double error
       detected, address match at distance 1), FIFO and register slice
       against a queue model, RAM wrapper in each power state with and
       without the macro models, clock gate and synchronizers
     - Exists
   * - ``compare``
     - Equal streams with store counts and drain release, every field
       reported, self-test around traffic and with a stuck comparator, split
       mode, count load
     - Exists
   * - ``signature``
     - Healthy pairs against the CRC model, a boundary between lanes, a
       trailing difference, the watchdog, close with no record, count load,
       flush at the watchdog limit
     - Exists
   * - ``ingress``
     - Lockstep routing and skew lines at every skew, trailing requests kept
       local, split routing, flush, reset and the first cycle after it
     - Exists
   * - ``shadow``
     - Undo writes against a model, a boundary between dependent lanes,
       same-cycle writes, forwarding, detection-only mode, restore writes and
       PC load, scrub with single and double errors under traffic, reset
     - Exists
   * - ``checkpoint``
     - In-order verification, a full buffer, freeze, bank power in each
       mode, the switch to rollback mode, the wake queue, restores against a
       model with undo-word upsets and the longest walk, reset. A second
       bench joins the shadow and checkpoint and rolls back across a
       ``lui``/``addi`` pair split between the lanes.
     - Exists
   * - ``store_buffer``
     - Forwarding of every size and offset, forwarding from issued stores,
       burst combining, a full buffer, squash, drain-point waits, upsets on
       data, strobe copies and address, write and read errors, epoch tags,
       random traffic with and without squashes, reset, split mode, an entry
       freed during a lookup
     - Exists
   * - ``policy``
     - Every trigger against a cycle model, adaptive distance, count load and
       stop, reset, split mode, and random runs in both lockstep modes
     - Exists
   * - ``io``
     - Each drain-point kind, random order of the gate conditions, replay hit,
       replay mismatch and release, interrupt delivery and hold, reset
     - Exists
   * - ``rollback_seq``
     - Start in split and lockstep at every skew, split to lockstep, lockstep
       exit, escalation causes in each mode, reset, acknowledge timeouts
     - Exists
   * - ``bus``
     - Fetch bursts and errors, split traffic of every size and offset,
       split ordering, write errors on both sets, outstanding limits,
       atomics, lockstep sources and reservations, the refused lockstep
       device fetch, reset, and a run against the cocotbext-axi RAM
     - Exists
   * - ``control``
     - Every register against the C header, unmapped and read-only
       addresses, illegal values, writes while busy, strobes, random accesses
       against a model, error log, bus error, fault pair, counters, clock
       enable, start and status, reset, back-to-back transfers
     - Exists
   * - ``core_model``
     - Trace parser, decode and packing, the test programs on Spike, and the
       core model on a stand-in harness
     - Exists

2.2 Top-Level Tests
-------------------

The top-level tests are in ``dv/top`` and run in CI. The table lists them by
feature.

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 24 58 18

   * - Feature
     - Test
     - Status
   * - Start-up
     - StartHaltedUntilStart and StartIgnoredTwice
     - Exists
   * - Reset
     - ResetMidTraffic, ResetDuringApbAccess and ResetMidProgram: outputs
       against the reset table, an APB access in the first cycle after reset,
       programs run to completion after a reset. ResetInLockstep: reset in
       mode 1 with writes and reads in flight, ready outputs in the first two
       cycles, registers back at reset values, two split programs after it.
     - Exists
   * - Registers
     - RegResetValues, RegReadWrite, RegUnmapped, RegIllegalValues,
       RegByteStrobes and RegModeBusy against the reference model
     - Exists
   * - Split mode
     - SplitPrograms: every program in one pair, with variants for a slave
       without an exclusive monitor, heavy backpressure and refused exclusive
       writes. WriteErrorLastStore and WriteErrorMidProgram.
     - Exists
   * - Detection-only lockstep
     - LockProgram: eight programs at skews 1 to 4 with random interrupt
       levels (every program at every skew with ``KUN_LOCK_ALL=1``).
       LockMismatch: 16 directed mismatches, one per request field, CRC and
       watchdog case, each raising the fault pair.
     - Exists
   * - Store path
     - StoreBufferRun (full buffer and forwarding under backpressure),
       BracketedDeviceStore, SlowDeviceStores (slow B responses behind
       device stores, then a mismatch)
     - Exists
   * - Lane split
     - LaneSplitBoundary: a boundary after every instruction, detection only
     - Exists
   * - Mode changes
     - ModeSwitch (split to mode 1 with stores outstanding, exit, split to
       the end) and LockstepExit
     - Exists
   * - Switch between the lockstep modes
     - Under traffic
     - Planned
   * - Lockstep write error
     - WriteErrorFence: SLVERR or DECERR on a store before a write fence, so
       exactly the stores older than the fence are written. WriteErrorStream:
       the same in a store-heavy program with slow B responses. Each checks
       the fault pair, ERR_INFO, ERR_ADDR, BUS_ERR_ADDR, the bus-error
       interrupt, the escalation halt, the store stream and memory.
     - Exists
   * - Slow write responses
     - SlowWriteResponses: a lockstep program with B responses 200 cycles
       late. StallCauses: the same at 150 cycles with every stall cycle
       given its cause from the port signals, by the request at the head of
       the request queue, and checked against CNT_STALL0 to CNT_STALL6.
     - Exists
   * - Device fetch
     - DeviceFetch: fetch into a device range in mode 1, no AXI read, eight
       error beats to both cores, cause 13 logged without escalation
     - Exists
   * - Atomics without an exclusive monitor in lockstep
     - LockNoMonitor: the atomics program in mode 1, each AMO and SC ending
       in a plain write
     - Exists
   * - Acknowledge timeout
     - AckTimeout: core 1 withholds the halt acknowledge of the entry to
       mode 1 and of the exit from it, escalation with cause 11 once
       ACK_TIMEOUT cycles have passed from core 1's own halt_req
     - Exists
   * - Rollback
     - Injection into records, requests and shadow state, restored state and
       memory against Spike, recovery time
     - Planned
   * - Retry and escalation
     - Permanent fault, escalation after RETRY_LIMIT rollbacks
     - Planned
   * - Drain points and replay
     - Device loads, atomics and fences with a mismatch at each step, device
       read counts
     - Planned
   * - Counters after rollback
     - mcycle and minstret equal in both cores after a rollback, and
       minstret equal to Spike's when the discarded epoch holds a trap and a
       write to minstret
     - Planned
   * - Injection campaign
     - Single transient injections across records, requests and shadow, each
       recovered or escalated, every miss printed
     - Planned

2.3 Corner Cases
----------------

The corner cases named by the requirements each get a directed test, listed in
the table.

.. list-table:: Corner cases
   :header-rows: 1
   :widths: 40 36 24

   * - Case
     - Check
     - Status
   * - A mismatch while a verified epoch drains and AXI returns SLVERR
     - Escalation in lockstep, verified stores written once
     - Exists in mode 1 (MismatchThenWriteError, SLVERR and DECERR). Mode 2
       planned.
   * - A fault in an epoch that holds a device read
     - Device read once, replayed value returned
     - Planned
   * - An ECC error in an undo bank during restore
     - Single error corrected, double error escalates
     - Unit test in ``dv/unit/checkpoint``. Top level planned.
   * - An interrupt arriving in the boundary cycle
     - Both cores take it on the same instruction
     - Exists in mode 1 (InterruptAtBoundary). The core models take no
       interrupt, so the check is the retirement count at which each core
       first sees every irq_o change.
   * - A switch from split to lockstep with stores outstanding
     - No store lost, memory against Spike
     - Exists (ModeSwitch)
   * - A mismatch while banks are waking
     - No undo word lost, restored state against Spike
     - Planned

2.4 Counterexample Tests
------------------------

Each counterexample of the Murphi models, listed in the Model Checking
document, section 7, gets a directed RTL test with the stimulus and expected
outcome given there. All 14 are planned, and most need the rollback sequence.

.. list-table:: Counterexample tests
   :header-rows: 1
   :widths: 12 64 24

   * - Trace
     - Stimulus in short
     - Status
   * - RB-1
     - Fetch fault before the trailing core presents the closed epoch's store
     - Planned
   * - RB-2
     - Fetch mismatch while a slow normal load is outstanding
     - Planned
   * - RB-3
     - Fault in a device-load epoch, interrupt raised during the rollback
     - Planned
   * - RB-4
     - Fetch mismatch while a device load or an AMO write waits on AXI
     - Planned
   * - RB-5
     - Lockstep exit while a device load waits on a slow slave
     - Planned
   * - RB-6
     - Lockstep exit while a device load waits, then a CRC mismatch
     - Planned
   * - RB-7
     - Short epochs with one store each, a rollback, slots reopened at once
     - Planned
   * - RB-8
     - Fault after a device read, lockstep exit in the cycle after the resume
     - Planned
   * - RB-9
     - Rollback to an epoch that starts with a store, shortest restore walk
     - Planned
   * - SG-1
     - Mismatch in the cycle of the bottom epoch's last store compare
     - Planned
   * - SG-2
     - Verified store held by a slow B, rollback, reopened wrap bit, SLVERR
     - Planned
   * - SG-3
     - Run of stores at the largest threshold with a slow trailing core
     - Planned
   * - SG-4
     - Store while a threshold boundary waits for a slot, and at a mismatch
     - Planned
   * - SG-5
     - SLVERR in the cycle after an epoch verifies
     - Planned

3 Cover Points
==============

The cover points below are to be collected at the top level and must all be
hit. None is collected yet. For split mode and detection-only lockstep the
table after the list gives the directed tests that reach each point, or none.

* Each mode, and each mode change (split to each lockstep mode, each lockstep
  mode to split, between the lockstep modes).
* Each SKEW value 1 to 4.
* Each boundary trigger, and a boundary splitting the two lanes of a cycle.
* Each mismatch cause and each escalation cause.
* Store buffer full, a burst of each length 1 to 8, a load fully forwarded, a
  load merged from several entries.
* Each drain-point kind, answered by issue and by replay.
* A rollback with each number of unverified epochs, 1 to 8.
* Each undo bank power state at detection.
* An interrupt held by a pending replay entry.
* AMO against a slave with and without an exclusive monitor, SC success and
  failure.
* 16 outstanding transactions per direction on each master.

The coverage of these points in modes 0 and 1 by directed tests is given in
the table.

.. list-table:: Cover points in modes 0 and 1
   :header-rows: 1
   :widths: 44 56

   * - Cover point
     - Directed tests
   * - Modes 0 and 1, split to mode 1, mode 1 to split
     - LockProgram, SplitPrograms, ModeSwitch, LockstepExit
   * - SKEW 1 to 4
     - LockProgram
   * - Instruction, store age, store threshold, device and mode triggers,
       and a split between lanes
     - LaneSplitBoundary and InterruptAtBoundary (instruction), every
       LockProgram run (store age closes the last epoch), ThresholdStall in
       mode 1 (threshold, expected to fail), BracketedDeviceStore, LockstepExit
   * - Interrupt trigger
     - None, because no program takes an interrupt
   * - Mismatch causes 1 to 4
     - LockMismatch
   * - Escalation causes 10, 11 and 13 (logged only)
     - WriteErrorFence, WriteErrorStream, AckTimeout, DeviceFetch
   * - Escalation causes 6, 7 and 9
     - None at the top level, because the testbench has no way to upset the
       comparator, store buffer or shadow
   * - Store buffer full
     - StoreBufferRun, SlowWriteResponses, StallCauses
   * - Bursts of each length 1 to 8, a load fully forwarded, a load merged
       from several entries
     - None that records them
   * - Drain points answered by issue
     - LockProgram with the atomics, fences and device programs
   * - AMO with and without an exclusive monitor, SC success and failure
     - SplitPrograms with its variants. In mode 1, LockProgram with the
       atomics program and LockNoMonitor without a monitor. SC failure in
       mode 1 has none.
   * - 16 outstanding transactions per direction
     - None that records them

4 Invariants
============

The invariants and the checks that hold them are given in the table.

.. list-table:: Invariants
   :header-rows: 1
   :widths: 40 60

   * - Invariant
     - Check
   * - No store reaches AXI before its epoch verifies
     - Store buffer assertion on every drain read, and the lockstep
       scoreboard after an escalation, and a bounded formal check at four
       entries (``make formal``).
   * - Every verified store is written exactly once and in order, across any
       number of rollbacks
     - Scoreboard on the AW and W channels. Across rollbacks it is planned.
   * - Either the final memory image equals Spike's or the fault pair rises
     - End-of-test check in the split and lockstep tests
   * - No device load or atomic is performed twice
     - Device model read counts
   * - A rollback restores exactly the state at the oldest unverified boundary
     - Unit level in the shadow and checkpoint pair. Restore-port writes
       against Spike's state at the top level are planned.
   * - Slots are allocated at the top and committed from the bottom in order
     - Checkpoint assertions and the formal proof. The restore target is
       checked against the model in the checkpoint unit test.

5 Targets
=========

The targets are the requirements' figures, measured on the team's programs
with the testbench memory at 40 cycles of latency. None has been measured yet.
The lockstep tests print the stall counters, but no figure is claimed from
them.

.. list-table:: Targets
   :header-rows: 1
   :widths: 30 14 56

   * - Target
     - Limit
     - How it is measured
   * - Detection to first fetch at the restored PC
     - 200 cycles
     - Per rollback, as defined in the interface specification, section 10,
       excluding cycles waiting for AXI responses. The maximum over the
       campaign is reported.
   * - Subsystem-caused core stall, error-free rollback mode, default
       thresholds
     - 3%
     - Sum of CNT_STALL0 to CNT_STALL5 over CNT_CYCLES for each program.
       CNT_STALL6 (AXI backpressure) is not caused by the block. Until causes
       2 to 4 are counted separately, their cycles fall under the other
       causes.
   * - Undo banks out of the active state, error-free rollback mode
     - 70% of bank-cycles
     - 1 minus the sum of CNT_BANK0 to CNT_BANK7 over 8 times CNT_CYCLES
   * - Checking units gated in split mode
     - 99% of cycles
     - CNT_GATED over CNT_CYCLES
   * - Single transient injections recovered
     - 99%
     - Injection campaign, every escalated injection printed

6 Formal
========

``make formal`` runs SymbiYosys outside CI. The properties are written as
single-expression assertions for Yosys and also as concurrent SVA run in
Verilator. The table gives each proof.

.. list-table:: Formal proofs
   :header-rows: 1
   :widths: 40 42 18

   * - Property
     - Size and engine
     - Status
   * - Checkpoint stack: live slots contiguous from the bottom, the open slot
       on top, free slots with no dirty bit, the used count exact, and
       commits from the bottom in epoch order
     - Checkpoint at 4 slots, unbounded proof (abc pdr), with a cover task
       to depth 12
     - Exists, outside CI
   * - Store gate: no AXI write of an entry without its verified bit, and
       entries leave in allocation order
     - Store buffer at 4 entries, bounded model check to depth 14 from reset
       (smtbmc with bitwuzla); an unbounded proof has not finished
     - Exists, outside CI, bounded

An undecided proof counts as a failure.

7 Model Checking
================

The rollback handshake with outstanding loads, device replay and a second fault
and the store gate pipeline are model-checked with rumur (Murphi). The models,
what they check, what they leave out and each counterexample are described in
the Model Checking document. ``make model`` runs them outside CI.

8 Mutants
=========

The 30 mutants are the rows of ``dv/mutants/mutants.tsv``. Each row is a
deliberate one-line fault, drawn with shuf across the units, half on control
lines and half on datapath lines, and applied only to a copy of the RTL. Its
row names the test that must catch it. ``make mutants`` runs the rows of every
unit listed in ``dv/mutants/ci_units.txt``, which holds all eleven units, and
is part of ``make ci``. A survivor fails the run unless its row gives a reason.
Two rows carry a written waiver (compare and io reset values that no output
can show), and one policy row is proved equivalent with eqy because it changes
only checker state.

9 Coverage Goals
================

Once every unit runs at the top level, ``make coverage`` must reach 90% of the
RTL's lines and branches, every exclusion with a reason, and every cover point
of section 3. Coverage is not yet measured.
