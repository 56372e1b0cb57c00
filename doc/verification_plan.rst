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
mode, detection-only lockstep and lockstep with rollback are built and tested
at the top level, and the tests that fail are listed in the known issues.

CI runs ``make ci``, which runs lint (Verilator and slang), elaboration, the
mutant run, the formal proofs (section 6), every unit test, the per-landing
set of top-level tests with the merge of their cover points (section 3), and
line and branch coverage of the RTL over those tests (section 9). The long
top-level sweeps run in ``make test-top`` and in their own targets outside CI
(section 2.12), and so do the Murphi models (``make model``).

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
     - Twenty-eight bare-metal C and assembly programs in ``dv/tests/cases``,
       built with gcc-riscv64-unknown-elf and run on Spike with
       ``--log-commits``
     - Exists
   * - Random program generator
     - ``gen_random.py`` in ``dv/tests/cases`` writes one assembly program
       per seed into ``build/generated``, where the program builder finds
       it (section 2.5)
     - Exists
   * - Trace builder and parser
     - Turn a Spike commit log into retirement records and memory accesses
     - Exists
   * - Core model
     - Replays a trace into the retirement, data and fetch ports, answers the
       restore port, checks every load value, and can inject a fault into one
       core's records or requests. It retires a store only while fewer than
       14 retired stores wait to transfer, as the data port allows. Four
       settings, each used by some runs, present normal loads behind a drain
       point that the port has taken (``KUN_PAST_DRAIN``), keep a data
       request presented through a halt without drain until the acknowledge
       (``KUN_HOLD_AT_HALT``), and keep a fetch or a data request presented
       through such a halt until it is taken or the core resumes
       (``KUN_FETCH_THROUGH_HALT``, ``KUN_DATA_THROUGH_HALT``). A request
       taken so is expected to be discarded, and the model then waits for
       no response to it. A test can name loads that the memory answers
       with a read error although Spike completes them. The model then
       requires ``err`` with zero data and retires the load as Spike did.
       A test can also give the response data of a step in place of
       Spike's, as for an SC that fails after a rollback, and can have the
       model drive ``halt_ack`` from a register, so that it falls one cycle
       after ``halt_req`` and the first request after a resume is presented
       with it still high
     - Exists
   * - AXI memory
     - Slave with 40-cycle latency, random backpressure on every channel,
       programmable SLVERR on reads and writes, an exclusive monitor that
       can refuse a share of exclusive writes, and a hold of AWREADY. Under
       test control it serves a read accepted up to the cycle of a write's
       B handshake from the memory before that write, holds the R or the B
       of chosen words, and places a read's AR a set number of cycles before
       or after the B of the write to its word (section 2.14). It can also
       answer a write's B ahead of older writes of another ID, with a B
       latency per ID, interleave the R beats of reads of different IDs,
       and answer DECERR rather than SLVERR outside its memory
       (section 2.15). ARREADY can follow a fixed repeating pattern
       (section 2.17)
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
       and memory image, used as the scoreboard, and the instret mirror of
       the counter-mirror table
     - Exists (registers, split mode, instret mirror)
   * - Scoreboard checks
     - Memory image, store stream and device reads against Spike, exactly
       once and in order on AXI, the lockstep port skew, and after an
       escalation only a verified prefix of the stores on AXI
     - Exists
   * - Lockstep monitor
     - ``LockstepMonitor`` in ``dv/tb/lockstep.py``: the fault pair, the
       stores each core presented, the set 0 write addresses and, while
       armed, the skew rule on the trailing core's inputs. From the cycle
       the fault pair rises both cores must stay halted. The leading core's
       ``halt_drain`` must be clear from that cycle, and the trailing
       core's may be set only in a cycle in which the leading core's was
       set SKEW cycles earlier. An escalation that ends a draining halt
       therefore leaves the trailing ``halt_drain`` set for at most SKEW
       cycles after the leading one falls (Interface, section 3.6). While
       armed, the skew rule also requires it to fall in exactly that cycle
     - Exists
   * - Boundary policy model
     - ``dv/tb/policy_ref.py``: the boundaries of a trace in retirement-count
       space for the distance with its marks and the utilization raise, the
       store threshold, the brackets of drain points and device stores,
       interrupts and the post-rollback boundary, followed across rollbacks
       with the epoch identifiers. It assumes a slot ready for every
       boundary, and the store age is placed by the test that sees it
     - Exists
   * - Cover collector
     - The cover points of every mode seen at the core ports, the APB
       slave, the fault pair and the AXI slave models (section 3)
     - Exists
   * - Restored-state check
     - At every resume after restore writes, the core model checks 95
       writes, each register once, one ``pc_load`` and one ``inv_req``, and
       every value against Spike's state at the step it resumes at, with
       minstret from the instret mirror and mcycle never below the core's
       own count at the halt. It restarts at the retirement count of that
       step and reports any response given after ``halt_req`` rose
     - Exists
   * - Rollback monitor
     - ``dv/tb/rollback.py``: the rollback sequence at the ports (trailing
       halt and resume SKEW cycles later, identical restore traffic to both
       cores, no new AXI read while halted, resume after the last write,
       ``pc_load`` and both ``inv_ack`` pulses, no response to either core
       and no leading-core request taken from the leading halt to each
       resume), recovery time, the store invariants across rollbacks, and
       one-shot faults that leave the re-executed instruction healthy
     - Exists
   * - Rollback watcher
     - ``dv/tb/counterexamples.py``: each halt of the leading core with its
       restore traffic per core, the stores each core presented and the
       atomic and device accesses on AXI set 0, for the counterexample and
       corner tests to time their stimulus by, and the checks of section
       2.8 that the rollback monitor does not make
     - Exists
   * - Load path check
     - ``LoadPathModel`` in ``dv/tb/ref_model.py``, fed every cycle by
       ``LoadMonitor`` in the load path tests: every lockstep normal load of
       the leading core read once with ARID {0, id}, its own address and
       size, answered no earlier than its R, ``err`` with zero data after a
       read error, and each byte from the youngest store without a B
       response at the load's handshake or else from the R data. From a
       rollback on, only the read and response rules are checked
     - Exists
   * - Stall check
     - ``StallModel`` in ``dv/tb/ref_model.py``, fed every cycle by the
       environment's stall monitor in every top-level run: the causes that
       the counter table allows each leading-core stall cycle, checked
       against every read of CNT_STALL0 to CNT_STALL6 (section 1.1)
     - Exists

1.1 Stall Counter Check
-----------------------

The stall check works from the ports alone. It sees the leading core's
``dreq_valid_i``, ``dreq_ready_o`` and request, its ``halt_req`` and
``halt_drain``, the fault pair, the AW, W and B handshakes of the set 0 data
master with their identifiers and burst lengths, and every APB transfer. From
the APB transfers it follows START and the mode written, each MODE write, the
device ranges, CTRL.CNT_CLR and the STATUS reads. A run is checked each time
it reads all seven CNT_STALL registers, which every LockProgram run, mode
switch, policy test, target run and split-mode target run does at its end.

The model takes the queue head to be the older of the last two requests the
port took, because ``dreq_ready_o`` is low only while the two-entry queue is
full. The head leaves in a stall cycle when ready is high in the next cycle.
The store buffer holds the stores taken in lockstep, less the two in the
queue, less the beats of AWID 0 writes whose B response has been taken. The
count is exact while no rollback has squashed a store since lockstep entry,
to within the 4 cycles that the specification leaves for a B response to free
its entries. The drain is held by the SoC in a cycle with ``AWVALID`` high and
``AWREADY`` low on AWID 0, or ``WVALID`` high and ``WREADY`` low on a beat of
an AWID 0 burst.

Each stall cycle is given the set of causes that the ports allow for it, as
listed in the table. A cycle whose set has one cause is checked exactly. The
others are bounded.

.. list-table:: Causes allowed per stall cycle
   :header-rows: 1
   :widths: 56 14 30

   * - Stall cycle
     - Causes
     - Check
   * - Split mode, outside a start or mode change
     - 6
     - Exact
   * - Leading core halted in a start, lockstep entry or exit
     - 5 (4 or 5 in an exit from mode 2)
     - Exact
   * - From the rise of the leading core's ``halt_req`` without drain to
       the cycle before it falls
     - 4
     - Exact, except the first two cycles
   * - The head leaves the queue
     - 6
     - Exact
   * - A load outside the device ranges at the head
     - 6
     - Exact
   * - A store at the head, the buffer full, the drain held by the SoC
     - 6
     - Exact
   * - A store at the head, the buffer full, AW and W not waiting and
       fewer than AXI_OUTSTANDING - 1 writes outstanding
     - 0
     - Exact
   * - A store at the head, the buffer full, AW or W waiting on an atomic,
       or the writes at the limit while an entry is not yet written
     - 0 or 6
     - Bounded, because whether the next entry has verified is not visible
   * - A store at the head, the buffer below full
     - 2, or 2 or 3 in mode 2
     - Bounded, because the bank state is not visible
   * - A store at the head, the count within 4 cycles of a B response or
       the buffer possibly full after a rollback
     - Both sets above
     - Bounded
   * - A drain point at the head
     - 1 or 2, or 1 to 3 in mode 2
     - Bounded, because the io unit and the slots are not visible
   * - A store to a device range at the head
     - The store's set and 1 to 3
     - Bounded
   * - A mode change between modes 1 and 2, or the two cycles at each edge
       of a halt window
     - The window's cause and the head's set
     - Bounded
   * - Fewer than two requests taken since the queue emptied, or any cycle
       after the fault pair shows 10
     - Any
     - Counted in the sum only

The counter timing of the interface, section 7.7, is applied exactly. Each
APB transfer is placed at its first access cycle, a read returns the stall
cycles up to four cycles before it, and a CNT_CLR drops those up to two
cycles before it. The seven reads of one check fall in different cycles, so
a stall cycle counted by only some of them may fall only in their causes or
in none. The first cycle after reset may be counted or not, because the
release of ``rst_ni`` falls between edges. The counters pass when some
choice of one allowed cause per stall cycle gives exactly the values read.
The model checks this as Hall's condition, so for every set of causes the counters may put no more
cycles in the set than the stall cycles that allow at least one of its
causes. The sum of the counters is therefore the number of stall cycles, each
exact cycle is counted under its cause, and a full-buffer cycle held by the
SoC in cause 0 or one not held in cause 6 fails the run. A failure names the
set of causes and the first three cycles that cannot fall in it, with the AXI
signals of each.

The figures below come from ``make test-targets`` on earlier RTL. On the
RTL before the full-buffer stall was split, the store_loop run with
backpressure at skew 1 in mode 2 (seed 226) put 926 cycles in cause 0, where
at most 635 of the 1,147 stall cycles may fall, and the first cycles named
were full-buffer cycles in which the head left the queue. With the split, the
same run read 634 cycles of cause 0 and 511 of cause 6, within the bounds of
361 to 635 and 372 to 518, and the 64 RollbackTargets and SplitTargets runs
with backpressure passed the check. So did the full-rate runs and the ten
backpressure pairs run with the counter timing of the registered stall
cause, every one but the split-mode runs of lock. Every top-level run of
``make test`` applies the check.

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
       without the macro models, its supply level against the cycle model
       with the lead of each wake step, clock gate and synchronizers, and a
       reset pulse shorter than a clock period, caught or missed by the
       synchronizer's flops
     - Exists
   * - ``compare``
     - Equal streams with store counts and drain release, every field
       reported, self-test around traffic and with a stuck comparator, split
       mode, count load, self-test with the flush held high and through a
       squash of one to four cycles, the logged address of each cause with
       one or both sides valid
     - Exists
   * - ``signature``
     - Healthy pairs against the CRC model, a boundary between lanes, a
       trailing difference, the watchdog, close with no record, count load,
       flush at the watchdog limit, the watchdog timed from each leading
       close, a trailing close at the limit and one cycle past it, closes
       after either lane where the count carries into bit 32 or wraps, and
       a trailing count above the leading one, reported once, never in
       split mode, never at skews 1 to 4 without an error and held back by
       a flush or count load
     - Exists
   * - ``ingress``
     - Lockstep routing and skew lines at every skew, trailing requests kept
       local, split routing, flush, reset and the first cycle after it, a
       rollback window under traffic, and a fetch and a data request held
       through the leading core's halt at skews 1 and 4 that never reach the
       compare feeds after the resume. Cores that acknowledge from a
       register present their first requests with ``halt_ack_i`` still
       high, at the start in modes 1 and 2 and at each resume in mode 2, at
       skews 1 to 4, and the trailing ones must be compared
       (release_with_late_acknowledge)
     - Exists
   * - ``shadow``
     - Undo writes against a model, a boundary between dependent lanes,
       same-cycle writes, forwarding, detection-only mode, restore writes and
       PC load, scrub with single and double errors under traffic, reset
     - Exists
   * - ``checkpoint``
     - In-order verification, store counts across bit 16, bit 31 and the
       32-bit wrap, a full buffer, freeze, bank power in each
       mode, the switch to rollback mode, the wake queue, restores against a
       model with undo-word upsets and the longest walk, reset, each on the
       simulation build and again on the macro build (``KUN_SRAM_MACRO``,
       with the macro models). A second
       bench joins the shadow and checkpoint and rolls back across a
       ``lui``/``addi`` pair split between the lanes.
     - Exists
   * - ``store_buffer``
     - Forwarding of every size and offset, forwarding from issued stores,
       burst combining, a full buffer, squash, drain-point waits, upsets on
       data, strobe copies and address, write and read errors, epoch tags,
       random traffic with and without squashes, reset, split mode, an entry
       freed during a lookup, zero data with an error, an uncorrectable store
       not written, a device store with an uncorrectable written byte
       dropped alone and behind a burst that owes data, drain latency.
       ``test_drain_reset.py`` reads the drain into Yosys at eight entries
       and fails on any register without a reset whose next value depends
       on its own, other than the storage of the header queue and of the
       three FIFOs
     - Exists
   * - ``policy``
     - Every trigger against a cycle model, adaptive distance, count load and
       stop, reset, split mode, and random runs in both lockstep modes. The
       lockstep entry counts as the first checkpoint, and a rollback and a
       second entry start the count again
       (entry_counts_as_first_checkpoint)
     - Exists
   * - ``io``
     - Each drain-point kind, random order of the gate conditions, replay hit,
       replay mismatch and release, interrupt delivery and hold, reset, and
       a device load, AMO, LR and SC dropped by the bus at a read stop, in modes
       1 and 2, which is answered to no core and leaves no replay entry
       (dropped_access_unanswered)
     - Exists
   * - ``rollback_seq``
     - Start in split and lockstep at every skew, split to lockstep, lockstep
       exit, escalation causes in each mode, reset, acknowledge timeouts,
       split to lockstep at every skew and a re-entry just after an exit with
       cores that acknowledge in one cycle, and an escalating error in each
       cycle that ends an entry drain, loads the counts, switches between
       the lockstep modes or ends an exit. The read stop in the detection
       cycle of every error that escalates in lockstep operation or in an
       exit (read_stop_at_escalation, read_stop_at_escalation_in_exit), and
       a verify in the detection cycle that leaves the retry counter at 1
       (retry_clear_from_count_in_detection_cycle)
     - Exists
   * - ``bus``
     - Fetch bursts and errors, split traffic of every size and offset,
       split ordering, write errors on both sets, outstanding limits,
       atomics, lockstep sources and reservations, the refused lockstep
       device fetch, reset, and a run against the cocotbext-axi RAM. Directed
       cases cover the reservation across a mode change, zero data with an
       error, a FENCE with and without pred.w, a write error and a refusal
       around a mode change, and the payloads during reset. Lockstep bursts
       and split stores go round the write table three times, and every AW
       is checked in order, with the W beats of each burst. A rollback
       clears the reservation of set 0 (rollback_clears_reservation). RREADY
       stays high while a load dropped from the AR skid entry, and in split
       mode an atomic or fence answer, meets arriving load beats
       (rready_held_at_drop_and_responses), and every bus test watches
       RREADY of all four masters. A device load, AMO or LR handed over
       just before a read stop is dropped unless its read is on AR
       (read_stop_drops_unread_checked_access). An SC handed over just
       before a read stop is dropped unless its write address entered the
       AW slice, and one whose address entered it is answered with its
       result, in modes 1 and 2 (read_stop_drops_unwritten_sc). The set
       runs at
       ``AXI_OUTSTANDING`` of 16 and of 12.
     - Exists
   * - ``control``
     - Every register against the C header, unmapped and read-only
       addresses, illegal values, writes while busy, strobes, random accesses
       against a model, error log, an error in each cycle of an ERR_CLR
       write, bus error, fault pair, counters, clock
       enable, start and status, escalation during a start and a mode change,
       reset, values sampled in the setup cycle, back-to-back transfers
     - Exists
   * - ``core_model``
     - Trace parser, decode and packing, the test programs on Spike, and the
       core model on a stand-in harness, including rollbacks with the resume
       count given and found, a rollback over traps, and a wrong register,
       minstret, mcycle, duplicated write and late response each reported.
       The rollback monitor, store invariants and instret mirror on scripted
       inputs. The stall check of section 1.1 on scripted ports, where a
       full-buffer cycle held on AW or W by the SoC counted in cause 0, or
       one with the drain idle counted in cause 6, must fail. The lockstep
       monitor's escalation halt on scripted ports at skews 1 to 4, where a
       trailing ``halt_drain`` that falls SKEW cycles after the leading
       core's must pass, and one a cycle later, a leading one still set as
       the fault pair rises, one set with no draining halt before, and a
       resume must fail. The register model's write-error source, 6 in
       split mode and 4 in lockstep, with no ERR_INFO value for a lockstep
       error until ERR_CLR.
     - Exists

2.2 Top-Level Tests
-------------------

The top-level tests are in ``dv/top``. Those not marked ``full`` run in CI, and
section 2.12 lists the others. The table lists them by feature.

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
       ResetPulseMidTraffic: ``rst_ni`` low for half a clock period between
       two rising edges in split mode with fetches and APB reads in flight,
       on seeds 6 and 7 (``dv/top/test_reset_pulse.py``). Every output
       holds its reset value and no port takes a transfer until the second
       rising edge after the pulse, the registers are at their reset values
       after it and a split START runs as after a full reset.
     - Exists
   * - Registers
     - RegResetValues, RegReadWrite, RegUnmapped, RegIllegalValues,
       RegByteStrobes and RegModeBusy against the reference model
     - Exists
   * - Split mode
     - SplitPrograms: every program in one pair, with variants for a slave
       without an exclusive monitor, heavy backpressure and refused exclusive
       writes. WriteErrorLastStore and WriteErrorMidProgram. The runs of the
       lock program are left to ``make test-top``.
     - Exists
   * - Detection-only lockstep
     - LockProgram: eight programs at skews 1 to 4 with random interrupt
       levels (every program at every skew in ``make test-lockstep``).
       LockMismatch: 17 directed mismatches, one per request field, CRC and
       watchdog case, and a leading record whose ``last`` bit is cleared
       before an atomic, each raising the fault pair.
     - Exists
   * - Store path
     - StoreBufferRun (forwarding under backpressure, with at most 32 stores
       buffered), BracketedDeviceStore (outside the per-landing set),
       SlowDeviceStores (slow B responses behind device stores, then a
       mismatch)
     - Exists
   * - Full store buffer
     - StoreBufferFull: the traps program in mode 1 with B responses 150
       cycles late, stores held by the full buffer, never more than 64
       stores without a B response
     - Exists
   * - Lane split
     - LaneSplitBoundary: a boundary after every instruction, detection only
     - Exists
   * - Mode changes
     - ModeSwitch (split to mode 1 with stores outstanding, exit, split to
       the end) and LockstepExit
     - Exists
   * - Random memory ordering
     - RandomSplit: two random programs, one per core, in five seed pairs.
       RandomLock: one random program in mode 1 with random legal policy
       registers, on nine seeds at skews 1 to 4, four seeds at one per skew
       with store runs of at most 50 stores, and one seed cut to its first
       store run (section 2.5)
     - Exists
   * - Switch between the lockstep modes
     - ModeChanges: mode 1 to mode 2 and back under the register-only loop,
       with a rollback in mode 2 (section 2.9)
     - Exists
   * - Lockstep write error
     - WriteErrorFence: SLVERR or DECERR on a store before a write fence, so
       exactly the stores older than the fence are written. WriteErrorStream:
       the same in a store-heavy program with slow B responses. Each checks
       the fault pair, ERR_INFO, ERR_ADDR, BUS_ERR_ADDR, the bus-error
       interrupt, the escalation halt, the store stream and memory.
     - Exists
   * - Slow write responses
     - SlowWriteResponses: a lockstep program with B responses 200 cycles
       late. StallCauses: the same at 150 cycles, and store_loop at 40
       cycles with every ready low in 80% of cycles, with every stall cycle
       given its causes from the port signals as in section 1.1. Each of
       CNT_STALL0 to CNT_STALL6 must lie between the cycles that only its
       cause allows and those that allow it, the seven must sum to the stall
       cycles, and Hall's condition must hold, so a full-buffer cycle put on
       the wrong side of the split between causes 0 and 6 fails the run. In
       the store_loop run 8,028 of the 18,122 stall cycles have the buffer
       full and AW or W held by the SoC on a store, and 364 have it full with
       the drain held by the subsystem. Cause 0 may hold 364 to 1,220 cycles
       and reads 917, and cause 6 may hold 10,995 to 17,449 and reads
       17,205. These figures come from ``make test`` on an earlier RTL. Both
       runs are in ``make test`` and pass.
     - Exists
   * - Device fetch
     - DeviceFetch: fetch into a device range in mode 1, no AXI read, eight
       error beats to both cores, cause 13 logged without escalation
     - Exists
   * - Error log and its clears
     - ErrorLogClears: four store write errors in split mode, two from each
       core, at addresses with bits above 31 set. ERR_INFO and ERR_ADDR keep
       the first error since reset or ERR_CLR, BUS_ERR_ADDR the latest, and
       ERR_COUNT counts each. ERR_CLR, BUSERR_CLR and CNT_CLR each clear
       only their own registers, and a CTRL write without byte 0 strobed
       clears nothing.
     - Exists, passes
   * - Comparator self-test without a fault
     - SelfTestSplit: two self-tests in split mode while both cores fetch,
       with the checking clock opened for them (CNT_GATED). SelfTestLive:
       two self-tests during the stores program in mode 1 and in mode 2,
       which runs as in LockProgram. Each self-test ends without
       SELFTEST_FAIL, error or escalation.
     - Exists, passes
   * - Registers after an escalation
     - EscalationHold: core 1 withholds the invalidate acknowledge of a
       lockstep entry at START or on a change from split mode, so the
       block escalates with cause 11 and source 7, STATUS[1:0] shows mode 1,
       MODE_BUSY falls, RUNNING shows
       whether the cores had been released, MODE and SKEW writes only
       store their value, START is ignored, STATUS[1:0] still shows mode 1
       after those writes, ERR_CLR and CNT_CLR leave
       ESCALATED and the fault pair, and a reset clears the escalation.
       The lockstep monitor checks the escalation halt (section 1).
     - Exists.
   * - Atomics without an exclusive monitor in lockstep
     - LockNoMonitor: the atomics program in mode 1, each AMO and SC ending
       in a plain write
     - Exists
   * - Store runs and triggers
     - StoreRuns: runs of 1 to 8 stores in their own 64-byte blocks between
       write fences in mode 1, each written as one burst of its length, the
       run of 8 written before its fence with STORE_THRESH 8, a store
       written before the fence that follows an interrupt, and the last
       epoch closed by the lockstep exit
     - Exists
   * - Forwarding and SC failure in lockstep
     - ForwardedLoads: loads held entirely in the store buffer, from one
       and from four stores, answered with no AXI read, and a load merged
       from two stores and memory. ScFailure: SC after a successful SC, on
       another word and after a failed SC, each failing with no AXI access.
     - Exists
   * - Outstanding transactions
     - Outstanding: split mode with responses 300 cycles late and a slave
       that accepts more than 16 transactions. 16 writes at the peak on
       each data master, none above 16, and reads up to the core ports'
       8 data requests and 4 fetches.
     - Exists
   * - Escalation by injection
     - SelfTestFailure (comparator field differences held at zero during
       the self-test), StoreBufferEcc (double error in a buffered byte read
       by a later load) and ShadowPoison (double error in an unused shadow
       entry), each with the fault pair, ERR_INFO cause and source, both
       cores halted and no unverified store on AXI
     - Exists
   * - Acknowledge timeout
     - AckTimeout: core 1 withholds the halt acknowledge of the entry to
       mode 1 and of the exit from it, escalation with cause 11 once
       ACK_TIMEOUT cycles have passed from core 1's own halt_req, STATUS[1:0]
       left at the start mode (0 at the entry, 1 at the exit), and the
       escalation halt checked by the lockstep monitor (section 1)
     - Exists
   * - Escalation in a mode change
     - ChangeEscalation and SwitchBoundaryEscalation (section 2.16): an
       escalation during an entry to mode 2, a pending switch between
       modes 1 and 2, and an exit from mode 2, with STATUS, the error log,
       the restore ports and a reset after it
     - Exists, passes
   * - Rollback
     - RollbackMismatch, RollbackReplay and RollbackSeries (section 2.6),
       the counterexample tests (section 2.4) and the rollback tests
       (section 2.8): one-shot faults in requests and records, restored
       state and memory against Spike, recovery time. Shadow entries are
       upset by the ECC tests (section 2.9) and the injection campaign
       (section 2.11).
     - Exists, passes
   * - Retry and escalation
     - RetryLimit: a fault after every resume, escalation after exactly
       RETRY_LIMIT rollbacks (1 and 2) with cause 12 in ERR_INFO and two
       errors in ERR_COUNT. TransientsRecover: three faults at RETRY_LIMIT 1,
       each after progress, all recovered
     - Exists, passes
   * - Drain points and replay
     - Device loads, atomics and fences with a mismatch at each step, device
       read counts. RollbackReplay covers a re-executed device load that
       differs from its replay entry, RB-3, RB-4, RB-8 and DeviceReadReplay
       a fault at a device load or AMO on the bus or completed.
     - Exists for device loads and AMOs, which pass. Fences and LR/SC are
       rolled back over in atomic-epochs (section 2.10), RollbackStalls
       (section 2.13) and PolicyReplay (section 2.9), which pass, but not
       with a mismatch at each step. ReservationAfterRollback (section 2.9)
       rolls back between an LR and its SC.
   * - Second fault and reset in a rollback
     - SecondFault: an invalidate acknowledge withheld during the restore,
       and a second mismatch after the resume. ResetInRollback: reset in
       each step of a rollback, then an APB access in the first cycle after
       reset and a clean run in mode 2 (section 2.8)
     - Exists, passes
   * - Counters after rollback
     - mcycle and minstret equal in both cores after a rollback, and
       minstret equal to Spike's when the discarded epoch holds a trap and a
       write to minstret. Every rollback test checks the first part and
       minstret against the instret mirror, and the tests of sections 2.4
       and 2.8 also mcycle against the cycles since lockstep entry.
       trap-counters (section 2.10) rolls back over an epoch with two traps
       and writes of minstret and mcycle.
     - Exists, passes
   * - Fetch mismatch beside a data request
     - FetchBesideData: mode 1, the trailing core drops its fetch valid in
       a cycle with an equal data request, ERR_INFO cause 1 with
       FLD_FETCH_VLD. SG-4-mismatch checks the same with a spurious fetch
       and passes.
     - Exists, passes
   * - Injection campaign
     - InjectCampaign: single transient faults in mode 2 on records, data
       and fetch requests, shadow entries, store-buffer code words and undo
       words, each classified against Spike (section 2.11)
     - Exists, passes
   * - Error-free rollback mode
     - RollbackTargets: every program at skews 1 and 4 in mode 2 with no
       fault, at full rate and with backpressure, with the stall and
       undo-bank figures of section 5
     - Exists. The store_loop runs with backpressure at skews 1 and 4 are
       above 3% and are marked as expected failures (Known Issues, section
       2). The full-rate runs, which give the target figure, pass.
   * - Request latency
     - SplitLatency and LockLatency: the device, atomics, load_path and
       drain_epochs programs in split mode and modes 1 and 2 with ARREADY
       never stalled. The shortest port-to-AR count of every split-mode
       request kind and of the lockstep normal load and fetch is checked
       against the interface, section 6.5, and the lockstep normal load and
       fetch against their bounds of 4 and 2 cycles. Each lockstep device
       load, AMO and LR is sorted by what the ports show at its handshake.
       With no instruction retired since the last drain point or device
       store, every earlier request answered, every store acknowledged and
       the trailing core past that boundary for 32 cycles, it must take
       exactly its figure. With retired instructions in the open epoch,
       fewer than any policy trigger needs, it must take more than its
       figure, and the interface gives no upper bound. Any other must take
       at least its figure. The drain_epochs runs, at skews 1 and 4,
       must show every kind in both cases, behind a FENCE.I and behind ALU
       instructions and stores.
     - Exists, passes
   * - Lockstep load path
     - LoadPath, ForwardedReadError, RaceBAgainstAr, RaceBAgainstLookup and
       FlushInGap on the load_path program (section 2.14)
     - Exists, passes
   * - Boundary policy in mode 2
     - PolicyDistance, PolicyUtilization, PolicyTriggers, PolicyReplay,
       PolicyRetry and StoreHold (section 2.9)
     - Exists
   * - Reservation, retry count and distance across rollbacks
     - ReservationAfterRollback, RetryClearAtDetection and
       DistanceFromEntry (section 2.9)
     - Exists, passes
   * - ECC in mode 2
     - Single and double upsets in shadow entries, buffered bytes, store
       addresses and undo words, single upsets of each strobe copy, and the
       shadow scrub (section 2.9)
     - Exists, passes
   * - Interrupts in mode 2
     - InterruptBoundaries and InterruptReplay (section 2.9)
     - Exists
   * - Mode 2 corners
     - RollbackEpochs, RollbackStalls, DrainBehindStores and SwitchRollback
       (section 2.13): epochs restored against ROLLBACK_LOG, loads behind
       drain points, a request held through a halt, a drain point compared
       behind a queued store, and a rollback just after a change from mode 1
     - Exists, passes
   * - Acknowledge limit with a held request
     - AckTimeoutHeld (section 2.13): a lockstep exit whose draining halt
       waits on a store held by a full store buffer with no transaction
       outstanding, for longer than ACK_TIMEOUT
     - Exists, passes
   * - Scan test mode
     - SplitTestMode and RollbackTestMode (section 2.13): the same runs with
       ``test_mode_i`` low and high from reset
     - Exists, passes
   * - AXI side toward the SoC
     - AtomicErrorSplit, AtomicErrorLock, DecodeErrorSplit,
       DecodeErrorLock, ReorderedResponsesSplit, ReorderedResponsesLock,
       WriteShapeLock and DeviceReadErrorReplay (section 2.15): error
       responses on atomics, DECERR on fetches and loads, responses
       reordered between IDs, the lockstep store writes, and a device read
       error replayed across a rollback
     - Exists, passes
   * - Lockstep ports at release and detection
     - RegisteredAck, RegisteredAckSplit, ReadyAtDetection and
       DrainAfterDetection (section 2.17): cores that acknowledge from a
       register, RREADY at a rollback's detection, and device loads and
       atomics at detection
     - Exists, passes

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
     - Exists in mode 1 (MismatchThenWriteError, SLVERR and DECERR) and in
       mode 2 with the SLVERR in the rollback's halt
       (MismatchDrainWriteError), which passes
   * - A fault in an epoch that holds a device read
     - Device read once, replayed value returned, interrupt held until the
       replayed load completes
     - DeviceReadReplay, passes
   * - An ECC error in an undo bank during restore
     - Single error corrected, double error escalates
     - Unit test in ``dv/unit/checkpoint``. At the top level UndoEcc through
       the undo-word site of section 2.7, single and double errors, and
       EccUndoSingle and EccUndoDouble (section 2.9), which all pass
   * - An interrupt arriving in the boundary cycle
     - Both cores take it on the same instruction
     - Exists in mode 1 (InterruptAtBoundary) and mode 2
       (InterruptBoundaryRollback, and InterruptBoundaries across rollbacks).
       The core models take no interrupt, so the check is
       the retirement count at which each core first sees every irq_o
       change.
   * - A switch from split to lockstep with stores outstanding
     - No store lost, memory against Spike
     - Exists into mode 1 (ModeSwitch). Into mode 2 with a fault in the first
       epochs, SplitToRollback, which passes.
   * - A mismatch while banks are waking
     - No undo word lost, restored state against Spike
     - BanksWaking, passes

2.4 Counterexample Tests
------------------------

Each counterexample of the Murphi models, listed in the Model Checking
document, section 7, gets a directed RTL test with the stimulus and expected
outcome given there, in ``dv/top/test_counterexamples.py``, with the
expectations the interface supports where the two differ. RB-4 and SG-4 run
as two cases each, one per part, RB-10 as five and RB-11 as one sweep of
thirteen runs. Every case passes, and every rollback in them is held to the
checks of section 2.8.

.. list-table:: Counterexample tests
   :header-rows: 1
   :widths: 12 64 24

   * - Trace
     - Stimulus in short
     - Status
   * - RB-1
     - Fetch fault before the trailing core presents the closed epoch's store
     - Passes
   * - RB-2
     - Fetch mismatch while a slow normal load is outstanding
     - Passes
   * - RB-3
     - Fault in a device-load epoch, interrupt raised during the rollback
     - Passes
   * - RB-4
     - Fetch mismatch while a device load (RB-4-device) or an AMO write
       (RB-4-amo) waits on AXI
     - Passes
   * - RB-5
     - Lockstep exit while a device load waits on a slow slave
     - Passes
   * - RB-6
     - Lockstep exit while a device load waits, then a fetch mismatch, since
       no CRC can mismatch while a drain point waits for older epochs
     - Passes
   * - RB-7
     - Short epochs with one store each, a rollback, slots reopened at once
     - Passes
   * - RB-8
     - Fault after a device read, lockstep exit in the cycle after the resume
     - Passes
   * - RB-9
     - Rollback to an epoch that starts with a store, shortest restore walk
     - Passes
   * - RB-10
     - Rollback to an epoch that starts with a normal load, memory answering
       in one cycle. A lockstep exit written during the rollback at skews 1
       to 4 (RB-10-skew1 to RB-10-skew4), and at skew 4 one written in the
       cycle in which the load's data reaches the leading core (RB-10-load)
     - Passes
   * - RB-11
     - Fetch mismatch 3 to 15 cycles after the leading core completes an
       epoch with stores, one run per cycle at skew 4
     - Passes
   * - SG-1
     - Mismatch in the cycle of the bottom epoch's last store compare
     - Passes
   * - SG-2
     - Verified store held by a slow B, rollback, reopened wrap bit, SLVERR
     - Passes
   * - SG-3
     - Run of stores at the largest threshold with a slow trailing core
     - Passes
   * - SG-4
     - Stores at a threshold of 1 in mode 2: the hold stalls the port, at most
       66 stores without a B response, epochs of at most St + 16 stores. A
       mismatch with a store in mode 1: no younger store written
     - Passes
   * - SG-5
     - SLVERR at an AMO's exclusive read, which shows every older epoch
       verified, with verified stores waiting in the buffer: exactly the
       stores older than the AMO written
     - Passes

RB-10 uses the ``stores`` program with DIST_MIN 29 and DIST_MAX 58, so the
policy model places a boundary ahead of a load from RAM at step 261, and a
record fault on the trailing core in that epoch makes it the restore target.
From the halt on, set 0 answers fetches and loads after one cycle without
stalls. The case the model found cannot be formed at the ports. The leading
core's I-cache is cleared by the invalidate, and its first fetch beat after
the resume arrives 7 cycles later, so no response reaches it before the
trailing core resumes, even at skew 4. With the exit written during the
rollback, the draining halt reaches the leading core in the cycle after its
resume, both cores stop at the load's count before issuing it, and the exit
completes. RB-10-load writes MODE in the cycle in which the re-executed load's
data reaches the leading core. The draining halt then reaches the leading core
in the cycle in which the same data reaches the trailing core through the
delay line, and both cores stop at step 263, two steps past the load. Every
part checks that the responses between the two resumes (none in these runs)
reach the trailing core SKEW cycles later, the restored count against the
policy model, one stop count for both cores, the exit sequence and both sets
against Spike after the split.

RB-11 uses the ``stores`` program with DIST_MIN 24 and DIST_MAX 48 and takes
the policy model's epoch E [288, 312), whose last store is 11 steps before its
end, so its trailing CRC compare completes last. A spurious fetch of the
trailing core is injected 3 to 15 cycles after the leading core completes E,
one run per cycle, and the detection cycle is taken as the cycle before
``halt_req`` rises. Each run must restore to the start of E or, when E
verified by the cycle after detection, to the start of the epoch after it,
must write no store at or past the restored count before the resume, and must
write every store exactly once and in order. Across the sweep, E must be the
target for every detection before one cycle and verified for every detection
from it on, and both outcomes must occur. The cycle in which E verifies is not
visible at the ports, so the sweep shows that the rule is applied at one
cycle, not that this cycle is the one after detection. At skew 4 E verifies
for detections 14 or more cycles after the leading core completed it.

The rule of the interface, section 5.7, for the stores still written after
an escalation is tested by ``test_escalation_backlog`` in the same file on
the ``backlog`` program. Its burst of 72 stores fills the store buffer while
every B response is held, a register-only gap then closes two epochs without
stores, and three spaced stores close one epoch each before a dense tail
stops retirement. The policy model, at DIST_MIN 16 with the marks out of
reach, gives these as epochs 7 (the burst's last twelve stores), 8 and 9
(the gap) and 10 to 12. Once the leading core has waited 40 cycles for its
store queue, the B responses are released and the waiting stores are
presented one per cycle, so epochs 10 to 12 meet their verify condition
while they wait behind epochs 8 and 9. The test runs as two sweeps of 14
runs, one run per cycle. In mode 1 a spurious fetch of the trailing core
escalates 10 to 23 cycles after the release. In mode 2 the held write that
carries store 32 is answered SLVERR, which escalates at once, and its B
handshake is kept back until 11 to 24 cycles after the release. The writes
behind it wait for it, because the B responses of one ID are ordered. Each
window reaches four cycles either side of the offsets at which epochs 7 to
12 were first written.

Each run must write whole epochs of the model, in order and once, and the
youngest epoch written must have been completed by the trailing core, and
its last store presented by both cores, no later than the cycle after
detection. Detection is taken as the cycle before ``halt_req`` rises, as for
a rollback. The interface gives no separate timing for the escalation halt,
and a halt that came later would only make the check more lenient. An epoch
is written for a detection cycle exactly when it verified by the cycle
after, so the runs that did and did not write an epoch bound its verify
cycle. Across a sweep the stores written must not shrink as detection moves
later, and two epochs k apart in the model's list must be able to verify at
least k cycles apart within their bounds, because epochs verify in order and
at most one per cycle. A sweep that bounds the verify cycle of fewer than
two epochs with stores fails, because its check would then compare nothing.
In both sweeps (``make test``) the trailing core presents the last store of
epoch 7 16 cycles after the release and those of epochs 10, 11 and 12 in the
three cycles after it. Epoch 7 verifies 20 cycles after the release and
epochs 10, 11 and 12 23, 24 and 25 cycles after it, so epochs 8 and 9 verify
in the two cycles between and epochs 10 to 12 each wait two cycles behind
them. Each of these cycles is bounded exactly by two neighbouring runs of
each sweep. A design that wrote every epoch that had met the condition by
detection would write epoch 10 for a detection two cycles earlier and fail
both sweeps.

2.5 Random Programs
-------------------

The generator writes a bare-metal assembly program from a seed. Its
accesses fall on a 128-byte RAM area, in which two to five hot doublewords
take most of the traffic, and on a 64-byte window of the device range, so
requests keep meeting on one address. Spike runs the program for the
expected trace, the core models check every load, AMO and SC value, and the
scoreboards check the store stream, the final memory and device image and
the device read counts. The program ends by folding every doubleword of the
area and the window into a checksum, which it stores in its own result
word. The groups the generator draws from are listed in the table.

.. list-table:: Random program groups
   :header-rows: 1
   :widths: 26 74

   * - Group
     - Content
   * - Loads and stores
     - Byte to doubleword accesses, signed and unsigned, naturally aligned,
       FP loads and stores among them
   * - Forwarding
     - A store followed at once by loads of its word, covering the stored
       bytes fully, partly or not at all
   * - Byte merge
     - Two to five narrow stores into one word, then a doubleword load
   * - Device
     - Device stores and loads of every size, often a load of the address
       just stored
   * - AMO
     - Every AMO operation, word and doubleword, every aq and rl
       combination, behind stores to its own word and to others
   * - LR and SC
     - LR and SC on one address with loads, ALU operations and stores to
       other words between them, SC to another address, SC with no
       reservation
   * - Device atomic
     - An AMO, or an LR and SC, on the device window, behind device stores
       to its word
   * - Fences
     - Twelve FENCE forms and FENCE.I after loads and stores
   * - Store run
     - 40 to 140 stores without a drain point, either ascending doublewords
       (bursts) or scattered sizes, which fill the store buffer
   * - Loop and branch
     - Counted loops over rotating words, data-dependent forward branches
   * - Code patch
     - A new instruction stored into a patch area, FENCE.I, then a call
       into it

Every program starts with a store run. The number of groups after it (80)
and the longest store run (140) are settings of the generator
(``KUN_GROUPS`` and ``KUN_RUN_LIMIT`` in the tests). The AXI backpressure (5%
to 70% per channel) and whether the slave has an exclusive monitor (three
seeds in four) are drawn from the program seed. In mode 1 a quarter of the
seeds keep the reset values of the policy registers and the rest draw DIST_MIN,
DIST_MAX, STORE_THRESH, STORE_AGE and UTIL_MARKS from their legal ranges.

Three cases are left out because Spike is not a reference for them. A store
to the reserved doubleword between LR and SC clears the slave's exclusive
monitor, and an AMO between them takes over the monitor of ID 1000, so the SC
may fail where Spike succeeds. An SC whose size differs from its LR fails in
the block and succeeds in Spike.

``make test`` runs the split pairs 1-2 and 3-4, the lockstep seeds 21 to 24
(one per skew), seed 2 cut to its first store run and the short-run seed 31.
``make test-random`` runs every fixed seed, and ``make test-random
RANDOM_SEEDS=n`` (``KUN_RANDOM_SEEDS`` in the tests) adds n
lockstep seeds from ``KUN_RANDOM_BASE`` (1000 by default) on, the skew
cycling through 1 to 4, and n split pairs from twice that base on.
``gen_random.py SEED`` writes one program, and ``build.py --random SEED``
also builds it and runs Spike.

The runs recorded with the generator as committed are given in the table.
They were made by pytest on ``dv/top/test_random.py``, the added seeds with
``KUN_RANDOM_SEEDS`` and ``KUN_RANDOM_BASE`` as ``make test-random`` passes
them, on an earlier RTL. Every lockstep failure among them was one of the
two store-buffer faults that the Design Review, section 4, gives with their
fixes. Split mode showed no failure. No random run is marked as an expected
failure now, and the eight fixed seeds of ``make test`` pass.

.. list-table:: Random program runs
   :header-rows: 1
   :widths: 44 56

   * - Run
     - Result
   * - ``test_random.py``: 5 split pairs and 14 lockstep runs
     - 11 pass and 8 fail on the store-buffer faults, 338 s of CPU time
       (152 s wall time on 8 threads of a machine shared with other work)
   * - Lockstep seeds 1000 to 1059, skews 1 to 4
     - 44 pass, 16 fail on ``verified_run_from_head``
   * - Lockstep seeds 1100 to 1119, skews 1 to 4, store runs of at most 50
     - 20 pass
   * - Split pairs of seeds 2000 to 2039
     - 20 pass

2.6 Rollback Tests
------------------

``dv/top/test_rollback.py`` runs the directed mismatches of mode 2. Each run
starts lockstep with rollback from START, arms one-shot faults on the
trailing core and runs the program to its end. The cases are listed in the
table. ``fetch_addr``, ``addr``, ``crc_wdata`` and ``watchdog`` run at skews 1
to 4 in ``make test``, the replay case at skews 1 and 4 and every other case at
one skew, 33 runs in all, which ``make test-top`` runs as well. ``make
test-rollback`` runs every case at every skew, 80 runs. Its last run passed,
and its worst and mean recovery times are given in the release status table
of the README.

.. list-table:: Directed mismatches in mode 2
   :header-rows: 1
   :widths: 22 18 60

   * - Case
     - Cause
     - Fault
   * - ``fetch_id``, ``fetch_addr``, ``fetch_valid``
     - 1
     - One fetch request field, or its valid dropped for a cycle
   * - ``op``, ``id``, ``addr``, ``size``, ``data``, ``store_data``,
       ``amo``, ``order_fence``, ``order_amo``, ``pc``, ``valid``
     - 2
     - One data request field of a load, store, AMO or fence, or the valid
       of a load dropped for a cycle
   * - ``crc_wdata``, ``crc_pc``, ``crc_dest``
     - 3
     - One bit of one record field, ``crc_dest`` after the first drain
       point so verified stores drain during the rollback
   * - ``watchdog``
     - 4
     - Records withheld from one step until the halt, with CRC_WATCHDOG 128
   * - RollbackReplay
     - 5
     - A record fault on a device load rolls back its epoch, then both
       cores present it again with another address. ERR_INFO is cleared
       after the first rollback. Two rollbacks, the third execution answered
       from the replay buffer, one device read
   * - RollbackSeries
     - 2, 3, 1
     - Three faults in one run with progress between them

Each run must end with the fault pair at 01, CNT_ESCALATE 0, CNT_ROLLBACK equal
to the rollbacks seen at the ports, the expected cause and field in ERR_INFO
(and the source unit, except for cause 5, whose unit the specification does
not name), both cores resumed at the same steps, every load value and
restored register as Spike gives it, the store invariants of section 4, and
the memory image, device image and device reads of Spike.

The recovery time of each rollback is measured from the detection cycle to the
first cycle in which the leading core presents a fetch request after its
resume, which must be to the line of the restored PC. Detection is not visible
at the ports, so it is taken as the cycle before ``halt_req`` rises, as the
interface specification, section 10, places the halt. The cycles from the one
after ``halt_req`` rises to the first restore event in which AXI set 0 owes a
read or an atomic's write response are subtracted. A rollback over 200 cycles fails its
run. Each run logs the worst and mean, and the last test writes one row per
run and one for the whole pytest run to ``build/top/recovery.txt``.

2.7 Injection Sites
-------------------

Faults are injected by writing internal state through the simulator. The
arrays in the table are public for this. The undo paths are given for slot
*s* (0 to 7) and retirement lane *l* (0 or 1), and store-buffer entry *e* is
0 to 63. Every array is one packed vector with word 0 in the low bits.

.. list-table:: Injection sites
   :header-rows: 1
   :widths: 30 70

   * - Site
     - Path below ``kun_dcls_top`` and layout
   * - Undo word
     - ``u_checkpoint.u_banks.g_slot[s].g_lane[l].u_ram.g_flop.mem_q``, 96
       words of 72 bits. The saved code word of shadow entry *k* is bits
       [72\ *k*\ +71:72\ *k*\ ], written while the slot is live and
       read by the restore walk. The path exists only without
       ``KUN_SRAM_MACRO``.
   * - Shadow entry
     - ``u_shadow.g_slice[j].u_array.entry_q`` for column slice *j* (0 to
       2), 95 parts of 24 bits. Bit *b* of the 72-bit code word of entry *k*
       is bit 24\ *k* + (*b* mod 24) of slice *b* div 24. Listed CSR *n* is
       entry 63 + *n*. The tests read and flip whole entries through
       ``ShadowWords`` in ``dv/tb/shadow_words.py``.
   * - Store-buffer address
     - ``u_store_buffer.addr_code_q``, 64 (44,37) code words, entry *e* at
       bits [44\ *e*\ +43:44\ *e*\ ].
   * - Store-buffer byte lane
     - ``u_store_buffer.lane_code_q``, 64 entries of eight (13,8) code words,
       lane *b* of entry *e* at bits [104\ *e* + 13\ *b*\ +12:104\ *e* + 13\ *b*\ ].
   * - Store-buffer strobe copy
     - ``u_store_buffer.strb_q``, 64 entries of three copies of eight
       strobes, strobe *b* of copy *c* of entry *e* at bit
       24\ *e* + 8\ *c* + *b*.

2.8 Rollback Corner Tests
-------------------------

The corner, retry and reset tests of the rollback run in mode 2 from
``dv/top/test_rollback_corners.py``. Each recovered run ends with the
program's memory image, store stream and device reads against Spike, every
load value checked by the core models, and the fault pair at 01 throughout.
Each run that escalates ends with the fault pair held at 10 and the cause in
ERR_INFO, both cores held halted and never resumed, and the stores on AXI a
prefix of the program's, between the stores surely verified and those that
can have verified. These tests and the counterexample tests check every
rollback with the rollback monitor and the core models (section 1) and add
the checks of the table from the rollback watcher.

.. list-table:: Rollback watcher checks
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Restore traffic
     - The writes, ``pc_load`` and ``inv_req`` of each rollback the same to
       both cores in the same cycles. A lockstep exit, which loads a
       different PC into each core, is left out.
   * - Ready outputs
     - The leading core's ``dreq_ready_o`` and ``freq_ready_o`` low from the
       cycle after its halt for a rollback until its ``halt_ack_i``
   * - mcycle
     - The cycle of its write since the leading core's resume at lockstep
       entry, less the cycles with that core's ``halt_req`` high, to the
       same count without the halts, each bound widened by 8 cycles
   * - Store writes
     - Each after the trailing core presented the store, and no store
       presented again after its write, up to a lockstep exit

Runs whose stimulus does not rest on the memory latency use 10 cycles rather
than 40 to keep the per-landing time down.

The cases of ``dv/top/test_rollback_corners.py`` are given in the table.
``KUN_CORNER_SWEEP=n`` repeats each on n more seeds with the skew cycling
through 1 to 4 and memory latency 40. Every case passes.

.. list-table:: Rollback test cases
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Stimulus
   * - drain-slverr
     - Verified stores held on B, a data mismatch, SLVERR in the rollback's
       halt
   * - device-replay
     - CRC fault on a device load after its read, timer interrupt during the
       restore writes
   * - undo-ecc-single, -double
     - Single or double error in every undo word of every slot and lane at
       the rollback's halt, through the site of section 2.7
   * - irq-boundary
     - irq0_i changes aimed at distance boundaries every 16 instructions
   * - split-to-rollback
     - Split to mode 2 with writes outstanding, CRC fault in the first epochs
   * - banks-waking
     - Boundaries every 4 instructions, B held until two banks are in
       retention, then a fetch mismatch
   * - retry-limit-1, -2
     - Spurious trailing-core fetch a third into the program and two cycles
       after every resume of the trailing core
   * - transients-recover
     - Three fetch mismatches at RETRY_LIMIT 1, each after two epochs have
       verified since the last resume
   * - second-in-restore, second-after-resume
     - The trailing core's ``inv_ack_i`` withheld during the restore, with
       ACK_TIMEOUT 100, or a second fetch mismatch three cycles after the
       trailing core's resume
   * - reset-halt, -quiesce, -restore, -invalidate, -resume
     - Reset three cycles after the halt, in the quiesce with reads
       outstanding, after ten restore writes, between ``inv_req`` and
       ``inv_ack_i``, or between the two cores' resumes

The undo words are reached by the path and word layout of the undo-word
site of section 2.7, with ``{bank}`` and ``{lane}`` in place of the slot and
retirement lane, held in ``dv/tb/rollback_corners.py`` or given in
``KUN_UNDO_PATH``.

2.9 Policy, ECC and Interrupt Tests
-----------------------------------

The tests of ``dv/top/test_policy.py`` and ``dv/top/test_ecc.py`` run in mode
2 from START, ModeChanges from mode 1, on the programs ``policy`` (a
register-only loop of 958 instructions), ``policy_util`` (80 stores, then the
loop), ``policy_triggers`` (one stretch per trigger between fences),
``atomics``, ``cover`` and ``device_drop`` (a device store after a full fence,
and another behind an eight-store burst into one block). Each run that
recovers is held to the checks of RollbackTest (section 2.6), and each that
escalates to those of the escalation by injection (section 2.2).

Boundaries are not visible at the ports, so the policy is seen through
rollbacks. A record fault on the trailing core makes the epoch that holds its
step fail the signature compare when that epoch closes, and with every older
epoch verified the rollback restores that epoch's start. Each such rollback
shows one boundary exactly, as the restored retirement count, and the end of
the same epoch to within 64 instructions, the testbench's bound on what the
trailing core completes between that end and its halt, which the interface
does not bound. ERR_INFO[11:8], read in the rollback's
halt and then cleared, names the epoch, so the number of epochs between two
rollbacks is seen modulo 16. CNT_EPOCHS at the end counts every epoch of the
surviving timeline. Each of these is compared with the policy model
(section 1). A boundary that is misplaced and then corrected before the next
rollback shifts no identifier and no count, and is not seen. Faults of one run
are at least 48 instructions apart, so each rollback is over before the next
fault's step is reached.

The policy tests are given in the table.

.. list-table:: Policy tests
   :header-rows: 1
   :widths: 20 30 50

   * - Test
     - Registers
     - Shows
   * - PolicyDistance
     - DIST_MIN 24, DIST_MAX 192, MARK1 3, MARK2 5
     - An epoch of DIST_MIN before MARK1, of DIST_MAX/2 after it, of
       DIST_MAX after MARK2 following the climb back from a rollback, and the
       post-rollback boundary one count after a restore
   * - PolicyUtilization
     - DIST_MIN 48, DIST_MAX 512, marks out of reach, UTIL_MARKS 1 slot and
       8 entries (``KUN_UTIL=raise``) or 8 and 64 (``control``), B responses
       80 cycles late
     - An epoch of exactly DIST_MAX/2 in the loop while the burst's stores
       wait, whose start depends on when they are taken and is only logged,
       or the model's epoch of DIST_MIN
   * - PolicyTriggers
     - DIST_MIN and DIST_MAX 1024, STORE_THRESH 4, STORE_AGE 64
     - The epochs opened before and after a fence, before and after a device
       store, by a device load, the fourth store, the store age and an
       interrupt's trap record. The store age boundary must follow the
       store's record by STORE_AGE cycles, less one and up to 8 more.
   * - PolicyReplay
     - CRC_WATCHDOG 128
     - An AMO and an SC answered from the replay buffer, an AMO abandoned
       before its access and issued again, a watchdog and a fetch mismatch
   * - PolicyRetry
     - Reset values
     - RETRY_LIMIT rollbacks to the model's counts, then cause 12 from the
       rollback sequencer
   * - ModeChanges
     - DIST_MIN and DIST_MAX 32
     - Mode 1 to 2 and back in STATUS, a rollback in mode 2
   * - StoreHold
     - STORE_THRESH 1, B responses 120 cycles late
     - The store hold, a full buffer and mode changes with stores held, for
       the stall cover points

The ECC tests, with two other escalations of a rollback, are given in the
table. The store-buffer address and strobe upsets are written at the sites of
section 2.7 (``KUN_SB_ADDR_PATH`` and ``KUN_SB_STROBE_PATH`` can name others).
Corrected upsets must be counted in CNT_ECC, logged nowhere, and leave the
load values, restored registers and memory equal to Spike's. No test upsets
two strobe copies of one byte, because the interface gives no outcome for it.

.. list-table:: ECC and escalation tests
   :header-rows: 1
   :widths: 24 40 36

   * - Test
     - Upset
     - Outcome
   * - EccShadowSingle
     - One bit of s0's shadow entry, then a rollback
     - Corrected, ERR_INFO holds the mismatch only
   * - EccScrub
     - One bit of mseccfg's entry, then, once CNT_ECC has counted it and the
       word reads back repaired, another bit of the same word
     - Both corrected by the scrub, no escalation
   * - EccBufferSingle
     - One bit of a buffered byte that a later load reads
     - Corrected on the forward and the drain
   * - EccUndoSingle
     - One bit of a1's undo word in every slot and lane at the halt
     - Corrected by the restore walk
   * - EccBufferDouble, EccShadowDouble
     - Two bits
     - Escalation with cause 7 or 9, no rollback
   * - EccUndoDouble
     - Two bits of a1's undo word at the halt, ERR_CLR in the halt
     - Escalation with cause 8 from the checkpoint unit during the restore,
       no restore write, ``pc_load`` or resume after it
   * - EccAddressSingle
     - One bit of the address code word of a buffered store that a later
       load reads
     - Corrected, the load still forwarded from the entry
   * - EccStrobeSingle (copies 0 to 2)
     - One copy of the strobe of byte 0 of a buffered store, each copy in
       its own run
     - Outvoted, the store and the loads as in Spike. CNT_ECC need not
       count it, because a vote is not an ECC correction.
   * - EccAddressDouble
     - Two bits of the address code word
     - Escalation with cause 7, no rollback
   * - WriteErrorRollback
     - SLVERR on the write of the fifth store of a burst
     - Escalation with cause 10 and source 4, no rollback, STATUS.BUS_ERR,
       the stores of the failed write left out of memory
   * - AckTimeoutRollback
     - The trailing core never acknowledges a rollback's halt, ACK_TIMEOUT
       100, ERR_CLR in the halt
     - Escalation with cause 11 and source 7, no restore write,
       ``pc_load`` or resume
   * - DeviceStoreAlone, DeviceStoreBehindBurst
     - Two bits of the first written byte lane of a device store's entry as
       the entry is written, the store alone or behind a burst whose write
       response comes 200 cycles late
     - Escalation with cause 7, no rollback, no AW, W or AR on the device
       range after the upset, the older stores written in order and no
       younger one

The interrupt tests are given in the table. The core models take no
interrupt, so each core's retirement count when it first sees an irq_o change
stands for the instruction it would take it on.

.. list-table:: Interrupt tests
   :header-rows: 1
   :widths: 24 40 36

   * - Test
     - Stimulus
     - Check
   * - InterruptBoundaries
     - irq0_i changes aimed at the model's boundaries during the rollbacks
       of PolicyDistance, and one in each rollback's halt
     - Every change at the same count on both cores, SKEW cycles apart, one
       within a cycle of a boundary
   * - InterruptReplay
     - irq0_i raised two cycles after the resume while a device load's
       replay entry is pending
     - irq_o 0 until the replayed load completes, then the same count on
       both cores

The tests of ``dv/top/test_rollback_fixes.py`` check three rules that hold
across rollbacks in mode 2: the reservation cleared by a rollback (Interface,
section 6.3), the retry count cleared by a verify in the detection cycle
(section 5.8), and the lockstep entry counted as the first checkpoint of the
adaptive distance. Each runs once in ``make test``, on the seed and skew
named in the test file, and is given in the table.

.. list-table:: Rollback rule tests
   :header-rows: 1
   :widths: 24 40 36

   * - Test
     - Stimulus
     - Check
   * - ReservationAfterRollback
     - ``reservation``: an LR that completes and whose epoch verifies, then
       a record fault on the trailing core four instructions later, so the
       rollback restores the boundary just after the LR. The core models
       expect the re-executed SC to fail.
     - The SC answered 1 with no AXI access, the reserved word as the LR
       read it, and every other value, the store stream and memory against
       Spike without the SC's write
   * - RetryClearAtDetection
     - ``policy`` with DIST_MIN 6. Three rollbacks to one step without
       progress, then a spurious trailing fetch moved a cycle per try until
       a detection falls in the cycle in which the second epoch after the
       resume verifies. RETRY_LIMIT is then set to 2.
     - That rollback passes with no assertion, one more rollback follows,
       and the next mismatch escalates with cause 12 from the rollback
       sequencer, so the counter stood at 1
   * - DistanceFromEntry
     - ``policy`` from START in mode 2 with DIST_MIN 26, DIST_MAX 62,
       MARK1 1 and MARK2 3, and a record fault on step 100
     - Epochs of 31, 31 and 62 instructions in the policy model, the
       rollback restoring count 62, and CNT_EPOCHS against the model

2.10 Rollback Gap Tests
-----------------------

The tests of ``dv/top/test_rollback_gaps.py`` cover a switch from mode 1 to
mode 2 under traffic and rollbacks over drain points, traps and counter
writes. The program ``rollback_gaps`` holds a FENCE, an LR/SC pair and an
AMO, then two traps (an ecall and a write of mhartid) taken by its own
handler and writes of minstret and mcycle, alone between two fences. Its
labels place the faults. Each run that recovers is held to the checks of
section 2.8, and the one that escalates to the escalation checks of the same
section, with memory built from the writes that were kept.

The cases are given in the table. Each runs once in ``make test``, on the
seed and skew named in the test file. The four took about two CPU minutes
on an earlier RTL.

.. list-table:: Rollback gap cases
   :header-rows: 1
   :widths: 18 42 40

   * - Case
     - Stimulus
     - Check
   * - switch-early
     - ``muldiv`` in mode 1 with distance and store triggers out of reach,
       MODE 2 written a quarter into the program, and a record fault on the
       trailing core's copy of a step the leading core retired before the
       write
     - STATUS mode 1 with MODE_BUSY set until the change, then escalation
       with cause 3 and field 13 after mode 2 is in force, no rollback
   * - switch-late
     - ``muldiv`` in mode 1, MODE 2 written a fifth into the program, a
       trailing-core fetch mismatch once CNT_EPOCHS has grown by 8 after mode
       2 is in force
     - STATUS as above, one rollback to a step after the MODE write, cause 1
       and field 10 in ERR_INFO
   * - atomic-epochs
     - Record faults on the step before the FENCE, then on the SC and the
       AMO after their writes
     - Targets before the FENCE, at the SC and at the AMO, CNT_REPLAY 0, 0
       and 1 at the halts and 2 at the end, exclusive reads and writes per
       address as in Spike's run
   * - trap-counters
     - Record fault after the mcycle write, closed by the second fence
     - Target at the ecall, minstret from the instret mirror, mcycle the
       cycles since the lockstep release within 8 and below the discarded
       write

CNT_EPOCHS growing by 8 from a read taken with mode 2 in force means that
every epoch opened in mode 1 has verified, because at most eight epochs are
live. In switch-early the change took effect about 530 cycles after the write,
at the first boundary that fell due. The four cases pass. The mcycle check
of trap-counters is stricter than the watcher's of section 2.8, which also
accepts a count that stops while the leading core is halted.

No fault of these cases is placed between an LR and its SC, because the
re-executed SC would then fail where Spike's succeeds (Interface, section
6.3). ReservationAfterRollback (section 2.9) makes that case,
with the SC's result given to the core models.

2.11 Injection Campaign
-----------------------

Each run of the campaign (``InjectCampaign`` in ``dv/top/cocotb_inject.py``)
starts one program on both cores in mode 2 and injects single transient
faults drawn from the run's seed. A fault is drawn group first, so that the
six groups of the table below are hit equally often, and then field, core,
lane, entry and bit. It fires once the core it hits (the leading core for
internal state) has reached a random share of the program's steps, after 1
to 63 further cycles. The sites are given in the table.

.. list-table:: Injection sites
   :header-rows: 1
   :widths: 20 40 40

   * - Group
     - Site
     - Fault
   * - Retirement records
     - Every field of ``kun_retire_t``, either core, either lane
     - One bit flipped for one cycle in a lane that holds a record. A valid
       bit can also be raised in an empty lane.
   * - Data requests
     - Every field of ``kun_dreq_t`` and the valid, either core
     - One bit flipped in the first cycle of the next request, or its valid
       dropped for one cycle
   * - Fetch requests
     - ``id``, ``addr`` and the valid, either core
     - One bit of the next fetch flipped, or the valid dropped for one cycle
       of a presented fetch or raised for one cycle with a free identifier
   * - Shadow
     - The shadow-entry site of section 2.7, 95 code words
     - One bit of a random entry
   * - Store buffer
     - The store-buffer address and byte-lane sites of section 2.7
     - One bit of the address, or of a byte lane the store writes, in the
       entry that the leading core's next store takes
   * - Undo words
     - The undo-word site of section 2.7, 8 slots of 2 lanes of 96 code
       words
     - One bit of the next undo word to be written, in any bank and lane

The port faults change only what the core model drives, through its record,
data and fetch hooks, and the model goes on as a healthy core would. The
internal state is written at the sites of section 2.7. The entry that a store
takes is the only one whose
byte code words change within 32 cycles of its presentation, and the store
buffer's code words are given new random contents at every reset so that a
replayed store still changes its entry.

Several faults share a run, and each outcome is classified alone because the
next fault is armed only once the window of the one before has closed. A
window closes at the first of the events below.

* An escalation. The block is then reset, the memories are loaded again and
  the program starts again for the faults left.
* After a rollback, two epochs verified after the resume: the forced epoch
  and one opened after it, which clears the retry counter.
* With no rollback, a rise of CNT_EPOCHS by eight, because at most eight
  epochs are live at the fault, or the answer to a drain point presented
  after the fault. Either proves that the epoch open at the fault has
  verified. An upset store-buffer entry also waits for its store's write,
  and an upset shadow entry or undo word for its word to change, for at
  most 2,000 cycles.
* At the end of the program, 1,000 cycles after the last store has been
  written, longer than the store age limit and the CRC watchdog.

The outcomes are given in the table. The result is every load value and
restored register, checked by the core models, the store stream on AXI set
0 (each store exactly once and in program order), the device reads and the
final memory and device image. Each piece of evidence against Spike goes to
the latest fault that fired before it. A core-model message between a fault
and the halt of its rollback belongs to the discarded epochs and is kept as
a note. The core models check every restore against Spike's state and the
instret mirror, and the rollback monitor of section 2.6 checks each rollback
at the ports. Its sequence errors fail the run. The lockstep monitor's skew
rule is not applied from two cycles before each halt to SKEW + 1 cycles
after it, because the responses in the delay line toward the trailing core
are dropped at detection (Interface, section 9.2). A store written before the
trailing core presented it, or presented again after its write, and a
restore target after the faulty step or before a completed drain point, are
evidence against the fault whose window holds them.

.. list-table:: Injection outcomes
   :header-rows: 1
   :widths: 22 78

   * - Outcome
     - Condition
   * - Recovered
     - CNT_MISMATCH rose, the fault pair stayed 01 and the result is Spike's
   * - Masked
     - No mismatch, the fault pair stayed 01 and the result is Spike's.
       Counted with recovered and reported separately.
   * - Escalated
     - The fault pair rose to 10
   * - Silent corruption
     - The result differs from Spike's, or the program stops retiring, with
       the fault pair at 01

After a rollback between the completion of an LR's read and its SC, the
re-executed SC fails where Spike's succeeded, because the rollback cleared
the reservation and an LR answered from the replay buffer sets none
(Interface, section 6.3). The core models replay Spike's trace and cannot
follow the program's retry. That fault and the later ones up to the next
program start are therefore classified by the ports alone, as escalated when
the fault pair rose to 10, as silent corruption when the program stops
retiring, and otherwise as recovered or masked by CNT_MISMATCH. Evidence
against Spike dated before the failed SC still counts. The results are not
checked against Spike, and each such fault is printed and counted in the
summary.

``test_inject.py`` classifies every fault of its runs that fired and fails
below 99% recovered or masked, on any silent corruption, or on a fault left
with no outcome. It prints every fault that was neither recovered nor masked,
and every fault classified by the ports alone, with its seed, site and
cycle, and one summary line, which it also writes to
``build/top/inject.txt``. An AXI request that the slave models reject inside
a fault's window is kept as a note of that fault.
``KUN_INJECT_ONLY`` runs chosen faults of a run's plan alone, and
``test_inject_case`` keeps such faults as regression tests, each of which
must be recovered or masked. A fault run alone fires at its share of the
program but on another instruction than in the campaign, so a case can
replay every fault of the plan up to its own. A case can also name the cause
(``KUN_INJECT_CAUSE``) that must detect its fault with a rollback. ERR_INFO
is then cleared as the fault fires and read when its window closes. The two
campaigns are given in the table.

.. list-table:: Injection campaigns
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Runs
   * - ``make test``
     - fp, stores, fences and csr at skews 1 to 4 in turn, 48 faults, seeds
       500 to 503
   * - ``make inject``
     - Every program at every skew, 1,088 faults, seeds 5000 to 5063. The
       long programs get fewer faults (lock 2, alu_branch and memcpy 3 per
       run), because a fault that escalates starts the program again. The
       run also fails with fewer than 1,000 faults fired. On the final RTL
       it took 4,167 s of CPU time, seven runs at a time on the idle 8-core
       machine, and its longest run (lock at skew 3) took 354 s.

2.12 Test Sets
--------------

The per-landing set, ``make test``, is every unit test and every top-level
test not marked ``full``. A test is marked ``full`` when it belongs to a sweep
whose fixed subset already runs in the set, when one run takes over a third
of the per-landing test stage, or when it needs the whole set. A per-landing
run prints the tests it leaves out, with their reasons, and writes them to
``build/top/full_only.txt``, so every deselection is shown. Each target fails
on any failing test. The targets and what they run are given in the table.
The number of tests of each target is pytest's collection, which each run
prints at its start, and the counts of the final per-landing run are given
in the release status table of the README.

.. list-table:: Test sets
   :header-rows: 1
   :widths: 26 56 18

   * - Target
     - Runs
     - Where
   * - ``make test-unit``
     - Every unit test in ``dv/unit``, 151 tests
     - CI
   * - ``make test-top-landing``
     - Every top-level test not marked ``full``, and the cover-point merge
       of those runs, 405 tests
     - CI
   * - ``make test-top``
     - Every top-level test and the cover-point merge, 516 tests
     - Outside CI
   * - ``make test-targets``
     - RollbackTargets on every program at skews 1 and 4, at full rate and
       with backpressure (64 runs), SplitTargets on the same 64 seeds, and
       the gating check of the 10 SplitPrograms runs, 138 runs, then the
       target summary with the cross-check table, 139 tests in all
     - Outside CI
   * - ``make test-random``
     - Every fixed random seed, 19 runs, and ``RANDOM_SEEDS`` added seeds
     - Outside CI
   * - ``make test-lockstep``
     - ``test_lockstep.py`` with every program at every skew (56
       LockProgram runs) and its 24 other runs, 80 runs
     - Outside CI
   * - ``make test-rollback``
     - ``test_rollback.py`` with every case at every skew, 80 runs
     - Outside CI
   * - ``make inject``
     - The full injection campaign, 64 runs (section 2.11)
     - Outside CI

The tests that the per-landing set leaves out are given in the table. Each
of them runs in ``make test-top`` as well as in the target named.

.. list-table:: Top-level tests left out of the per-landing set
   :header-rows: 1
   :widths: 40 38 22

   * - Tests
     - Reason
     - Target
   * - ``test_programs.py``: SplitPrograms device-lock, lock-atomics without
       an exclusive monitor and lock-muldiv with refused exclusive writes,
       ResetMidProgram memcpy-lock, and the three gating checks of
       ``test_targets.py`` on the same runs
     - The lock program ran 98,000 to 117,000 cycles in split mode on an
       earlier RTL
     - ``make test-top``
   * - ``test_latency.py``: SplitLatency of the atomics and lock programs
     - The lock program in split mode, about 97,000 cycles on an earlier
       RTL
     - ``make test-top``
   * - ``test_errors.py``: SlowWriteResponses on memcpy with B responses
       200 cycles late
     - About 34,000 cycles on an earlier RTL
     - ``make test-top``
   * - ``test_targets.py``: alu_branch, lock and memcpy at skews 1 and 4
       with backpressure
     - Target sweep, 34,000 to 93,000 cycles a run
     - ``make test-targets``
   * - ``test_targets.py``: the full-rate runs but store_loop at skews 1
       and 4, fences at skew 4, and outstanding and device at skew 1
     - Full-rate target sweep
     - ``make test-targets``
   * - ``test_targets.py``: SplitTargets of every run but store_loop with
       backpressure
     - Split-mode cross-check sweep
     - ``make test-targets``
   * - ``test_random.py``: split pairs 5-6, 7-8 and 9-10, lockstep seeds 25
       to 29 and short-run seeds 32 to 34
     - Random seed sweep
     - ``make test-random``
   * - ``test_lockstep.py``: BracketedDeviceStore
     - 73,000 cycles, the longest directed run
     - ``make test-lockstep``

The per-landing set keeps a fixed part of each sweep. It runs the 13 other
programs of the target sweep at skews 1 and 4 with backpressure, store_loop
and csr among them, and five full-rate runs, so the stall, undo-bank and
gating targets are each measured on every per-landing run, and the recovery time is measured by the 33 rollback runs
and the 48 faults of the injection subset. Skews 1 to 4 and modes 0, 1 and
2 are each run. The lock program runs only outside it.

Every top-level run writes its simulated cycles and its wall and CPU time to
``timing.json`` in its run folder, and each pytest run lists them, longest
first, with the time of the top-level build, in ``build/top/timing.txt``.

``make ci`` runs as one graph of concurrent targets. Lint, elaboration, the
formal runs, the mutants, the unit tests and the per-landing top-level tests
start together, and the coverage merge follows the tests. The top-level
tests build the default and reduced models side by side, and each run
starts as soon as its model is ready. The formal runs, the mutants, lint,
elaboration and the builds run at normal priority, because the sby runs and
the mutants have wall-clock time-outs. The unit tests and the top-level
simulation runs run at nice 10. Each pool starts its longest work first,
by the ``cost`` of each top-level job and by folder for the unit tests.
Make keeps going past a failed target. ``.ci/run`` adds its installation
to the graph (``CI_INSTALL=ci-install``), so the packages go in beside the
formal runs, lint and elaboration, and the mutants and tests wait for it.

The final ``.ci/run`` (``make ci JOBS=8``) on this schedule ran from a fresh
clone with an empty ``HOME`` on the 8-core machine with nothing else
running, and passed. It ran every target above, the seven runs of ``make
formal-ci`` among them. Its time, test counts, mutant results, formal times
and coverage are given in the release status table of the README. It ran on
the RTL before the fixes of the Design Review, section 7.

2.13 Mode 2 Corner Tests
------------------------

The tests of ``dv/top/test_mode2.py`` reach mode 2 cases that the tests
above leave out, the acknowledge limit with a held request, a request that
a core keeps presenting through a rollback's halt, and the scan test mode.
The program ``drain_behind`` runs six rounds of two bursts of 72 stores,
each store in its own 64-byte block so that every B response frees one
store-buffer entry. Between the bursts it presents AMOs with normal loads
behind them, a read-only fence, a device store and load, and a full fence
followed by two more AMOs. The cases are given in the table. Each runs once,
on the seed and skew named in the test file.

.. list-table:: Mode 2 corner cases
   :header-rows: 1
   :widths: 18 42 40

   * - Case
     - Stimulus
     - Check
   * - RollbackEpochs
     - ``policy`` with a boundary every 1, 5, 6 or 8 instructions at skews
       4, 4, 3 and 2 (four runs), and four record faults on the trailing
       core
     - ROLLBACK_LOG read in each rollback's halt, before ERR_CLR: VALID,
       EPOCHS from 1 to 8 and one more than the distance from the target to
       the open epoch, the failing epoch of ERR_INFO among those restored,
       and EPOCHS equal to the policy model's count where the model places
       every boundary up to the halt
   * - RollbackStalls
     - The AMO fault on ``drain_behind`` and the fence fault on ``fences``,
       with ``KUN_PAST_DRAIN``
     - As RollbackMismatch, and some loads presented behind drain points
   * - DrainBehindStores
     - ``drain_behind`` with B responses 150 cycles late, backpressure 0.8,
       ``KUN_HOLD_AT_HALT``, and a store-data fault at seven tenths. When
       the leading core's drain point is taken while more than 64 stores
       have no B response, the slave starts no B response for 8 cycles.
     - A drain point whose trailing copy is taken, and 3 cycles after it,
       while more than 64 stores have no B response, so a store still waits
       in the request queue ahead of the leading copy. CNT_STALL4 above zero
       and a request held through the halt.
   * - SwitchRollback
     - ``muldiv`` in mode 1 with epochs of 128 instructions and 48 stores.
       Each trial waits for CNT_EPOCHS to rise, sets MODE to 2 and reads
       STATUS until the change is in force. BANK_STATE is read once, and
       the trailing core presents a spurious fetch 2 cycles after that
       STATUS read, so the mismatch is detected 7 to 9 cycles after the
       change, after its last epoch of mode 1 has verified and as that
       slot's bank leaves the off state. BANK_STATE is read back to back
       from the halt to the resume.
     - ``bank.at_detection.off`` counted by the collector in some trial,
       else the run fails. No restored slot (from ROLLBACK_LOG) off before
       the halt. The bank of every restored slot active in the last read
       before the first restore write and in every read during the writes,
       no bank off during the writes, and the first write at least 12
       cycles after detection. The restored state against Spike as in
       every rollback.
   * - AckTimeoutHeld
     - ``policy_util`` in mode 1 with ACK_TIMEOUT 48. AWREADY is held low
       from the point where the stores up to the exit, and those taken but
       not sent, number 74, and MODE 0 is written at a third of the
       program.
     - The exit's draining halt waits 400 cycles on the leading core's held
       store, more than ACK_TIMEOUT of them with no transaction outstanding.
       Fault pair 01, the exit completes and both programs end as in Spike.
   * - HeldThroughHalt
     - ``stores`` with ``KUN_FETCH_THROUGH_HALT`` on both cores at skews 1
       and 4, and with ``KUN_DATA_THROUGH_HALT`` at skew 2, RETRY_LIMIT 7,
       and the fetch-address fault of RollbackMismatch. While either core
       has kept no request through a halt, another such fault is placed on
       the trailing core's next fetch after the resume, up to six faults.
       In the fetch runs both cores then prefetch a line in the cycle in
       which their halt is due, from the previous rollback's delay between
       the fault and the halt.
     - Each core keeps a request through some rollback's halt, and every
       kept request is taken before the resume. One rollback per fault and
       no other, fault pair 01, no escalation, and the program's end,
       stores and memory against Spike.
   * - SplitTestMode, RollbackTestMode
     - ``stores`` and ``atomics`` in split mode, and the store-data mismatch
       of RollbackMismatch, each run with ``test_mode_i`` low and high from
       before reset
     - The same memory image, registers, counters and restores in both
       runs apart from CNT_GATED, and CNT_GATED zero with the input high

In the HeldThroughHalt runs, both fetch runs kept a fetch on each core at
the second rollback, and the data run kept a store at the third. Every kept
request was taken in the first cycle with ``halt_ack_i`` high, and each run
passed (``pytest dv/top/test_mode2.py -k HeldThroughHalt``, 12 to 16 s
of wall time per run). A data request pending at the halt rests on the
program's timing, so a change of timing can leave that run without one, and
it then fails as not reached.

Every run of RollbackStalls and DrainBehindStores reads the stall counters
at the end with only mode 2 in force since reset. A mismatch found in
SwitchRollback before the last epoch of mode 1 had verified would escalate
and fail the run. None has, and with seed 127 none did in six trials with
the fetch presented as early as 1 cycle after the STATUS read. With the
fetch at 9 cycles no trial reached ``bank.at_detection.off``, and the run
failed on it as it must. The RollbackEpochs runs restore 4, 5 and 6
epochs at every rollback with DIST 8, 6 and 5, and 7 or 8 with DIST 1, as
ROLLBACK_LOG shows. The policy tests, which read ROLLBACK_LOG in each halt
too, restore 1 to 3. The cover points of mode 2 that these cases add are
given in the table, from the pytest run of section 3.3.

.. list-table:: Cover points reached by the mode 2 corner tests
   :header-rows: 1
   :widths: 36 64

   * - Cover point
     - Run
   * - ``rollback.epochs.4`` to ``.8``
     - RollbackEpochs, and no other run of that pytest run
   * - ``bank.at_detection.off``
     - SwitchRollback, in its first trial, and no other run of that pytest
       run
   * - ``stall.4``
     - DrainBehindStores. SwitchRollback counts cause 4 as well, but mode 1
       was in force since reset there.
   * - ``stall.0``, ``.2``, ``.6``
     - DrainBehindStores and RollbackStalls on ``drain_behind``, beside
       the policy tests
   * - ``stall.1``, ``stall.3``
     - None. No run of that pytest run reads CNT_STALL1 above zero with only
       mode 2 since the last clear, or CNT_STALL3 above zero at all (Known
       Issues, section 4).

2.14 Load Path Tests
--------------------

The tests of ``dv/top/test_loads.py`` check the lockstep load path of the
interface, section 5.5, and the load rows of sections 9.1 and 9.2. They run
the program ``load_path``, which stores a word and loads it at once, fills
the eight load IDs with fully forwarded loads and then presents eight loads
from memory, loads words of which one to four bytes are buffered, and ends
with sixteen races. Each race stores the low half of one word, or in the
second eight races the whole word, in a 64-byte block of its own, and loads
it after two read fences, so that the store reaches AXI around the time the
load is presented. The load path check, the core models against Spike and
the checks of LockProgram or RollbackMismatch apply to every run. The runs
are given in the table. Each uses the seed named in the test file.

.. list-table:: Load path runs
   :header-rows: 1
   :widths: 20 44 36

   * - Test
     - Stimulus
     - Check
   * - LoadPath
     - Mode 1 at read latencies 1, 2 and 3 and skews 1, 2 and 4, with no
       backpressure
     - Every fully forwarded load read on AXI and answered after its R. A
       memory load takes the ID of a fully forwarded load within 4 cycles
       of its response in every run, and gets its own data.
   * - ForwardedReadError
     - The memory answers the read of a fully forwarded load with SLVERR
       (skew 2) or DECERR (skew 4)
     - Both cores get ``err`` with zero data, SKEW cycles apart, and
       take it on that load only. Fault pair 01, no escalation and no
       mismatch.
   * - RaceBAgainstAr
     - Skews 1 and 4. Each race's AR is placed 2 and 1 cycles after, in
       the cycle of, and 1 to 5 cycles before the B of its store, once for
       a half-word and once for a whole-word store. A read accepted up to
       the B handshake returns the memory from before the write.
     - Every race placed as set, each read before the B returning the old
       word, and each load returning the store's bytes
   * - RaceBAgainstLookup
     - Skews 1 and 4, ARREADY never held. The B of each race's store is
       held until the load is taken at the port, and its handshake placed
       2 to 9 cycles after the load's, once for each kind of store.
     - Every B placed as set, and each load returning the store's bytes
   * - FlushInGap
     - Mode 2 at skew 4 and read latencies 1, 2 and 3. The trailing copy of
       the third of three back-to-back loads carries a wrong address. The R
       of the first load's word is held until ``halt_req`` rises and given
       a read latency later. The first load is fully forwarded, except in
       a second run at latency 2, where 2 of its 8 bytes are buffered.
     - The first load's AR before the halt and its R after it, no response
       to it across the rollback, and the re-executed load answered with
       its own read. One rollback, ERR_INFO cause 2 field 4.

2.15 AXI Side Tests
-------------------

The tests of ``dv/top/test_axi_side.py`` check rules of the AXI4 masters
(Interface, sections 6.2 to 6.4, and the device rows of section 9.2) that
the tests above do not reach. The AMO cases fail the first AMO of the
``atomics`` program that stores the value it reads (an ``amomin.d`` that
leaves its word unchanged), so memory ends as Spike has it whether the
write lands or not, and the core models require ``err`` with zero data on
that AMO and then retire it as Spike did. Every run also has the checks of
LockProgram or SplitPrograms, and fails when its stimulus was not applied.
The cases are given in the table. Each runs once, on the seed and skew
named in the test file.

.. list-table:: AXI side cases
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Check
   * - AtomicErrorSplit
     - SLVERR on the exclusive write of the AMO on core 0, DECERR on core
       1, and DECERR on its exclusive read on core 0, in split mode
     - ``err`` on the AMO, one read and one write for a write error, one
       read and no write for a read error. No STATUS.BUS_ERR, BUS_ERR_ADDR
       or bus-error interrupt, ERR_INFO and ERR_COUNT 0, fault pair 01
   * - AtomicErrorLock
     - SLVERR on the write in mode 1, DECERR on the write in mode 2, and
       SLVERR on the read in mode 1
     - The same, with ``err`` to both cores SKEW cycles apart, and no
       mismatch, rollback or escalation
   * - DecodeErrorSplit
     - Every access outside memory answered DECERR: ``traps`` (two load
       access faults) on core 0 and ``fetch_fault`` (one line) on core 1
     - Both programs against Spike, which takes an access fault on each,
       and no STATUS.BUS_ERR
   * - DecodeErrorLock
     - The same memory with ``traps`` in mode 1 and ``fetch_fault`` in
       mode 2
     - The program against Spike and a healthy run
   * - ReorderedResponsesSplit
     - ``atomics`` on both cores, stores answered 200 cycles after AW and
       atomic writes 10 cycles after, the B of the oldest ready write of
       each ID first and every R beat from a random read that is the
       oldest of its ID
     - Both programs against Spike with the split-mode ordering checks of
       the slave, and at least one fetch beat interleaved on each set. The
       split bus issues an atomic only after every older write has its B,
       so no B can pass another here
   * - ReorderedResponsesLock
     - The same slave on set 0 in mode 1 at skew 1 and mode 2 at skew 4
     - The program against Spike, a healthy run, at least one atomic's B
       ahead of an older store write and one fetch beat interleaved
   * - WriteShapeLock
     - ``device`` and ``stores`` in mode 1
     - Every AWID 0 write against the stores it carries: a one-beat write
       with its store's own address, size and strobes, a longer burst with
       AWSIZE 3 from its first store's word, within one 64-byte block, one
       store per ascending word, and no device store in any burst
   * - DeviceReadErrorReplay
     - DeviceReadReplay (section 2.8) with the device load's read answered
       SLVERR (skew 2) or DECERR (skew 4)
     - Both cores get ``err`` on the load at its issue and again from the
       replay buffer after the rollback, one read of the address as in
       Spike, CNT_REPLAY 1, and the interrupt held until the replayed load
       completes

The 16 runs were last made together on the default build, two at a time,
by pytest on ``dv/top/test_axi_side.py`` alone, and every one passed. They
show that the block takes an atomic's error as its ``err`` flag alone,
keeps the ``err`` of a device load in the replay buffer, and writes a lone
lockstep store with its own size, as the interface, section 6.2, gives.

2.16 Mode Change Escalation Tests
---------------------------------

The tests of ``dv/top/test_mode_escalation.py`` raise an escalation while a
mode change is in progress and check the state that the interface gives for
it (sections 3.6, 4.2, 4.6, 5.8, 7 and 8). ChangeEscalation runs with idle
cores, which answer the restore port and retire nothing, so a switch
between the lockstep modes waits for a boundary that never comes. The core
that withholds its acknowledge is the leading one in one run of each change
and the trailing one in the other. The cases are given in the table. Each
runs at skews 1 and 4, on the seeds named in the test file, with
ACK_TIMEOUT 64.

.. list-table:: Mode change escalation cases
   :header-rows: 1
   :widths: 24 40 36

   * - Test
     - Stimulus
     - Check
   * - ChangeEscalation, entry_halt
     - Split mode, then MODE 2, with one core never acknowledging the
       draining halt
     - Fault pair 10 within 4 cycles of ACK_TIMEOUT after that core's own
       halt_req, cause 11, field 0 and source 7 in ERR_INFO, STATUS[1:0]
       0, no restore write, ``pc_load`` or ``inv_req`` after the MODE write
   * - ChangeEscalation, entry_inv
     - The same change with one core never answering ``inv_req``
     - The same, timed from ``inv_req``, with STATUS[1:0] 2 and no restore
       event after the escalation
   * - ChangeEscalation, switch_up
     - Mode 1 from START, MODE 2 pending (MODE_BUSY read set), then a fetch
       of the leading core alone
     - Cause 1, FLD_FETCH_VLD and source 0, CNT_MISMATCH, no rollback
       logged, STATUS[1:0] still 1
   * - ChangeEscalation, switch_down
     - Mode 2 from START, MODE 1 pending, the same fetch, and one core
       never acknowledging the rollback halt
     - Escalation ACK_TIMEOUT counted cycles after that core's halt_req,
       with the cycles of an outstanding AXI read left out, ERR_INFO of the
       fetch mismatch, ERR_COUNT at least 2, CNT_ROLLBACK 1 and
       ROLLBACK_LOG valid, STATUS[1:0] still 2
   * - ChangeEscalation, exit
     - Mode 2 from START, then MODE 0, with one core never acknowledging
       the draining halt
     - As entry_halt with STATUS[1:0] 2, and the skew rule on the halt
       lines checked through the escalation
   * - SwitchBoundaryEscalation
     - The ``stores`` program in mode 1. After the first verified epoch
       MODE is set to 2 and the trailing core presents a spurious fetch as
       soon as the write has completed
     - The checks of LockMismatch (section 2.2), no rollback logged, no
       restore event after the escalation, and STATUS[1:0] still 1 when
       the fault pair rose within 8 cycles of the write taking effect,
       before any bank could reach retention

Every ChangeEscalation run also requires, after the escalation, STATUS
with ESCALATED and RUNNING set and MODE_BUSY clear, CNT_ESCALATE 1, both
cores held halted with no resume and ``halt_drain`` cleared within the
lockstep monitor's bound of section 1, and a MODE write
that is taken without PSLVERR, reads back and leaves STATUS unchanged. A
reset then returns STATUS, MODE, SKEW, ACK_TIMEOUT, the error log and the
rollback and escalation counts to their reset values with the fault pair
at 01, and a START in mode 2 gives each core one ``pc_load`` with LOCK_PC,
one ``inv_req`` and the register writes, and resumes core 1 SKEW cycles
after core 0.

The 10 ChangeEscalation runs were last made two at a time on the default build, by pytest
on ``dv/top/test_mode_escalation.py`` alone, and every one passed. In both
switch_down runs the escalation came at the last cycle that the 4-cycle
allowance accepts, 68 cycles after the halt not counting the read.

2.17 Port Fault Tests
---------------------

The tests of ``dv/top/test_port_faults.py`` check three port rules of the
lockstep modes at a release and at a detection: a core may keep
``halt_ack_i`` high for the cycle after ``halt_req`` falls and present its
first request in it (Interface, section 3.6), RREADY and BREADY stay high
from the second cycle after reset (section 6.1), and no device load or
atomic read starts on AXI after the detection cycle (sections 5.7 and 5.8).
The cases are given in the table, each on the seeds named in the test file.

.. list-table:: Port fault cases
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Stimulus
     - Check
   * - RegisteredAck
     - ``stores`` with both core models driving ``halt_ack`` from a
       register and set 0 answering fetches after a short latency, in
       mode 1 and in mode 2 with one record fault of the trailing core, at
       skews 1 and 4
     - Every resume has a first fetch presented with ``halt_ack_i`` high on
       each core. Fault pair 01, no mismatch in mode 1, and in mode 2 one
       rollback with the signature mismatch of the fault in ERR_INFO. No
       fetch seen on one side only, and memory against Spike.
   * - RegisteredAckSplit
     - ``stores`` on both cores in split mode, with the same acknowledge
     - Both programs against Spike, fault pair 01
   * - ReadyAtDetection
     - ``load_burst``: blocks of eight back-to-back loads in mode 2 at skews
       1 and 4, ARREADY of set 0 following 1, 1, 0, 0 and read data after 2
       cycles. The trailing copy of the fifth to eighth load of each block
       after the first, in turn, has one address bit flipped.
     - RREADY of all four masters and both BREADY outputs high from the
       second cycle after reset. One rollback per fault and no escalation,
       memory against Spike, and some detection with R beats in that cycle
       and the one before while loads wait behind a held AR.
   * - DrainAfterDetection
     - ``drain_wait``: six stores, then a device load, AMO or LR that waits
       for their B responses, the last B held until the drain point waits
       for it alone. The first such drain point times the path from that B
       to ARVALID with ID 1000. At the second, a spurious trailing fetch is
       detected 0 to 3 cycles before the drain point would have been
       issued, one run per cycle. The device load, AMO and LR in mode 1 and
       the device load in mode 2, each at skews 1 and 4.
     - No ARVALID with ID 1000 first raised after detection before the
       resume, and ERR_INFO of the fetch mismatch. In mode 1 the device
       read counts and the AMO's exclusive writes match whether the read
       was on AXI by detection, and in mode 2 the rollback checks. Each
       test of four runs fails unless its runs detect the fault 0, 1, 2 and
       3 cycles before the drain point would have been issued.
   * - ScAtDetection
     - ``lock_sc``: a spin lock taken four times (LR, retry while nonzero, SC
       of 1, retry on failure) around a counter increment and a releasing
       store. The second SC times the path from the LR handshake to its AW.
       At the third, a trailing fetch fault is aimed at each cycle from just
       before the leading core's SC handshake (21 cycles before its AW
       would be presented) to the cycle after its AW handshake in mode 2,
       and at 0 to 3 cycles before the AW in mode 1, one run per cycle, at
       skews 1 and 4. ``test_sc_sweep`` checks that every aimed cycle was
       reached.
     - The SC is on AW at most once and never first presented between
       detection and the resume. A success answer needs exactly one EXOKAY
       write and the lock word at 1, a failure neither, and an SC whose AW
       was out by detection is answered success. In mode 2 the program ends
       with one rollback and Spike's memory, and in mode 1 the block
       escalates. The core model follows Spike's trace after a failed SC,
       so the lock loop's retry branch is not executed.

In the runs that detect the fault in the cycle of the issue, the read is on
AXI by detection and runs to its end, its exclusive write and any repeated
read included, with its result going to no core.

3 Cover Points
==============

The cover points below must all be hit at the top level. Those of every mode
are collected in every top-level run. The last two tests of a pytest run
(``test_cover_points.py``) merge the passing runs of that pytest run, in the
per-landing set of ``make test`` and in ``make test-top``. A merge fails for
a point that no passing run reaches, unless the known issues, section 4, list
it with its reason as never reached or, in the per-landing set only, as
reached only by the tests that the set leaves out. It also fails for a
listed point that is reached, so the lists stay exact.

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

3.1 Collection
--------------

The collector (``dv/tb/cover.py``) is part of the environment. It samples the
core ports, the APB slave and the fault pair in every cycle, and the AXI slave
models report each address handshake, each completed read and each B response
to it. At the end of a run it writes its hits, with the mode in which each was
made, to ``cover.json`` in the run's folder under ``build/top/runs``.

The mode in force is taken from each resume. Both ``halt_req`` falling in one
cycle is split mode, and core 1's falling 1 to 4 cycles after core 0's is
lockstep with that skew, in the mode last written to MODE. The cause of an
error is taken from each ERR_INFO read. The store buffer is modelled as the
leading core's accepted stores less the beats of AWID 0 writes whose B
response has been taken.

Boundaries are not visible at the ports, so each store written on AXI in a
lockstep mode is given the trigger that closed its epoch when only one
trigger can have, up to the first rollback of the lockstep stay, after which
the store buffer model no longer follows the buffer.
The epoch starts no earlier than the last boundary the ports prove: lockstep
entry, a drain point's response, a device store's record, or the record of a
store already written. From there the distance trigger is ruled out while
fewer instructions have retired than the smallest D the policy registers
allow, the store threshold while fewer than St stores have retired, and the
store age while the oldest of those stores is younger than STORE_AGE. The
device trigger needs a drain-point request or a device store from 32 cycles
before the store's record until its write, the interrupt trigger a trap
record with an interrupt cause, and the mode trigger the halt of a lockstep
exit. A split between lanes is counted only with DIST_MIN and DIST_MAX at 1,
in a leading-core cycle whose lane 0 ends an instruction and whose lane 1 is
valid, because the policy then places its boundary after lane 0 whenever a
slot is free.

The last tests of a top-level pytest run, in ``test_cover_points.py``, wait
for every run of it, merge the files of the passing runs, print the table
of points and write it to ``build/top/cover_points.txt`` for modes 0 and 1 and
to ``build/top/cover_points_mode2.txt`` for mode 2. A failing run's hits are
not counted. Each test fails for every point of its modes that no passing run
hit unless the Known Issues document, section 4, lists it with its reason, and
also for a listed point that was hit. In a per-landing run the points
listed there as left to the full set are accepted as well, and in a run
that runs every test each of them must be hit. How each point of modes 0 and
1 is recorded is given in the table, and those of mode 2 in section 3.3.

.. list-table:: Cover points of modes 0 and 1 and how they are recorded
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Recorded when
   * - ``mode.0``, ``mode.1``
     - A resume in split mode, or in lockstep with MODE 1
   * - ``change.0-1``, ``change.1-0``
     - A resume in a mode other than the previous resume's
   * - ``skew.1`` to ``skew.4``
     - A lockstep resume with core 1 that many cycles after core 0
   * - ``trigger.instruction``, ``trigger.store_threshold``,
       ``trigger.store_age``, ``trigger.device``, ``trigger.interrupt``,
       ``trigger.mode``, ``trigger.lane_split``
     - As given above
   * - ``mismatch.1`` to ``mismatch.4``
     - An ERR_INFO read with VALID and that cause
   * - ``escalation.6``, ``.7``, ``.9``, ``.10``, ``.11``
     - An ERR_INFO read with that cause while the fault pair is 10
   * - ``logged.13``
     - An ERR_INFO read with cause 13 while the fault pair is 01
   * - ``sb.full``
     - A leading-core store held by ``dreq_ready_o`` low with 64 stores in
       the store buffer model
   * - ``burst.1`` to ``burst.8``
     - An AWID 0 write of that many beats on ``m0d`` in mode 1
   * - ``load.forwarded``
     - A normal load whose bytes are all held by buffered stores, answered
       after its own read
   * - ``load.merged``
     - A normal load whose bytes come from two or more stores of the model,
       none of which a B response frees within 4 cycles of the request
   * - ``drain.device_load``, ``.amo``, ``.lr``, ``.sc``, ``.fence``,
       ``.fence_i``
     - A drain point of that kind answered in mode 1
   * - ``amo.monitor``, ``amo.no_monitor``, each in modes 0 and 1
     - An AMO's exclusive read answered EXOKAY or OKAY
   * - ``sc.success``, ``sc.failure``, each in modes 0 and 1
     - An SC answered 0 or 1
   * - ``outstanding.<master>.read`` and ``.write``
     - The slave model's peak of outstanding transactions reaching 16

3.2 Tests That Reach Them
-------------------------

The tests whose passing runs reach each point in modes 0 and 1 are given in the
table, from one run of ``make test-top`` before the per-landing set was split
from it.

.. list-table:: Cover points in modes 0 and 1
   :header-rows: 1
   :widths: 44 56

   * - Cover point
     - Tests
   * - Modes 0 and 1
     - SplitPrograms, LockProgram and most others
   * - Split to mode 1, mode 1 to split
     - ModeSwitch and RegModeBusy (split to mode 1). ModeSwitch, LockstepExit,
       LaneSplitBoundary and StoreRuns (mode 1 to split).
   * - SKEW 1 to 4
     - LockProgram, LockMismatch
   * - Instruction, store age and device triggers
     - LockProgram, ForwardedLoads and others
   * - Store threshold trigger
     - StoreRuns (STORE_THRESH 8), LockProgram, ThresholdStall in mode 1
   * - Interrupt trigger
     - StoreRuns, ForwardedLoads, ScFailure and StoreBufferEcc, through the
       cover program's supervisor software interrupt
   * - Mode trigger
     - StoreRuns, whose last epoch only the lockstep exit closes
   * - Split between lanes
     - LaneSplitBoundary
   * - Mismatch causes 1 to 4
     - LockMismatch
   * - Escalation causes 6, 7 and 9
     - SelfTestFailure, StoreBufferEcc, ShadowPoison
   * - Escalation causes 10 and 11, cause 13 logged only
     - WriteErrorFence, WriteErrorStream, AckTimeout, DeviceFetch
   * - Store buffer full
     - Only in failing runs (Known Issues, section 4)
   * - Bursts of each length 1 to 8
     - StoreRuns, LockProgram and others
   * - A load fully forwarded, a load merged from several entries
     - ForwardedLoads, LockProgram, StoreBufferRun and others
   * - Drain points answered by issue
     - LockProgram with the atomics, device and fences programs, and the
       cover program runs
   * - AMO with and without an exclusive monitor
     - SplitPrograms with its variants. In mode 1, LockProgram with the
       atomics program and LockNoMonitor.
   * - SC success and failure
     - SplitPrograms. In mode 1, LockProgram with the atomics program (an SC
       without a reservation), LockNoMonitor and ScFailure.
   * - 16 outstanding writes on each data master
     - Outstanding, LockProgram, SplitPrograms and others
   * - 16 outstanding reads on any master
     - None, because the core ports allow 8 data requests and 4 fetches
       (Known Issues, section 4)

3.3 Cover Points of Mode 2
--------------------------

The points of mode 2 are recorded as given in the table. Each is counted in
mode 2 unless the table says otherwise. A test adds the points that only it
can judge, such as a trigger whose boundary it saw as a restored count.

.. list-table:: Cover points of mode 2 and how they are recorded
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Recorded when
   * - ``mode.2``, ``skew.1`` to ``skew.4``
     - A resume, as in modes 0 and 1, with MODE 2
   * - ``change.0-2``, ``change.2-0``
     - A resume in a mode other than the previous resume's, counted in the
       new mode
   * - ``change.1-2``, ``change.2-1``
     - A STATUS read with RUNNING set, MODE_BUSY clear and the other
       lockstep mode, counted in the new mode
   * - ``trigger.instruction``, ``.store_threshold``, ``.store_age``,
       ``.device``, ``.interrupt``, ``.mode``
     - As in mode 1 up to the first rollback of the lockstep stay, or a
       rollback of section 2.9 that restores the model's boundary of that
       trigger
   * - ``trigger.post_rollback``, ``trigger.drain``
     - A rollback of section 2.9 that restores the boundary one count after
       the previous restore, or the one before or after a drain point
   * - ``mismatch.1`` to ``.5``, ``escalation.7`` to ``.12``
     - An ERR_INFO read with that cause, for an escalation while the fault
       pair is 10
   * - ``rollback.halt``, ``.quiesce``, ``.restore``, ``.invalidate``,
       ``.pc_load``, ``.resume``
     - The leading core's ``halt_req`` rising with ``halt_drain`` clear in
       mode 2, both ``halt_ack_i`` high, a restore write, ``inv_req``,
       ``pc_load`` and the leading core's resume, each counted at the resume
   * - ``rollback.escalated``
     - The fault pair rising after both acknowledges of a rollback
   * - ``rollback.epochs.1`` to ``.8``
     - A ROLLBACK_LOG read with VALID set, by its EPOCHS field. The policy
       tests read it in each rollback's halt.
   * - ``drain.<kind>``, ``replay.device_load``, ``.amo``, ``.sc``
     - A drain point answered with an access of ID 1000 on set 0 since its
       request, or with none (an SC that fails without one had no
       reservation and a fence never has one, so both count as issued)
   * - ``replay.reissued``
     - A drain point that a rollback abandoned before its access of ID 1000,
       issued with one after the resume
   * - ``retry.1`` to ``.3``
     - The retry counter at each rollback, from the counts the leading core
       model resumed at: one more than at the previous rollback when the
       target is the previous one or the count after it, else 1
   * - ``bank.off-retention``, ``.retention-active``,
       ``.active-retention``, ``.retention-off``
     - A slot's state in BANK_STATE changing between two reads
   * - ``bank.at_detection.<state>``
     - A state in the last BANK_STATE read, when it was made at most 6
       cycles before a rollback's halt
   * - ``stall.0`` to ``.6``
     - A CNT_STALL read above zero with only mode 2 in force since reset or
       CNT_CLR, or for causes 3 and 5 with mode 2 among the modes since
       then, because cause 3 is counted in mode 2 only
   * - ``irq.held_by_replay``, ``ecc.scrub_repair``
     - InterruptReplay and EccScrub passing their checks

The tests whose passing runs reach each point of mode 2 are given in the
table. They come from one ``pytest`` run of ``test_mode2.py``,
``test_policy.py``, ``test_ecc.py``, ``test_cover.py``,
``test_rollback_corners.py`` and the two InterruptAtBoundary runs, 64 runs
merged by ``test_cover_points_rollback``, which passed. The other top-level
files were not part of it, and the merge of ``make test-top`` was not run
with these tests. SwitchRollback was changed after that run to time
its mismatch from the change to mode 2. The rows that name it come from a
later pytest run of it with ModeChanges and StoreHold. The merge of those three
runs reached every bank point and failed on the points that only the other
tests reach.

.. list-table:: Cover points in mode 2
   :header-rows: 1
   :widths: 44 56

   * - Cover point
     - Tests
   * - Mode 2, SKEW 1 to 4
     - Every test with a rollback. SKEW 1 in SwitchRollback, PolicyRetry,
       EccBufferSingle and others.
   * - Split to mode 2, mode 2 to split
     - SplitToRollback, StoreRunsRollback
   * - Mode 1 to mode 2 and back
     - ModeChanges, StoreHold, and SwitchRollback (mode 1 to mode 2)
   * - Instruction trigger
     - PolicyDistance, PolicyUtilization, PolicyRetry, the ECC tests and
       others
   * - Store threshold, store age, device and interrupt triggers
     - PolicyTriggers. The store threshold, device and interrupt triggers
       also in StoreRunsRollback, the store age, device and interrupt
       triggers in the ECC tests of the store buffer, and the store
       threshold in DrainBehindStores and RollbackStalls.
   * - Post-rollback and drain-point triggers
     - PolicyDistance and InterruptBoundaries, PolicyReplay, PolicyTriggers
       and InterruptReplay
   * - Mode trigger
     - StoreRunsRollback
   * - Mismatch causes 1 to 3
     - PolicyReplay and many others. Cause 2 also in DrainBehindStores,
       RollbackStalls and RollbackTestMode.
   * - Mismatch causes 4 and 5
     - PolicyReplay
   * - Escalation causes 7, 8 and 9
     - EccAddressDouble and EccBufferDouble, EccUndoDouble and UndoEcc,
       EccShadowDouble
   * - Escalation causes 10, 11 and 12
     - WriteErrorRollback and MismatchDrainWriteError, AckTimeoutRollback
       and SecondFault, PolicyRetry and RetryLimit
   * - Rollback steps, ``retry.1``
     - Every test with a rollback
   * - ``rollback.escalated``
     - EccUndoDouble, MismatchDrainWriteError, SecondFault, UndoEcc
   * - ``retry.2``, ``retry.3``
     - PolicyDistance, PolicyRetry, RetryLimit and others, PolicyRetry
   * - Device load and FENCE drain points
     - DrainBehindStores, PolicyTriggers, RollbackStalls and others
   * - AMO drain points
     - DrainBehindStores, PolicyReplay, RollbackStalls
   * - LR and SC drain points
     - PolicyReplay, StoreRunsRollback and the ECC tests of the store buffer
   * - FENCE.I drain points
     - InterruptReplay, PolicyTriggers, RollbackStalls
   * - Replayed device load, AMO and SC, reissued drain point
     - DeviceReadReplay, InterruptReplay and others, PolicyReplay.
       Reissued also in RollbackStalls and SplitToRollback.
   * - ``rollback.epochs.1`` to ``.3``
     - PolicyReplay (1), the policy tests, EccShadowSingle and
       EccUndoSingle (2), ModeChanges, PolicyReplay and StoreHold (3)
   * - ``rollback.epochs.4`` to ``.8``
     - RollbackEpochs
   * - Bank changes off to retention and retention to off
     - ModeChanges, and StoreHold and SwitchRollback (off to retention)
   * - Bank changes between retention and active
     - The policy tests, the ECC tests, BanksWaking
   * - ``bank.at_detection.off``
     - SwitchRollback
   * - ``bank.at_detection.retention``, ``.active``
     - The policy tests, BanksWaking, EccShadowSingle, EccUndoSingle,
       RollbackEpochs, SwitchRollback
   * - ``stall.0``, ``.2``, ``.6``
     - DrainBehindStores, RollbackStalls, and PolicyUtilization (0 and 6)
       or StoreHold (2 and 6)
   * - ``stall.4``, ``stall.5``
     - DrainBehindStores, StoreHold
   * - ``stall.1``, ``stall.3``
     - None (Known Issues, section 4)
   * - ``irq.held_by_replay``, ``ecc.scrub_repair``
     - InterruptReplay, EccScrub

4 Invariants
============

The invariants and the checks that hold them are given in the table.

.. list-table:: Invariants
   :header-rows: 1
   :widths: 40 60

   * - Invariant
     - Check
   * - No store reaches AXI before its epoch verifies
     - Store buffer assertions on every drain read, the lockstep scoreboard
       after an escalation, and the store-gate proof at four entries
       (section 6).
   * - Every verified store is written exactly once and in order, across any
       number of rollbacks
     - Scoreboard on the AW and W channels. Across rollbacks, the AWID 0
       writes must be a prefix of Spike's stores, each AW handshake must
       follow the trailing core's presentation of its store, and no core
       may present that store again afterwards (``store_errors``). Inside
       the store buffer, up to the drain's frees, the store-gate proof at
       four entries (section 6).
   * - Either the final memory image equals Spike's or the fault pair rises
     - End-of-test check in the split and lockstep tests
   * - No device load or atomic is performed twice
     - Device model read counts
   * - A rollback restores exactly the state at the oldest unverified boundary
     - Unit level in the shadow and checkpoint pair. At the top level the
       core models check the restore writes against Spike's state at the
       step they resume at, and the target must lie between the last drain
       point completed before the halt and the faulty step. Boundaries are
       not visible at the ports, so that the target is the oldest unverified
       one is not checked there.
   * - Slots are allocated at the top and committed from the bottom in order
     - Checkpoint assertions and the formal proof. The restore target is
       checked against the model in the checkpoint unit test.

5 Targets
=========

The targets are the requirements' figures, measured on the test programs
with the testbench memory at 40 cycles of latency. ``test_targets.py`` runs
every program at skews 1 and 4 in mode 2 with no fault (RollbackTargets) in
``make test-targets`` and ``make test-top``, once at full rate, with every
ready of the memory high, and once with each ready lowered in 30% of cycles.
The full-rate runs give the stall figure of the target. With backpressure,
store_loop is bound by the W channel (Known Issues, section 2), so those runs
are kept as a second figure. The per-landing set runs five of the full-rate
runs (store_loop at skews 1 and 4, fences at skew 4, and outstanding and
device at skew 1) and the backpressure runs of every program but alu_branch,
lock and memcpy at both skews. Each run clears the counters with CTRL.CNT_CLR
once STATUS shows the cores running and reads them in the cycle after both
core models finish, so each figure covers one program's run. Each run fails
on its own figure, and the last test prints one line per figure and writes
them to ``build/top/targets.txt``. The gating figure is the one that
SplitPrograms measures, read from its logs by the gating check of
``test_targets.py``, on all ten SplitPrograms runs in ``make test-targets``
and on the seven without the lock program in ``make test``. The recovery
time is measured by
the rollback tests (section 2.6) and the injection campaign. How each target
is measured is given in the table.

.. list-table:: Targets
   :header-rows: 1
   :widths: 30 14 56

   * - Target
     - Limit
     - How it is measured
   * - Detection to first fetch at the restored PC
     - 200 cycles
     - Per rollback, as defined in the interface specification, section 10,
       excluding cycles waiting for AXI responses (section 2.6). The
       maximum over the campaign is reported.
   * - Subsystem-caused core stall, error-free rollback mode, default
       thresholds
     - 3%
     - Sum of every stall counter but CNT_STALL6 (STALL_BUS) over
       CNT_CYCLES, for each program at skews 1 and 4 with the memory at
       full rate. The runs with backpressure are checked against the same
       limit and printed as a second figure. STALL_BUS counts AXI
       backpressure, a full store buffer whose drain the SoC holds among
       it, and is printed only.
   * - Undo banks out of the active state, error-free rollback mode
     - 70% of bank-cycles
     - 1 minus the sum of CNT_BANK0 to CNT_BANK7 over 8 times CNT_CYCLES,
       for each run
   * - Checking units gated in split mode
     - 99% of cycles
     - CNT_GATED over CNT_CYCLES after each SplitPrograms run
   * - Single transient injections recovered
     - 99%
     - Injection campaign (section 2.11), recovered and masked faults over
       all faults fired, with no silent corruption

Each RollbackTargets run is repeated with its seed and memory setting on core
0 alone in split mode (SplitTargets), with the counters cleared and read at
the same points, as a cross-check of the stall figure. The same seed gives
both runs the same random draws of the memory model, but the two modes issue
different traffic, so a draw does not meet the same request in both. A mode 2
run more than 3% longer than its split-mode run must be listed in the known
issues, section 2, and in ``SLOWER`` in ``test_targets.py``, or the summary
test fails. The split-mode runs of store_loop with backpressure are in the
per-landing set and the other 62 run in ``make test-targets``.

Both runs of a pair keep port accounts of core 0 from the clear to the end of
the program. Each access is classed as a normal load, device load, AMO, LR,
SC, fence, store, device store or fetch, and the sums kept per class are
given in the table. A normal load is matched to the AR and R beats of its ID,
and a drain point to the next AR with ID 1000.

.. list-table:: Port accounts per request class
   :header-rows: 1
   :widths: 28 72

   * - Sum
     - Cycles counted
   * - Port to response
     - From the handshake at the core port to the response, or to the last
       beat of a fetch
   * - Port to AR
     - From the handshake to the AR handshake of the access
   * - AR to data, data to response
     - From the AR handshake to the last R beat, and from that beat to the
       response at the core port
   * - Held
     - Cycles in which the class is presented with ready low
   * - Retirement wait
     - Cycles in which the core model retires nothing because the step at
       its head waits for an access of the class (a data response, a line
       or a store transfer)
   * - Store writes
     - Bursts and beats with AWID 0, AW to B, cycles at the write limit,
       and the cycles in which a store is held at the port, split by a W
       beat, an AW without a beat, writes waiting for B, or none

The retirement waits divide the cycles in which the core retires nothing, so
the class whose waits grow from split mode to mode 2 is the measured cause of
the extra cycles. The summary prints each pair with its program, skew, mode 2
cycles, split-mode cycles and ratio, and the two classes whose waits grew
most, each with its mean port-to-AR or port-to-response time in both modes.
It writes every pair's sums to ``build/top/crosscheck.txt``.

A stall cycle is one in which the leading core holds a data request that is
not taken (Interface, Counters), so the cycles in which a core waits for the
answer to a drain point are not counted. The lock program spends most of its
cycles so and shows no stall cycle. The figures of the final per-landing
run are those of the README (Release Status), and the table gives the state
of each target with what earlier runs measured, each with its make target
and RTL.

.. list-table:: Measured targets
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Result
   * - Recovery time
     - Met. The worst and mean of ``make test-rollback`` and the longest
       recovery of ``make inject`` are given in the README (Release Status).
   * - Stall, error-free mode 2, full rate
     - Met at the reset STORE_THRESH of 16. store_loop, the program nearest
       the limit, gives the highest figure of the five full-rate runs of
       ``make test``, all cause 2 (one cycle per threshold boundary), which
       the README gives (Release Status). In the full-rate runs of ``make
       test-targets`` on an earlier RTL, each passing the stall check of
       section 1.1, the other twelve programs that ``make test`` runs with
       backpressure stayed at or below 0.15% (traps). At the former reset
       value of 32 store_loop reached 9.54% and 10.17%, nearly all cause 0
       (Known Issues, section 2). alu_branch, lock and memcpy were last run at
       St 32, before the drain read two entries a cycle, with no stall cycle
       in alu_branch and lock and at most 0.88% in memcpy.
   * - Stall, error-free mode 2, backpressure
     - Not the target figure. store_loop reached 3.84% at skew 1 and 5.20% at
       skew 4 at St 16 (6.64% and 7.14% at St 32) in the store_loop runs of
       ``make test-targets`` on an earlier RTL with each ready lowered in 30%
       of cycles, because a full-buffer cycle in which the SoC takes a W beat
       is cause 0 (Known Issues, section 2). The other programs were last run
       with backpressure before the lockstep load read moved beside the
       lookup, and stayed at or below 0.57% (memcpy at skew 4).
   * - Mode 2 against split mode
     - From ``make test-targets`` on earlier RTLs. At full rate, 9 of the 30
       pairs measured are more than 3% apart, at most 25.4% (device at skew
       4). With backpressure, 8 of the 10 pairs run before the drain read two
       entries a cycle are, at most 24.8% (device at skew 4). Every such pair
       is listed in the known issues, section 2, with the request class that
       the port accounts measure as its cause: fences (cover, fences,
       outstanding), device loads (device) and fetches (csr at skew 4). The
       split-mode runs pass the stall check with every stall cycle in cause 6.
       The split-mode runs of lock at full rate and the backpressure pairs of
       every program but atomics, cover, device, fences and outstanding were
       not run on the RTL with the load read beside the lookup.
   * - Undo banks out of the active state
     - Met. The lowest figure of the error-free mode 2 runs of ``make test``
       is given in the README (Release Status). On an earlier RTL the
       full-rate runs of ``make test-targets`` gave at least 84.12% of
       bank-cycles (traps at skew 1), and its runs with backpressure at least
       84.98% (csr at skew 1). The csr and stores runs at skew 1 were repeated
       after every free bank was held in retention, and the other 30 runs were
       measured before it.
   * - Gating in split mode
     - Met, every cycle gated in each of the 10 SplitPrograms runs of
       ``make test-targets`` on an earlier RTL. ``make test`` checks the
       limit on the seven runs without the lock program.
   * - Single transient injections
     - Met. The figures of ``make inject`` are given in the README
       (Release Status). The 48 faults of ``make test`` were 100.0%
       recovered (19 recovered, 29 masked) in 300 s of CPU time on an
       earlier RTL.

6 Formal
========

``make formal`` runs SymbiYosys, one run per task in the table and ``JOBS``
runs at once, and ``make ci`` runs the same set as ``make formal-ci`` beside
the tests. Each run fails on a counterexample, an unreached cover, an
undecided proof, an error or its time-out of 3,000 s. The harnesses
(``dv/unit/checkpoint/formal`` and ``dv/formal``) hold a reference model
written from the interface specification, and the design's registers are
compared with it. The properties are single-expression assertions for Yosys.
Each is repeated as a concurrent assertion in the RTL, named in the table,
which the unit and top-level tests run in Verilator, except the comparisons
with the reference lists, which need the harness's reference state. There the
concurrent assertions hold the same rule against the design's own state, and
the unit tests compare the target and the verification order with their model.
The store buffer and the checkpoint unit are reduced to 4 entries and 4 slots
through their parameters, as the product's sizes are package constants. Every
other constant is the product's.

.. list-table:: Formal proofs
   :header-rows: 1
   :widths: 11 33 17 25 14

   * - Task
     - Property
     - Engine and depth
     - Concurrent assertions
     - Result
   * - Checkpoint ``prove``
     - Live slots contiguous from the bottom, the open slot on top, free
       slots with no dirty bit, the used count exact and commits in epoch
       order. No commit while frozen. In the cycle after a restore the
       target slot is open again, every other slot is free and the head and
       target are unchanged, and a slot is ready, so the forced
       post-rollback boundary is never deferred. That boundary closes the
       target slot and opens the one above it.
     - abc pdr, unbounded
     - ``stack_contiguous``, ``free_slot_clean``, ``used_count``,
       ``open_on_top``, ``commit_in_order``, ``no_commit_while_frozen``,
       ``restore_reopens_target``, ``slot_ready_after_restore``,
       ``forced_boundary_above_target``
     - Proved
   * - Checkpoint ``ghost``
     - The target is the start (epoch, retirement count, PC, store number)
       of the oldest unverified epoch of a reference list of live epochs.
       Verification is of the oldest live epoch only, once it is closed and
       its signatures matched, so it stays in order.
     - smtbmc with bitwuzla, k-induction of length 1. Takes the ``prove``
       task's properties as assumptions
     - ``target_after_last_verified``, ``head_start_copied``,
       ``commit_from_head``, ``verified_in_order``, ``verify_after_close``
     - Proved
   * - Checkpoint ``cover``
     - A full slot table that commits
     - smtbmc with yices, depth 16
     - ``buffer_full``, ``commit_with_boundary`` (cover)
     - Reached at step 6
   * - Checkpoint ``cover_restore``
     - The forced boundary placed after a restore in rollback mode, on tied
       inputs and with the undo RAM outputs cut (see below)
     - smtbmc with yices, depth 64, assertions checked on the trace
     - None
     - Reached at step 58
   * - Store buffer ``gate``
     - No store is read for the drain before its epoch has verified, and
       the second read of a cycle takes the next store, verified too. The
       drain reads the stores in order, each once, while the buffer holds
       them. A burst goes out on AW only over stores already read, a beat
       goes out on W only for the store after the last one written, with
       its strobes or with every strobe low, and a store is freed only once
       its beat has left the beat queue. A device store goes out on AW only
       with its own decoded beat, not marked for drop, at the head of the
       beat queue. Every store read and not freed lies
       in exactly one stage of the header path (read, decode, open burst,
       header queue, bursts waiting for their write response) and of the
       beat path (read, check, beat queue, bursts short of data). The buffer
       holds exactly the stores from the oldest one not freed to the tail,
       and a squash moves the tail to the oldest store not verified, so it
       keeps exactly the verified ones.
     - smtbmc with bitwuzla, k-induction of length 1
     - ``issue_only_verified``, ``second_issue_only_verified``,
       ``drain_within_queue``, ``free_only_issued``, ``free_only_read``,
       ``entries_from_head_to_tail``, ``verified_run_from_head``,
       ``squash_drops_unverified``, ``squash_drops_no_verified``,
       ``no_verify_of_retagged`` (``kun_store_buffer``), ``header_room``,
       ``beat_room``, ``beat_behind_header``, ``drop_never_written``,
       ``bad_beat_no_strobe``, ``device_after_beat`` (``kun_sb_drain``)
     - Proved
   * - Store buffer ``cover``
     - A drain read during a retag, a squash with verified and unverified
       entries, a drain read in the cycle that rebuilds the tail, a freed
       two-store burst, a count load with entries held, a store that takes a
       pending epoch start, a verification in a retag cycle, two drain reads
       in a cycle that frees a burst, two headers queued in a cycle, a beat
       written with every strobe low, a dropped store and a dropped device
       store
     - smtbmc with yices, depth 16
     - None, the unit and top-level cover points reach the same cases
     - All reached within 11 steps
   * - Split carry
     - The instret and mcycle mirrors, the free-running count, the mcycle
       value sent to the restore walk and the restored instret in the
       counter mirrors, and
       the retirement count of each signature engine, carry into their high
       halves from a registered flag, and each flag equals its low-half bits
       in every state. The split sums equal the whole 64-bit sums.
       Simulation never reaches a low-half wrap, which takes 2^32 cycles.
       The instret steps saved per slot never exceed 2.
     - smtbmc with bitwuzla, k-induction of length 2
     - ``*_low_ones_exact``, ``restore_instret_ones_exact``,
       ``instret_count_whole``, ``free_count_whole``,
       ``mcycle_count_whole``, ``sent_whole``,
       ``restore_instret_whole``, ``*_step_max`` (``kun_ckpt_mirror``),
       ``count_low_ones_exact``, ``count_step_whole`` (``kun_sig_engine``)
     - Proved

Every run of ``make formal-ci``, the two checkpoint cover tasks among them,
proved its properties or reached its covers in the final ``.ci/run``
(section 2.12). ``make ci`` starts the seven runs at once at the start of
the run, beside the other targets, so the store-gate proof, the longest run,
sets the length of ``make formal-ci``. The wall times of that run, on the
8-core machine with nothing else running, are given in the release status
table of the README, all well inside the 3,000 s time-out. The steps given
in the table come from earlier runs of the same tasks. The RTL changes made
after that run (Design Review, section 7) change no logic of the modules
that the harnesses read.

The forced boundary comes only after a restore walk, which reads the 95
shadow entries two at a time, so its cover needs 58 steps. In a single cover
task with every input free, it reached the 1,800 s limit of the time in
three runs, at step 56 at best. With the inputs below held by assumptions
and the undo RAMs in the model, a trial took over a minute a step from step
34 on, because the RAMs hold about 55,000 bits of state. The forced boundary is therefore
covered in its own task, ``cover_restore``, which drives one case: rollback
mode from reset, no undo write, no signature verdict, no wake request and
every data field zero. The lockstep entry, boundaries, freeze and restore
start stay free under the proof's assumptions. Tied inputs only remove
traces, so a point reached there is reachable with every input free. With no
undo write no dirty bit is set, and the walk takes every entry from the
shadow, so the undo RAM read outputs are cut to free values and the RAM state
drops out of the model. The cut adds traces. The task therefore checks the
harness assertion ``walk_from_shadow`` (no restored word is taken from an
undo RAM) and every assertion of the ``prove`` task along its cover trace,
and a failure there fails the run. The full slot table stays in the
``cover`` task with every input free, because a commit needs a signature
verdict.

The store-gate reference numbers the stores in the order the buffer takes
them, as the boundary's store sequence counts them, and keeps the unverified
epochs in order with their start numbers. Its environment follows the
specification. Boundaries open the next epoch at a non-decreasing store
number at most 16 stores past the taken count, so late boundaries and those
ahead of the count are both covered, and at most four epochs are live. An
epoch verifies in order, once every store of it has been taken, and no
earlier than the second cycle after the boundary that closed it. A squash
can come at any time, after which no store, boundary or verification comes
until the count load, which reloads the oldest live epoch's start. A write
response comes only for a burst whose last beat has been sent. Every other
input is free, including the mode, store addresses and data, loads and the
AXI readies. The proof lets the address and data SEC-DED decoders on the
drain path produce any value, which covers every burst join and
uncorrectable store they can produce. Each queued burst carries the number of its first store in
the reference, so the invariants link neighbouring queue entries rather than
summing a queue. The bursts closed in one cycle cover consecutive stores, so
the second header of a cycle starts where the first ends. The beat path is
followed by two counts of the reference, the stores whose data has been read
and those whose beat has left the beat queue. The beats not yet written
start at the oldest burst whose address is out and whose data is not, at the
beat count of the write channel, and each entry of the length queue matches
its entry of the outstanding queue. A formulation with sums over the queues did not finish
within an hour and was replaced. Allocation counts free entries from the head
of up to two cycles earlier while a load's lookup is in flight, so that no
entry the lookup compared is rewritten. The reference keeps the freed count of
each of the last two cycles, and the tail is bounded from the one that
allocation counts from.

The rule that an epoch verifies no earlier than the second cycle after the
boundary that closed it is a timing contract between the two units. A late boundary's stores are retagged in the cycle after the boundary,
so a verification of the epoch that boundary closed in that cycle would mark
them verified under their old tag. The checkpoint unit compares the store
counts one cycle late and never verifies an epoch in that cycle. A bounded
run without the rule found the store of a late boundary read for the drain
before its own epoch verified, in 5 steps. The checkpoint assertion
``verify_after_close`` and the store-buffer assertion
``no_verify_of_retagged`` hold the contract in simulation.

Three simplifications of the store-gate environment are given in the
table, each with the reason it is safe for the gate, or the gap it leaves.

.. list-table:: Store-gate proof simplifications
   :header-rows: 1
   :widths: 28 72

   * - Simplification
     - Reason
   * - Count load target taken as the start of the oldest live epoch, and
       the restore data left out
     - Safe. The checkpoint ``ghost`` proof shows that the checkpoint's
       target is the epoch and start store number of the oldest unverified
       epoch, which is the reference's oldest live epoch, so the assumption
       is the result of that proof. The register, CSR and counter values
       that the restore walk writes back go to the cores and never reach
       the store buffer, so they cannot change which store is read for the
       drain.
   * - AXI write channels not compared with the reference
     - Safe for the gate. A store reaches AW only through the header read
       and W only through the beat read, which follows the header read, and
       the queue invariants of the proof tie every queued and sent burst and
       every queued and written beat to stores already read, in order. A
       store that the gate holds therefore cannot reach either channel. The
       addresses, data, strobes and burst joins on the channels are not
       proved. The store-buffer unit test checks every burst and beat
       against its model.
   * - At most four live epochs
     - Not shown to be safe. The product holds up to eight live epochs, one
       per checkpoint slot, and the start table of the store buffer has
       eight rows, so the proof never has more than three rows pending and
       never fills the table. Listed in the known issues.

The following is not proved.

* The product sizes. The proofs run at 4 slots and 4 entries.
* The contents of the AXI write channels (see the table above).
* The checkpoint's store counts, which are free inputs, so the stores-done
  compare is not checked against the reference, and the undo bank contents,
  the restore data and the counter mirrors. Bank power is covered only where
  it decides slot readiness.
* More than four live epochs in the store-gate proof.

7 Model Checking
================

The rollback handshake with outstanding loads, device replay and a second fault
and the store gate pipeline are model-checked with rumur (Murphi). The models,
what they check, what they leave out and each counterexample are described in
the Model Checking document. ``make model`` runs them outside CI.

8 Mutants
=========

The 31 mutants are the rows of ``dv/mutants/mutants.tsv``. Each row is a
deliberate one-line fault, drawn with shuf across the units, half on control
lines and half on datapath lines, and applied only to a copy of the RTL. Its
row names the test that must catch it. ``make mutants`` runs the rows of every
unit listed in ``dv/mutants/ci_units.txt``, which holds all eleven units, and
is part of ``make ci``. A survivor fails the run unless its row gives a reason,
and at most two rows may. A build error, a wall-clock time-out of 1,800 s, an
equivalence left unproved and a line that is gone each fail the run, and none
counts as a kill. A row leaves the table only when its mutant does not build
or its line is gone.

Three rows are proved equivalent instead of simulated. The policy row changes
only checker state, the sequencer row drives only an assertion, and the
signature row changes an arm that a constant never selects. The original unit
and the mutant copy are read with ``SYNTHESIS`` defined, and Yosys proves the
two flattened views equal with ``equiv_simple`` and ``equiv_induct``. eqy runs
only for a signal that this leaves unproved. One row carries a written waiver,
a compare reset value that no output can show. The rows of the final
``.ci/run`` are given in the table (README, Release Status). The times in
the notes come from an earlier ``make ci JOBS=3`` run, which gave the same
result for every row.

.. list-table:: Mutant results
   :header-rows: 1
   :widths: 40 20 40

   * - Result
     - Rows
     - Note
   * - Killed by its test
     - 27
     - Longest row 1,176 s (store buffer, row 13)
   * - Proved equivalent by Yosys equiv
     - 3
     - 59 s, 56 s and 501 s, eqy not needed
   * - Waived survivor
     - 1
     - Row 4
   * - Failed (survivor, build error, time-out, line gone)
     - 0
     -

9 Coverage
==========

``make coverage`` must reach 90% of the lines and 90% of the branches of the
RTL, with every exclusion given its reason, and every cover point of section
3 must be hit or listed in the known issues. The cover points are merged by
the last tests of each top-level pytest run (section 3.1).

Every model that ``make test`` builds, unit and top level, is built with
Verilator's line coverage on, and every run writes its own coverage file
into its run folder and lists it under the run name that ``make coverage``
gives its ``make test``. ``make coverage`` merges only the files of that
list with ``verilator_coverage``, writes the merged file and its lcov form to
``build/coverage``, and counts the files under ``rtl/`` only. A line is a
source line that a coverage point covers, and it is reached when any point
on it is counted. A branch is a decision arm: an if, else or else-if arm, a
case item or either side of a conditional operator. Verilator 5.052 writes
only if/else pairs as lcov branches, so the merge reads the arms from the
merged data file. The run prints the lines and branches of each ``rtl/``
folder and of the whole RTL, writes every unreached line and branch with its
source text to ``build/coverage/unreached.txt``, and fails below either goal
of the whole RTL, for an unparsed line of the data file, for an unknown kind
of point, and for an exclusion that takes out no point. A continuous
assignment carries no line point, and only its conditional operators are
counted, as branches. Toggle and expression coverage are not measured.

The exclusions are the lines of ``dv/coverage/exclusions.txt``. Each gives
the files, a pattern of the source text (one line, or a region from one
pattern to another) and its reason, so an exclusion follows its lines when
the RTL above them changes. A reachable line that the tests miss is never
excluded. It is listed in the known issues, section 5, until a test reaches
it. The five exclusions are given in the table.

.. list-table:: Coverage exclusions
   :header-rows: 1
   :widths: 22 26 52

   * - Kind
     - Where
     - Reason
   * - Whole files
     - ``rtl/lib/macros``
     - Simulation models of the RAM macros of the PDK, which the macros
       replace in the layout
   * - Region
     - ``fold_one_matrix`` and ``fold_two_matrix`` in the signature engine
     - Constant functions that build ``FOLD_ONE`` and ``FOLD_TWO``. The
       compiler evaluates them and no run executes them.
   * - Line
     - Early returns of the code table checks in ``kun_ecc_pkg``
     - Elaboration checks of constant tables (``KUN_ASSERT_INIT``), taken
       only for a bad table
   * - Line
     - Case arms whose statement is a return (the size masks of
       ``kun_sb_lookup``)
     - Verilator 5.052 places the count of such an arm after its return, so
       it is never counted. These arms are not measured, and the calls of
       the function are counted instead.
   * - Line
     - Default arm of the restore walk state in ``kun_ckpt_restore``
     - The walk state has four codes and an arm for each, so the default
       arm, kept for lint, is never taken

The line and branch figures of the whole RTL in the final ``.ci/run``,
merged from its unit and top-level runs, are given in the release status
table of the README with the lines and branches that the exclusions took
out. The lines and branches not reached are listed in the known issues,
section 5.
