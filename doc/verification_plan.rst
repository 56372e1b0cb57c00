..
   ============================================================================
   verification_plan.rst
   Testbench, tests, targets and sign-off checks
   ============================================================================

===================================
Kununurra-DCLS Verification Plan
===================================

Status is given for every item as it stands in the repository: *exists* means
the item is committed and runs, *planned* means it is not yet written. No
lockstep test exists yet, and no formal, coverage or mutant run has been made.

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
     - Bare-metal C and assembly programs in ``dv/tests/cases``, built with
       gcc-riscv64-unknown-elf and run on Spike with ``--log-commits``
     - Exists
   * - Trace builder and parser
     - Turn a Spike commit log into retirement records and memory accesses
     - Exists
   * - Core model
     - Replays a trace into the retirement, data and fetch ports, answers the
       restore port, checks every load value, and can inject a fault into one
       core's records or requests
     - Planned
   * - AXI memory
     - Slave with 40-cycle latency, random backpressure on every channel,
       programmable SLVERR on reads and writes, and an exclusive monitor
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
     - Final memory image against Spike's, restored state against Spike's at
       the rollback point, store gate and exactly-once order on AXI
     - Planned

2 Tests
=======

Every test runs on fixed seeds with random backpressure and, where it applies,
from random initial state with assertions on.

2.1 Unit Tests
--------------

Only the hardest units and the library get their own testbench. The table lists
the unit tests.

.. list-table:: Unit tests
   :header-rows: 1
   :widths: 24 58 18

   * - Unit
     - Content
     - Status
   * - Library: SEC-DED codes
     - Every single-bit error corrected and every double-bit error detected,
       for the (72,64), (13,8) and (44,37) codes, and the distance-1
       address match
     - Exists
   * - Library: FIFO and register slice
     - Against a queue model with random valid and ready
     - Exists
   * - Library: RAM wrapper
     - Read and write in each power state, against a RAM model
     - Exists
   * - Library: clock gate and synchronizers
     - Gating, synchronizer delay, reset release after two edges
     - Exists
   * - Compare
     - Every field difference, valid on one side, store count, drain release,
       self-test
     - Exists
   * - Bus
     - Every transaction kind of the interface specification, section 6, the
       atomic engine with and without a monitor, errors, 16 outstanding,
       split-mode ordering
     - Planned
   * - Control
     - Every register, reset value, illegal value, PSTRB, PSLVERR and wait
       state, counters and error log
     - Planned
   * - Store buffer
     - Forwarding against a byte model, drain order, bursts, squash, ECC
       injection
     - Planned
   * - Checkpoint and shadow
     - First-write detection with same-cycle lanes, restore source selection,
       power states and wake
     - Planned

2.2 Top-Level Tests
-------------------

The table lists the top-level tests by feature.

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 26 56 18

   * - Feature
     - Test
     - Status
   * - Reset
     - Reset alone, reset in mid-traffic on every port, and an access in the
       first cycle after reset ends (APB, then core requests once released)
     - Planned
   * - Split mode
     - Every test program on both cores at once, memory image against Spike,
       write and read errors
     - Planned
   * - Registers
     - Register map through APB against the reference model
     - Planned
   * - Detection-only lockstep
     - Every test program, and a directed mismatch that raises the fault pair
     - Planned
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
   * - Mode changes
     - Split to lockstep with stores outstanding, lockstep exit, switch
       between the lockstep modes under traffic
     - Planned
   * - Acknowledge timeout
     - Core model that withholds a halt or invalidate acknowledge
     - Planned
   * - Device fetch
     - Fetch into a device range in lockstep, no AXI read, error beats
     - Planned
   * - Counters after rollback
     - mcycle and minstret equal in both cores after a rollback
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
   :widths: 50 32 18

   * - Case
     - Check
     - Status
   * - A mismatch while a verified epoch drains and AXI returns SLVERR
     - Escalation in lockstep, verified stores written once
     - Planned
   * - A fault in an epoch that holds a device read
     - Device read once, replayed value returned
     - Planned
   * - An ECC error in an undo bank during restore
     - Single error corrected, double error escalates
     - Planned
   * - An interrupt arriving in the boundary cycle
     - Both cores take it on the same instruction
     - Planned
   * - A switch from split to lockstep with stores outstanding
     - No store lost, memory against Spike
     - Planned
   * - A mismatch while banks are waking
     - No undo word lost, restored state against Spike
     - Planned

3 Cover Points
==============

The cover points below are collected at the top level and must all be hit.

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

4 Invariants
============

The invariants below are checked by the scoreboard in every test, and the first
two also by assertions and formal proof.

.. list-table:: Invariants
   :header-rows: 1
   :widths: 50 50

   * - Invariant
     - Check
   * - No store reaches AXI before its epoch verifies
     - Scoreboard against the model's verified epochs, SVA, SymbiYosys
   * - Every verified store is written exactly once and in order, across any
       number of rollbacks
     - Scoreboard on the AW and W channels, SVA
   * - Either the final memory image equals Spike's or the fault pair rises
     - End-of-test check
   * - No device load or atomic is performed twice
     - Device model read counts
   * - A rollback restores exactly the state at the oldest unverified boundary
     - Restore-port writes against Spike's state at that retirement count

5 Targets
=========

The targets are the requirements' figures, measured on the team's programs
with the testbench memory at 40 cycles of latency. None has been measured yet.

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
       CNT_STALL6 (AXI backpressure) is not caused by the block.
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

SymbiYosys proves two properties at small sizes, each written as an immediate
or single-expression assertion for Yosys and also as concurrent SVA run in
Verilator.

.. list-table:: Formal proofs
   :header-rows: 1
   :widths: 40 42 18

   * - Property
     - Size and engine
     - Status
   * - Store gate: no AXI write of an entry without its verified bit, and
       entries leave in allocation order
     - Store buffer at 4 entries, unbounded proof (abc pdr)
     - Planned
   * - Checkpoint stack: slots allocated at the top, committed from the
       bottom, restore target is the oldest unverified slot
     - Checkpoint buffer at 4 entries, unbounded proof (abc pdr)
     - Planned

A bounded proof, where one is used, states its depth here. An undecided proof
counts as a failure.

7 Model Checking
================

The rollback handshake with outstanding loads, device replay and a second fault
is model-checked with rumur (Murphi) before its RTL is written. The models,
what they check, what they leave out and each counterexample are described in
the Model Checking document. ``make model`` runs them
outside CI.

8 Mutants
=========

Thirty one-line RTL faults are drawn once with shuf across the units, half in
control logic, each with an operator from a fixed list. They are kept in one
table in the mutant folder as old text, new text
and the test that catches each. Each is applied to a copy of the design and run
against its test. A survivor gets a new test or is proved equivalent with eqy
or mcy, with at most two waived, each with a reason. A unit's share joins CI
when its own tests first pass. No mutant run has been made yet.

9 Coverage Goals
================

Once every unit runs at the top level, ``make coverage`` must reach 90% of the
RTL's lines and branches, every exclusion with a reason, and every cover point
of section 3. Coverage has not been run yet.
