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
   * - Stall causes 2 (no free slot), 3 (bank wake) and 4 (rollback)
     - Such stalls are counted as cause 1 (drain point) or 6 (bus).
   * - Stores stalled while a store-threshold boundary is pending
     - The policy places the threshold boundary after the instruction that
       reaches STORE_THRESH, but a store that arrives before the boundary is
       placed joins the epoch, so an epoch can hold STORE_THRESH + 1 stores.
       With STORE_THRESH at most 48 the buffer of 64 cannot fill with one epoch.
   * - Back-to-back device stores in rollback mode
     - The policy places no boundary while one is still on its output in mode 2,
       so one of two adjacent device stores can lose a bracketing boundary.
   * - minstret after a restore
     - The retirement count counts records with last set, trap records
       included, while minstret counts retired instructions. A restore from the
       retirement count would give a different minstret than the program
       expects. The rule has to change before the rollback is built.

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
     - An epoch can hold STORE_THRESH + 1 stores (section 1).

3 Checks Not Yet Run
====================

The table lists every check of the verification and sign-off rules that has not
been run, and every target not yet measured.

.. list-table:: Checks not yet run
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Reason
   * - Coverage (line, branch and cover points)
     - CI adds it once the rollback mode runs at the top level.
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
   * - Top-level write error in lockstep
     - The escalation on a write error response in modes 1 and 2 is checked
       by the sequencer and store-buffer unit tests. A top-level lockstep test
       that injects SLVERR on a drained store is not yet written.
   * - Per-landing CI time
     - ``.ci/run`` takes about 15 minutes on 8 cores against an aim of ten,
       mostly the mutant runs and the top-level simulations.
