..
   ============================================================================
   known_issues.rst
   Features not yet built, failing tests, checks not yet run
   ============================================================================

============================
Kununurra-DCLS Known Issues
============================

1 Features Not Yet Built
========================

Split mode and lockstep with detection only are built. The table lists what is
missing from the design as specified.

.. list-table:: Features not yet built
   :header-rows: 1
   :widths: 40 60

   * - Feature
     - State and reason
   * - At most STORE_THRESH stores in an epoch
     - The store hold keeps the open epoch's share of the store buffer at
       STORE_THRESH, but a store is presented no earlier than it retires, and
       retirement has no backpressure. A threshold boundary that cannot be
       placed when it is due lets the stores retired meanwhile join the
       epoch. It waits when all eight slots are occupied, and in rollback mode
       when it falls less than 10 cycles after the boundary two before it,
       while the bank of its slot leaves the off state. Because a core holds
       at most 14 retired stores that have not transferred (interface, Data
       Port), such an epoch still holds at most STORE_THRESH + 16 stores and
       fits the buffer of 64.
   * - Device stores close together in rollback mode
     - The banks of the next two free slots are held in retention, so two
       boundaries can follow in consecutive cycles, but a third waits for its
       slot's bank to leave the off state, which takes 8 cycles. Two device
       stores retired in consecutive cycles, each alone in its cycle and after
       another instruction of the same epoch, need boundaries in three
       consecutive cycles, and the boundary after the second store is then
       placed late. The same can happen whenever three boundaries fall within
       10 cycles. Bracketing such a pair would need the banks of the next
       three free slots in retention. In both modes two device stores retired
       in one cycle share the boundary after the second one, as the interface
       specification allows.
   * - Reads of loads taken before a rollback
     - A normal load taken in the cycles before detection can still be in the
       store buffer's lookup when the halt rises, and its AXI read is issued
       later. The quiesce covers it by lasting at least 10 cycles rather
       than by an idle flag from the store buffer, so a longer lookup
       pipeline would need a longer minimum.
   * - Device access issued in the cycle after detection
     - The io unit can issue a device load or atomic that met its conditions
       in the detection cycle, one cycle after the halt decision. The access
       depends on verified state only, is waited for by the quiesce and is
       kept for replay.

2 Failing and Expected-to-Fail Tests
====================================

A test that fails stays in the suite. Tests that fail because a feature of
section 1 is missing are marked as expected failures, so they run in CI
without failing it. The table names each one.

.. list-table:: Expected failures in ``make test``
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Reason
   * - ``dv/unit/policy`` ``adjacent_device_stores_rollback_banks``
     - Device stores close together in rollback mode (section 1). The bench
       gives the checkpoint unit's readiness with two banks in retention, and
       the boundary after the second store of the pair ``I, D, D`` is placed
       late. Marked ``expect_fail`` in cocotb.
   * - ``dv/unit/policy`` ``adjacent_device_stores_rollback``
     - Back-to-back device stores in rollback mode (section 1). Marked
       ``expect_fail`` in cocotb.
   * - ``dv/top/test_rollback.py`` ``test_fetch_cause_beside_data``
       (FetchBesideData, fp program, mode 1, seed 420, skew 3) and the
       ``fetch_valid`` run of ``test_rollback`` (fp program, mode 2, seed
       322, skew 2)
     - Design failure, the one SG-4-mismatch shows. When the trailing core
       drops its fetch valid for one cycle in which both cores present the
       same data request, ERR_INFO reads 0x800000A2 (cause 2, ERR_REQ_DATA,
       with field 10, FLD_FETCH_VLD), where the interface specification
       gives cause 1 (ERR_REQ_FETCH). The same drop in a cycle without a
       data request logs cause 1. In mode 2 the rollback itself is correct.
       (FetchBesideData, fp program, seed 420, skew 3)
     - A design failure in mode 1. When the trailing core drops its fetch
       valid for one cycle in which both cores present the same data
       request, ERR_INFO reads 0x800000A2 (cause 2, ERR_REQ_DATA, with field
       10, FLD_FETCH_VLD), where the interface specification gives cause 1
       (ERR_REQ_FETCH). The same drop in a cycle without a data request logs
       cause 1. The ``fetch_valid`` rollback case (seed 322, skew 2) shows it
       in mode 2 as well.
   * - ``dv/top/test_policy.py`` InterruptBoundaries (policy program, seed
       531, skew 3)
     - Design failure. At every rollback ``core1_irq_o`` falls to 0 for SKEW
       cycles from the cycle in which core 1 acknowledges its halt, while
       ``core0_irq_o`` holds its value (0x7 from edge 307, core 1 at 0 from
       edge 334 to 337 with both cores at count 99 in the first rollback of
       the run). The interface gives the trailing core every input of the
       leading core, ``irq_o`` included, SKEW cycles later, in every state.
       It looks as if the delay line is cleared at the acknowledge with the
       responses. Every other change reached both cores at the same count,
       SKEW cycles apart, across four rollbacks.
   * - ``dv/top/test_policy.py`` PolicyRetry (policy program, seed 551,
       skew 1)
     - Design failure. A record fault on every execution of step 448 gives
       three rollbacks, to counts 384, 385 and 386 as the model predicts,
       and the fourth mismatch escalates (fault pair 10 at cycle 1066). With
       ERR_CLR written in the third rollback's halt, ERR_INFO then reads
       0x800016D3, the fourth mismatch with cause 3, where the interface has
       it show cause 12 once the log was cleared after the earlier
       mismatches. The escalation, the restored counts and the halts are as
       specified.
   * - ``dv/top/test_ecc.py`` EccAddressSingle, EccAddressDouble and
       EccStrobeSingle (copies 0 to 2)
     - A check that cannot run. The store buffer's address code words and
       strobe copies are not listed among the injection sites of the
       verification plan, so nothing is injected and each test fails at
       once. ``KUN_SB_ADDR_PATH`` and ``KUN_SB_STROBE_PATH`` take the paths
       with the layouts given in ``dv/top/cocotb_ecc.py``.
   * - ``dv/top/test_inject.py`` ``test_inject_run`` with fences at skew 3
       (seed 502), and ``test_inject_case`` fences-skew3-s502-fault7
     - Design failure. Fault 7 raises core 0's fetch valid for one cycle
       with identifier 3 and line 0x800003C0, and the fetch compare starts a
       rollback. Within two cycles after core 0's ``halt_req`` rose, a new
       AR appears on ``m0f`` (fetch identifier 0). The interface's rollback
       sequence (section 10, step 1) takes no leading-core request from the
       halt on and passes no queued one on. Every fault of the run is still
       recovered or masked.
       ``make inject`` shows the same in 5 of its 64 runs (csr at skew 1,
       fp at skews 3 and 4, muldiv and stores at skew 4), which are
       expected failures there.
   * - ``dv/top/test_targets.py`` ``test_rollback_targets`` with store_loop
       at skews 1 and 4
     - The stall target is missed. store_loop presents about one store
       every two cycles, the store buffer fills, and CNT_STALL0 (store
       buffer full) reaches 10.7% of CNT_CYCLES at skew 1 and 12.2% at
       skew 4, against 3%. Mode 1 shows the same share (10.3% at skew 1),
       so the buffer's drain rate and not the rollback mode sets it.
   * - ``dv/top/test_errors.py`` InterruptAtBoundary with the fp program
       (seed 77, skew 3)
     - A stimulus gap, not a design failure. The irq0_i changes aimed at the
       boundaries reached every cycle offset from two before to two after a
       boundary except one after, which the test requires. Both cores saw
       every change at the same retirement count, SKEW cycles apart.


3 Checks Not Yet Run
====================

The table lists every check of the verification and sign-off rules that has not
been run, and every target not yet measured.

.. list-table:: Checks not yet run
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Reason
   * - Line and branch coverage
     - Not measured. The cover points of every mode are collected in every
       top-level run, and those not reached are listed in section 4.
   * - Boundaries between two rollbacks
     - Not seen at the ports. The policy tests see one boundary exactly per
       rollback, the end of the same epoch within 64 instructions, the epoch
       identifiers modulo 16 and the final CNT_EPOCHS, so a boundary
       misplaced and then corrected before the next rollback goes unseen.
       The utilization raise is shown by one epoch of DIST_MAX/2 whose start
       depends on timing and is not predicted. The store age boundary is
       checked within one cycle below and eight above STORE_AGE, because the
       policy's stages are not specified.
   * - Two strobe copies of one buffered byte upset
     - Not tested. The interface gives the outcome of a single strobe upset
       only.
   * - Rollback monitor and the ready outputs after the halt acknowledge
     - The rollback monitor of ``dv/tb/rollback.py`` reports the leading
       core's ``dreq_ready_o`` and ``freq_ready_o`` high before its resume,
       where the interface now lets them rise at its halt acknowledge and
       discards what the core presents. The tests of ``dv/top/test_policy.py``
       and ``dv/top/test_ecc.py`` drop those reports from the acknowledge
       on, so they do not check the discard itself.
   * - Formal in CI
     - ``make formal`` runs outside CI. It proves the checkpoint stack
       invariants at four slots (unbounded) and checks the store gate and the
       in-order drain of a four-entry store buffer to a bounded depth of 14
       cycles from reset. An unbounded store-gate proof has not finished.
   * - ``make formal`` of the checkpoint stack since the counter mirrors
     - Not run. The harness does not yet connect the checkpoint's record,
       leading-run and mode-switch ports, its file list lacks
       ``kun_ckpt_mirror.sv``, and it assumes a boundary only in a cycle with
       ``slot_ready_o`` high, while ``slot_ready_o`` now describes the slot
       after a boundary on ``boundary_i``.
   * - ``make pnr`` of the whole design
     - Not run. The whole design synthesizes to 361,352 cells, past the
       40,000 cells that one layout takes, and the unit sizes are package
       constants, so there is no reduced-size build. Layout is run unit by
       unit instead.
   * - ``make pnr`` of the units past 40,000 cells
     - Not run. ``kun_store_buffer`` (121,062 cells), ``kun_shadow``
       (109,440), ``kun_checkpoint`` (52,356, of which 32 are macros),
       ``kun_bus`` (48,587) and ``kun_signature`` (47,561) are too large for
       one layout.
   * - ``make pnr`` of ``kun_policy``: no negative hold slack at the fast
       corner
     - Unmet. The layout stopped in clock-tree synthesis with a worst hold
       slack of -114.3 ps, after hold repair reached the flow's buffer limit.
       The worst endpoints are registers loaded straight from input ports,
       where the 50 ps minimum input delay is shorter than the clock insertion
       delay.
   * - ``make pnr`` of ``kun_compare``, ``kun_io`` and ``kun_rollback_seq``
     - Not run. ``kun_control`` and ``kun_ingress`` have been laid out with
       no negative slack.
   * - Undo banks in the whole-design synthesis
     - The sequencer holds ``restore_start_o`` low, so ``make synth`` removes
       the undo banks and the logic that only feeds them. Their timing in
       context is not measured until the rollback sequence is built.
   * - Recovery and removal of the synchronized reset
     - Not checked. A unit run takes ``rst_ni`` as a false path, and the
       whole design, where the synchronizer output is timed, has not been
       laid out.
   * - Gate-level simulation
     - Not run. The synthesized netlist has not been run through a top-level
       test, nor started from X in Icarus to check that every control output
       is known after reset.
   * - Device-range check on the leading core's data request
     - The sixteen 40-bit bound compares still lie between ``core0_dreq_i``
       and the ingress queue and skew-line registers, behind the core port's
       input delay. Only the range enables and the OR across the ranges are
       behind the registers. It was not among the failing paths of the
       whole-design synthesis, which had no negative slack.
   * - Top-level tests of a drain point compared before io takes it, and of
       the acknowledge limit with a held request
     - Both are covered by unit tests (io and sequencer). At the top level
       the first needs a program with more than 64 stores ahead of a store
       and a drain point that does not wait for them, and the second a store
       buffer full of unverified stores with the bus idle. No test program
       reaches either.
   * - Recovery latency, under 200 cycles
     - Met in the 33 runs of ``dv/top/test_rollback.py`` in ``make test``,
       with a worst of 71 and a mean of 63.4 cycles over 37 rollbacks, and
       checked by the same rollback monitor in every rollback of
       ``dv/top/test_counterexamples.py`` and
       ``dv/top/test_rollback_corners.py``. Detection is not visible at the
       ports and is taken as the cycle before ``halt_req`` rises, so a
       design that raised ``halt_req`` later than the specification allows
       would be measured short by the excess.
   * - mcycle across several rollbacks
     - The counter-mirror table of the interface specification does not say
       that the mcycle mirror takes the value a restore writes. If it does
       not, the mirror lags the cores by each rollback's halt time, and a
       later rollback can write an mcycle below the cores' own count. The
       rollback tests require that mcycle never moves backwards, and
       RollbackSeries (three rollbacks in one run) passes, but no test aims
       at a second rollback with a shorter quiesce than the first.
   * - Rollback target at the top level
     - Boundaries are not visible at the ports, so the rollback tests check
       only that the restored step lies between the last drain point
       completed before the halt and the faulty step, and that the restore
       matches Spike's state there. The policy tests (verification plan,
       section 2.9) check the restored count against the policy model where
       every older epoch has verified at detection. That it is the oldest
       unverified boundary in every case is checked in the checkpoint unit
       test only.
   * - Stall cycles of the drain-point waits
     - Not part of the stall target. A stall cycle is a cycle with a data
       request held by ``dreq_ready_o`` low, so a core that waits for the
       answer to a drain point is not stalled by that definition. The lock
       program waits so for most of its run and shows no stall cycle.
   * - Record valid upsets against the lane rule
     - Not injected. A valid flip that would leave lane 1 valid without lane
       0 waits for a cycle where it keeps the rule, because the ingress
       asserts the rule (``lane1_needs_lane0``) and stops the simulation,
       and the interface gives no outcome for such a record.
   * - Faults that find no site
     - 28 of the 1,088 faults of ``make inject`` never fire, each after a
       second try, because the program has no request, store or undo-word
       write left after the fault's share of it. They are reported and
       counted neither way.
   * - Shadow and undo-word upsets found late
     - The injection campaign waits at most 2,000 cycles for an upset shadow
       entry or undo word to be corrected, written again or freed. An upset
       still present at a later restore is charged to the fault that caused
       that restore.
   * - verible-verilog-lint
     - Not run in CI. Its default naming rule rejects the upper-case constant
       names of the house style.
   * - Cause 12 in ERR_INFO at the retry limit
     - Not seen at the top level. ERR_INFO keeps the first error reported,
       and the mismatch found at the limit is reported in its detection
       cycle, one cycle before the sequencer's cause 12. RetryLimit clears the
       log in every rollback halt and accepts either cause 12 in ERR_INFO, or
       the last mismatch there with ERR_COUNT 2, which counts cause 12 after
       it. The runs show the second.
   * - Core model at a halt without drain
     - The core model keeps a retired store that it has not yet transferred
       valid on the data port through the halt. A core abandons its
       outstanding requests at such a halt, so the counterexample and
       rollback corner tests drop that request once the core has
       acknowledged (``drop_requests_at_halt`` in
       ``dv/tb/counterexamples.py``). In a rollback the block also takes and
       discards a request presented while the core acknowledges, so the
       store never reaches the store buffer in the cycle in which
       ``halt_req`` falls, and RB-7 passes without the drop as well.
       ``dv/top/test_rollback.py`` runs the model as it is.
   * - Leading-core ready outputs in a rollback halt
     - The rollback monitor of ``dv/tb/rollback.py`` fails a run whose
       leading core sees ``dreq_ready_o`` or ``freq_ready_o`` high before
       its resume, while the interface keeps them low only until the core's
       ``halt_ack_i`` and discards what is taken after it. The counterexample
       and rollback corner tests leave that check out and hold the outputs
       low from the halt until the acknowledge instead.
   * - House style of local types
     - The bus, the control unit and the store buffer's load lookup take their
       state enums and packed structs from ``kun_bus_pkg``,
       ``kun_control_pkg`` and ``kun_sb_pkg``. Only the vector types of
       ``kun_sb_forward`` stay local, because its ``DEPTH`` parameter sizes
       them. The checkpoint, compare, ingress, io, sequencer, shadow and
       signature units and the epoch and drain blocks of the store buffer
       still declare their own. The move was made together with the split of
       the three longest files and covers those units only, and most of the
       others are being reworked for mode 2. The policy registers some
       outputs directly in ``_o`` ports. Behaviour is not affected.
   * - Store-gate check of ``make formal`` after the lookup split
     - Fails to elaborate. ``dv/formal/sb_gate.sby`` lists its sources itself
       and does not yet name ``rtl/pkg/kun_sb_pkg.sv`` and
       ``rtl/store_buffer/kun_sb_forward.sv``.
   * - Per-landing CI time
     - Met on a quiet machine and missed under load. ``.ci/run`` from a fresh
       clone, which calls ``make ci JOBS=8``, took 9 minutes 43 seconds on 8
       cores with little other load, and 16 minutes while other simulations
       held the load average between 13 and 40. The mutant stage ends with
       store-buffer row 13 and the eqy proof of row 23, and the test stage
       with the longest lock-program run. Row 13 took 861 s once at a load
       average of about 50, so the wall-clock limit of a mutant run is
       1,800 s.

4 Cover Points Not Reached
==========================

The cover points that no passing top-level run reaches are listed in the two
tables, each with the reason. The final top-level tests fail for any other
point that no passing run hits.

.. list-table:: Cover points not reached in modes 0 and 1
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Reason
   * - ``outstanding.m0f.read``
     - A core keeps at most 4 fetches outstanding (2-bit identifiers), and in
       modes 0 and 1 the cores resume after a halt only once AXI is idle, so
       no fetch master can have more than 4 reads outstanding. Outstanding
       reaches 4.
   * - ``outstanding.m1f.read``
     - As for ``outstanding.m0f.read``.
   * - ``outstanding.m0d.read``
     - A core keeps at most 8 data requests outstanding (3-bit identifiers),
       every read of a data master serves one of them, and in modes 0 and 1
       no read of an abandoned request is still outstanding when the cores
       resume, so no data master can have more than 8 reads outstanding.
       Outstanding reaches 8.
   * - ``outstanding.m1d.read``
     - As for ``outstanding.m0d.read``.

The points of mode 2 are listed from the runs of ``dv/top/test_policy.py``,
``dv/top/test_ecc.py`` and ``dv/top/test_cover.py``, which reach every other
point of mode 2 on their own.

.. list-table:: Cover points not reached in mode 2
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Reason
   * - ``change.0-2``
     - Only split-to-rollback in ``dv/top/test_rollback_corners.py`` switches
       from split mode to mode 2, and it fails on the mcycle it restores
       (section 2).
   * - ``escalation.12@2``
     - The mismatch that meets RETRY_LIMIT is logged with cause 3 even when
       the log was cleared in the rollback before it (section 2), so no
       ERR_INFO read shows cause 12.
   * - ``rollback.epochs.4@2``
     - The number of epochs a rollback discards is not visible at the ports.
       It is taken from the policy model in the policy tests, whose
       rollbacks discard one to three epochs. More need epochs left
       unverified behind stores that wait for the store buffer, where slots
       run short and the model no longer places the boundaries.
   * - ``rollback.epochs.5@2``
     - As for ``rollback.epochs.4@2``.
   * - ``rollback.epochs.6@2``
     - As for ``rollback.epochs.4@2``.
   * - ``rollback.epochs.7@2``
     - As for ``rollback.epochs.4@2``.
   * - ``rollback.epochs.8@2``
     - As for ``rollback.epochs.4@2``.
   * - ``stall.1@2``
     - A stall under cause 1 needs a request held behind a drain point at
       the head of the request queue. The core model presents nothing after
       a drain point until its response, which the data port allows but does
       not require, so no request waits behind one.
