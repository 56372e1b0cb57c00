..
   ============================================================================
   index.rst
   Documentation contents
   ============================================================================

=====================
Kununurra-DCLS
=====================

Kununurra-DCLS is a dual-core lockstep and rollback subsystem for two RV64GC
cores. It runs the cores split or in delayed lockstep with a skew of 1 to 4
cycles, checks each epoch with a retirement signature and field-wise request
comparison, gates stores until their epoch verifies, and in rollback mode
restores both cores to the last verified checkpoint after a transient mismatch.
All three modes are built: split, detection-only lockstep and rollback.

The documents are listed in the table.

.. list-table:: Documents
   :header-rows: 1
   :widths: 30 70

   * - Document
     - Content
   * - `Interface <interface.rst>`_
     - Ports, timing, modes, register map, fault pair and ordering rules. It
       is the specification that the tests are written from.
   * - `Architecture <architecture.rst>`_
     - Units, data flow, epochs and checkpoints, store path, rollback, policy,
       timing and area plan
   * - `Units <units.rst>`_
     - Job, port groups, pipeline and state of each unit
   * - `Physical Design <physical.rst>`_
     - Synthesis and layout flow, constraints, cell counts, timing and worst
       paths on ASAP7
   * - `Model Checking <model_checking.rst>`_
     - Murphi models of the rollback handshake and the store gate, their
       results, rules and counterexamples
   * - `Verification Plan <verification_plan.rst>`_
     - Testbench, tests and their status, cover points, invariants, targets,
       formal, mutants and coverage
   * - `Design Review <design_review.rst>`_
     - Failing cases found in review and by the models, their fixes and
       covering tests
   * - `Known Issues <known_issues.rst>`_
     - Features not yet built and checks not yet run
