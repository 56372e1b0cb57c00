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
   * - Rollback sequence: halt and quiesce after a mismatch, restore walk driven
       by the sequencer, minstret and mcycle restore, replay on re-execution,
       retry counting and escalation after RETRY_LIMIT
     - The checkpoint unit's restore walk, the undo banks and the io unit's
       replay buffer are built and unit-tested, but the sequencer does not run
       the rollback. In mode 2 a mismatch escalates as in mode 1.
   * - Switch between the two lockstep modes at a boundary
     - The sequencer applies a change between modes 1 and 2 at once, not at the
       first boundary whose slot's bank has reached retention.
   * - CNT_REPLAY and CNT_ROLLBACK
     - Both stay 0, because no replay or rollback happens yet.
   * - Stall causes 3 (bank wake) and 4 (rollback), and cause 2 for a drain
       point waiting for a slot
     - Such stalls are counted as cause 1 (drain point), 2 (store-threshold
       hold) or 6 (bus).
   * - At most STORE_THRESH stores in an epoch
     - The store hold keeps the open epoch's share of the store buffer at
       STORE_THRESH, but a store is presented no earlier than it retires, and
       retirement has no backpressure. A threshold boundary that cannot be
       placed when it is due lets the stores retired meanwhile join the
       epoch. It waits for a free slot, and in rollback mode for the next
       slot's undo bank, which leaves the off state about ten cycles after
       the previous boundary. Because a core holds at most 14 retired stores
       that have not transferred (interface, Data Port), such an epoch still
       holds at most STORE_THRESH + 16 stores and fits the buffer of 64.
   * - Back-to-back device stores in rollback mode
     - No boundary is placed in the cycle after another in mode 2, because
       the slot after the next one has its undo bank off and cannot be
       opened. The boundary between two adjacent device stores is then merged
       with the one after the second store. A pair can need boundaries in
       three consecutive cycles, so the banks of the two slots beyond the
       next one would have to be out of the off state, while the
       architecture keeps only the next slot's bank there. In both modes two
       device stores retired in one cycle share the boundary after the second
       one, as the interface specification allows.
   * - Counter mirrors for minstret and mcycle
     - Specified with the rollback sequence (interface, Rollback Sequence) and
       not built. They are needed only by the restore.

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
   * - ``dv/top/test_counterexamples.py`` RB-1, RB-2, RB-3, RB-6, RB-7, RB-8,
       RB-9, SG-1, SG-2
     - Each needs the rollback sequence, which is not built: mode 2 escalates on
       a mismatch.
   * - ``dv/top/test_counterexamples.py`` RB-4
     - Needs the rollback sequence (quiesce with a device load or an AMO on the
       bus).
   * - ``dv/top/test_counterexamples.py`` SG-4, SG-5
     - Both run in mode 2, where a boundary can follow another only after
       about ten cycles, and the core model retires stores without waiting
       for them to be presented. Epochs then hold more than STORE_THRESH
       stores (section 1). SG-4 counts 42 epochs for 80 stores at a
       threshold of 1. In SG-5 the 32 stores written are exactly those of
       the 7 verified epochs, which hold 3 to 5 stores each, so no
       unverified store reached AXI.
   * - ``dv/unit/policy`` ``adjacent_device_stores_rollback``
     - Back-to-back device stores in rollback mode (section 1). Marked
       ``expect_fail`` in cocotb.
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
   * - Line and branch coverage, and the cover points of mode 2
     - CI adds them once the rollback mode runs at the top level. The cover
       points of modes 0 and 1 are collected in every top-level run, and
       those not reached are listed in section 4.
   * - Formal in CI
     - ``make formal`` runs outside CI. It proves the checkpoint stack
       invariants at four slots (unbounded) and checks the store gate and the
       in-order drain of a four-entry store buffer to a bounded depth of 14
       cycles from reset. An unbounded store-gate proof has not finished.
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
     - Needs the rollback sequence.
   * - Stall cycles at most 3% in error-free rollback mode
     - Not measured. The lockstep tests print the leading core's stall counts
       and CNT_STALL per program in mode 1 only.
   * - Undo banks out of the active state for 70% of bank-cycles; checking
       units gated for 99% of cycles in split mode
     - Not measured. CNT_BANK and CNT_GATED exist but no test reads them
       against the target yet.
   * - 99% of single transient injections recovered
     - Needs the rollback sequence.
   * - verible-verilog-lint
     - Not run in CI. Its default naming rule rejects the upper-case constant
       names of the house style.
   * - Top-level write error in mode 2
     - The top-level write error tests run in mode 1. In mode 2 only SquashWait
       (SG-5) injects SLVERR at the top level, and it is expected to fail.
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

The cover points of modes 0 and 1 that no top-level test reaches are listed in
the table, each with the reason. The final top-level test fails for any other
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
