..
   ============================================================================
   known_issues.rst
   Features not yet built, failing tests, checks not yet run
   ============================================================================

============================
Kununurra-DCLS Known Issues
============================

1 Limitations of the Design
===========================

Split mode, lockstep with detection only and lockstep with rollback are built.
The table lists where the design as built departs from what a user could
expect, or from a review finding that is still open.

.. list-table:: Limitations
   :header-rows: 1
   :widths: 40 60

   * - Item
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
       fits the buffer of 64. The interface, section 5.4, states this bound.
   * - Device stores close together in rollback mode
     - The banks of the next two free slots are held in retention, so two
       boundaries can follow in consecutive cycles, but a third waits for its
       slot's bank to leave the off state, which takes 8 cycles. Two device
       stores retired in consecutive cycles, each alone in its cycle and after
       another instruction of the same epoch, need boundaries in three
       consecutive cycles, and the boundary after the second store is then
       placed late. Bracketing such a pair would need the banks of the next
       three free slots in retention. The stores are still gated and written
       once, only later. In both modes two device stores retired in one cycle
       share the boundary after the second one, as the interface allows.
   * - Reads of requests taken before a rollback
     - A normal load or a fetch taken in the cycles before detection can still
       be in the store buffer's lookup or the fetch master when the halt
       rises, and its AXI read is issued after ``halt_req``. The quiesce waits
       for it by lasting at least 10 cycles and by the bus idle flags, and its
       response is dropped, so no core sees it. The injection campaign shows
       it once as a fetch (``fences``, seed 502, skew 3).
   * - Stores still written after an escalation
     - The interface specification, section 5.7, says that a store is still
       written when its epoch and every older one met the verify condition
       by the detection cycle. Verification stops two cycles after
       detection and the checkpoint unit verifies one epoch per cycle, so
       when three or more epochs met the condition but waited behind an
       older one, the youngest of them do not verify and their stores are
       dropped. No unverified store is written. Found by reading the RTL and
       not tested.
   * - Device access issued in the cycle after detection
     - The io unit can issue a device load or atomic that met its conditions
       in the detection cycle, one cycle after the halt decision. The access
       depends on verified state only, is waited for by the quiesce and is
       kept for replay.
   * - Device-range check on the leading core's data request
     - The sixteen 40-bit bound compares still lie between ``core0_dreq_i``
       and the ingress queue and skew-line registers, behind the core port's
       input delay. The last whole-design synthesis shows these paths with
       positive slack (+21.9 ps and up).
   * - Sizes as package constants
     - The store-buffer depth, the shadow's CSR list and the outstanding
       limits are package constants, not parameters of the top level, so
       there is no reduced-size build for layout.
   * - House style of local types
     - The bus, the control unit and the store buffer's load lookup take their
       state enums and packed structs from ``kun_bus_pkg``,
       ``kun_control_pkg`` and ``kun_sb_pkg``. Only the vector types of
       ``kun_sb_forward`` stay local, because its ``DEPTH`` parameter sizes
       them. The checkpoint, compare, ingress, io, sequencer, shadow and
       signature units and the epoch and drain blocks of the store buffer
       still declare their own.

2 Failing and Expected-to-Fail Tests
====================================

A test that fails stays in the suite, marked as an expected failure so that it
runs in CI without failing it. The table names each one.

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
   * - ``dv/top/test_targets.py`` store_loop at skews 1 and 4
     - The stall target is missed. store_loop presents about one store every
       two cycles, the store buffer fills and CNT_STALL0 (SB_FULL) reaches
       10.7% of CNT_CYCLES at skew 1 and 12.2% at skew 4, against 3%. Mode 1
       shows the same share, so the cause is the drain rate of short bursts
       and not the rollback logic. Not yet worked on.
   * - ``dv/top/test_inject.py`` fences at skew 3, seed 502, and in
       ``make inject`` the runs csr at skew 1 (seed 5012), fp at skews 3 and
       4 (5030, 5031), muldiv at skew 4 (5043) and stores at skew 4 (5059),
       and ``test_inject_case`` fences-skew3-s502-fault7
     - The read issued after ``halt_req`` of section 1. The test holds the
       block to no new AXI read after the halt, which the design does not
       meet for requests taken before detection. Every injection of these
       runs recovers.
   * - ``dv/top/test_errors.py`` InterruptAtBoundary with the fp program
       (seed 77, skew 3)
     - A stimulus gap, not a design failure. The irq0_i changes aimed at the
       boundaries reached every cycle offset from two before to two after a
       boundary except one after, which the test requires. Both cores saw
       every change at the same retirement count, SKEW cycles apart.

3 Checks Not Yet Run
====================

The table lists every check of the verification and sign-off rules that has not
been run or not been met, and what the tests cannot observe.

.. list-table:: Checks not yet run or unmet
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Reason
   * - Line and branch coverage
     - Not measured. The cover points of every mode are collected in every
       top-level run, and those not reached are listed in section 4.
   * - Setup timing at 575 MHz of the whole design
     - Unmet in the last run of ``make synth``, on the current RTL: worst
       slack -60.5 ps, total -120.7 ps, 3 endpoints, all in the
       store buffer's forwarding stage, where ABC mapped the 64-entry
       lowest-set-bit pick of ``s2_unc_q`` as an OR ripple. That logic is
       unchanged and had +241.4 ps in the run before, which failed only in
       the mcycle mirror (-8.5 ps). The counter mirrors and the signature
       retirement counts now carry into their high halves from a registered
       flag and pass. A two-level pick has not been built. The timing is
       taken before placement, and the whole design has not been laid out
       (physical design, section 3).
   * - Formal in CI
     - ``make formal`` runs outside CI. Its proofs run at 4 checkpoint slots
       and 4 store-buffer entries, leave the AXI channels and the restore
       data out, and assume at most four live epochs in the store-gate proof
       (verification plan, section 6).
   * - Counterexamples RB-10 and RB-11 of the rollback model
     - No top-level test yet. The model checking document gives the case
       each one needs.
   * - ``make pnr`` of the whole design and of the units past 40,000 cells
     - Not run. The whole design synthesizes to 444,820 cells, past the
       40,000 cells of one layout, and there is no reduced-size build.
   * - ``make pnr`` of ``kun_policy``: no negative hold slack at the fast
       corner
     - Unmet on older RTL. The layout stopped in clock-tree synthesis with a
       worst hold slack of -114.3 ps, after hold repair reached the flow's
       buffer limit. The worst endpoints were registers loaded straight from
       input ports, where the 50 ps minimum input delay is shorter than the
       clock insertion delay.
   * - ``make pnr`` of the other units since the rollback sequence
     - Not run. ``kun_control`` and ``kun_ingress`` were laid out with no
       negative slack before the rollback sequence was built.
   * - Recovery and removal of the synchronized reset
     - Not checked. A unit run takes ``rst_ni`` as a false path, and the
       whole design, where the synchronizer output is timed, has not been
       laid out.
   * - Gate-level simulation
     - Not run. The synthesized netlist has not been run through a top-level
       test, nor started from X in Icarus to check that every control output
       is known after reset.
   * - Scan test mode
     - ``test_mode_i`` is checked by lint and elaboration only. The testbench
       ties it low, and no test drives it high.
   * - Top-level tests of a drain point compared before io takes it, and of
       the acknowledge limit with a held request
     - Both are covered by unit tests (io and sequencer). At the top level
       the first needs a program with more than 64 stores ahead of a store
       and a drain point that does not wait for them, and the second a store
       buffer full of unverified stores with the bus idle. No test program
       reaches either.
   * - Rollback target at the top level
     - Boundaries are not visible at the ports, so the rollback tests check
       that the restored step lies between the last drain point completed
       before the halt and the faulty step, and that the restore matches
       Spike's state there. The policy tests check the restored count
       against the policy model where every older epoch has verified at
       detection. That it is the oldest unverified boundary in every case is
       checked in the checkpoint unit test only.
   * - Boundaries between two rollbacks
     - Not seen at the ports. The policy tests see one boundary exactly per
       rollback, the end of the same epoch within 64 instructions, the epoch
       identifiers modulo 16 and the final CNT_EPOCHS, so a boundary
       misplaced and then corrected before the next rollback goes unseen.
   * - Recovery time at the ports
     - Detection is not visible at the ports and is taken as the cycle before
       ``halt_req`` rises, as section 10 of the interface gives it, so a
       design that raised ``halt_req`` later would be measured short by the
       excess.
   * - Two strobe copies of one buffered byte upset
     - Not tested. The interface gives the outcome of a single strobe upset
       only.
   * - Rollback with an LR and its SC on either side of the target, and of a
       completed FENCE
     - Not tested at the top level. A rollback clears the reservation, so
       the SC then fails, which the trace-replaying core model cannot follow.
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
   * - Per-landing CI time
     - Above the ten-minute aim and the half-hour aim once the rollback tests
       were added. The figure is in the verification plan.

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
``dv/top/test_ecc.py`` and ``dv/top/test_cover.py``. These reach every other
point of mode 2 except ``change.0-2@2`` and ``escalation.12@2``, which the
split-to-rollback and retry-limit cases of ``dv/top/test_rollback_corners.py``
reach.

.. list-table:: Cover points not reached in mode 2
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Reason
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
