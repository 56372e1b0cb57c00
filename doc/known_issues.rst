..
   ============================================================================
   known_issues.rst
   Features not yet built, checks not yet run
   ============================================================================

============================
Kununurra-DCLS Known Issues
============================

The table lists every feature not yet built, every check not yet run and every
target not yet measured, each with its reason.

.. list-table:: Known issues
   :header-rows: 1
   :widths: 45 55

   * - Issue
     - Reason
   * - Checking units not yet built: ingress lockstep path, signature,
       shadow, checkpoint, store buffer, policy, io, and the rollback sequencer
       beyond split start
     - Built in order after the split-mode path. The top level holds shells
       for them.
   * - Compare is built and unit-tested but not yet exercised at the top level
     - It needs the ingress lockstep path to receive requests.
   * - Lockstep modes (detection only and rollback) not yet available
     - They need every checking unit.
   * - No top-level test in the suite yet
     - The split-mode tests are being written. Lockstep tests wait for the
       checking units and the core model.
   * - Core model replaying Spike traces into the core ports not yet written
     - Needed first by the top-level tests.
   * - Formal proofs not yet run
     - The store buffer and checkpoint unit they cover are not built.
   * - Coverage not yet run
     - CI adds it once every unit runs at the top level.
   * - Mutant runs not yet made
     - A unit's share joins CI when its own tests first pass.
   * - make synth and make pnr not yet run
     - The full design is not yet built. No timing or area figure is claimed.
   * - None of the four targets measured yet
     - Each needs lockstep operation, or split mode at the top level for the
       gating figure.
