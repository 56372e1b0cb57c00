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
       in the first 8 cycles after a change from mode 1, while the bank of a
       slot opened in mode 1 leaves the off state. Because a core holds
       at most 14 retired stores that have not transferred (interface, Data
       Port), such an epoch still holds at most STORE_THRESH + 16 stores and
       fits the buffer of 64. The interface, section 5.4, states this bound.
   * - Reduced sizes
     - ``SB_ENTRIES``, ``SHADOW_CSRS`` and ``AXI_OUTSTANDING`` of the top
       level scale the store buffer, the shadow list and the write and fetch
       limits (Interface, section 1.1). The reads of a data master stay
       bounded by the core's eight load IDs and the atomic engine, not by
       ``AXI_OUTSTANDING``. The undo banks keep their 96 words and the shadow
       index its 7 bits at fewer CSRs, because the RAM tiling and
       ``kun_rec_t`` do not follow the parameter. The smallest store buffer
       is 32 entries, because an epoch of St + 16 stores must fit it and St
       is at least 1.
   * - Halt acknowledge into the sequencer's timers
     - ``core<N>_halt_ack_i`` reaches the rollback sequencer's acknowledge
       timers (``wait_q`` of ``kun_rollback_seq_timer``) through the
       sequence's next-state logic, 20 levels of logic behind the core
       port's input delay. It is the one deep cone left from a core port.
       Counted in generic gates, unit by unit with Yosys and added across
       unit boundaries, every other core input reaches a register within
       about 12 levels, the deepest being the halt acknowledge into the stall
       counters. The last whole-design synthesis maps the path in 15 cells
       with +450.4 ps of slack, the 520 ps input delay included. Registering
       the acknowledges would delay each halt wait of the interface, section
       10, or for the timers alone the ACK_TIMEOUT count of section 3.6, by
       one cycle, so the path is left as it is.
   * - House style of local types
     - Every unit takes its state enums and packed structs from a package:
       ``kun_bus_pkg``, ``kun_control_pkg``, ``kun_compare_pkg``,
       ``kun_ingress_pkg``, ``kun_io_pkg``, ``kun_rollback_seq_pkg``,
       ``kun_signature_pkg``, ``kun_sb_pkg`` (load slots, epoch starts and
       drain records) and ``kun_ckpt_pkg`` (restore walk). Types that a
       module parameter sizes stay local: the vector types of
       ``kun_sb_forward`` (``DEPTH``), the source and read records of
       ``kun_ckpt_restore``, the queue and write records of
       ``kun_ckpt_banks`` and the slot index of ``kun_checkpoint``
       (``SLOTS``), and the write-stage record and entry vector of
       ``kun_shadow`` (``SHADOW_CSRS``), so the shadow has no package. Plain
       vector types also stay local (the store buffer's pointers, the CRC
       fold matrices and the shadow's code word). Every type in a unit
       package carries the ``kun_<unit>_`` prefix of its package.

2 Failing and Expected-to-Fail Tests
====================================

A test that fails stays in the suite, marked as an expected failure so that it
runs in CI without failing it. The table names each one.

.. list-table:: Expected failures in ``make test``
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Reason
   * - ``dv/top/test_targets.py`` store_loop at skews 1 and 4
     - The stall target is missed and cannot be met by this program with the
       testbench memory of the target runs. CNT_STALL0 (SB_FULL) reaches
       10.7% of CNT_CYCLES at skew 1 and 12.2% at skew 4, against 3%. The
       limit is the W channel. Every store is written as exactly one W beat
       (Interface, section 6.2), and the testbench memory raises WREADY in
       70% of cycles, so at most 0.7 stores per cycle reach AXI on average.
       At skew 1 the main loop presents its 2,304 stores in 3,512 cycles, of
       which 1,143 are stalled, so the core needs 2,369 cycles for them
       without stalls. At most 66 stores can wait without a write response
       (Interface, section 5.4), so the loop cannot end before
       (2,304 - 66) / 0.7 = 3,197 cycles and is stalled for at least 828.
       The run counts 219 cycles of cause 6, so at least 609 cycles of
       cause 0 remain, which is 7.3% of the 8,347 cycles the run would then
       take. Skew 4 gives 7.2% by the same count. In the cycles in which
       the store buffer refused a store, the W channel carried a beat or
       waited on WREADY in 91% at skew 1 and 82% at skew 4, where more of
       the buffer waits for verification. Mode 1 shows the same stall share. Cause 0
       therefore counts the memory's W backpressure once the store buffer
       has filled behind it. Keeping a burst open while its next store waits
       for room in the drain's beat queue cut the write transactions from
       1,169 to 910 (single beats from 439 to 274) but gave 11.2% and 12.3%,
       so it was not kept. Holding it open only while four or more older
       beats were queued gave the same figures.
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
     - Toggle and expression coverage are not measured. The four case arms
       of the size mask function of the store-buffer lookup are not
       measured, because Verilator 5.052 never counts an arm whose statement
       is a return (verification plan, section 9). The lines and branches
       that the tests can reach and do not are listed in section 5.
   * - Setup timing at 575 MHz of the whole design after layout
     - Not checked. The last ``make synth`` of the whole design meets the
       clock before placement with +214.0 ps and no failing endpoint, with
       ideal clocks and no wire parasitics (physical design, section 3). The
       whole design has not been laid out.
   * - Reduced sizes
     - Two top-level runs take the reduced build of ``dv/top/top_build.py``
       (32 store-buffer entries, 4 outstanding): store_loop in mode 1 and a
       store-data mismatch with rollback on the stores program in mode 2,
       both against Spike (``dv/top/test_reduced.py``). Every other test
       runs at the default sizes, and no unit test runs at a reduced size.
       ``SHADOW_CSRS`` below 32 is linted and elaborated (at 8) but not
       simulated, because the lockstep entry and restore checks of the
       testbench expect the full CSR list. No reduced design has been
       synthesized.
   * - ``make formal``
     - Fails on a loaded machine. In one ``make formal JOBS=3`` at a load
       average of 24 to 30 on the shared 8-core machine, the checkpoint
       ``cover`` run and the store buffer ``gate`` run reached their 1,800 s
       time-out, and the other four passed. The same two timed out in one
       ``make ci JOBS=3`` (verification plan, section 6). Run again at a
       load average of 8 to 17, the ``gate`` run passed in 381 s and the
       ``cover`` run timed out at step 56 of the 58 it needs, so it is
       expected to fail CI until it is made cheaper. No formal run has been
       made on an idle machine since the time-outs were added.
   * - Formal proofs at the product sizes
     - Not run. The proofs run at 4 checkpoint slots and 4 store-buffer
       entries, as the verification plan, section 6, gives.
   * - More than four live epochs in the store-gate proof
     - Not proved. The harness assumes at most four live epochs, while the
       product holds up to eight, one per checkpoint slot, and the start
       table of the store buffer has eight rows. The proof therefore never
       has more than three rows pending and never fills the table.
   * - Response to the leading core between the two resumes (RB-10)
     - Not reached at the ports. The invalidate clears the leading core's
       I-cache, and its first fetch beat after a resume arrives 7 cycles
       later with memory answering in one cycle, so nothing reaches it
       before the trailing core resumes at skew 4 or less. The RB-10 tests
       check the delay line with the load's data there when the exit's
       draining halt rises instead.
   * - ``make pnr`` of the whole design and of the units past 40,000 cells
     - Not run. The whole design synthesizes to 443,452 cells, past the
       40,000 cells of one layout. The reduced sizes of the interface,
       section 1.1, have not been synthesized or laid out.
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
       checked in the checkpoint unit test only. At the top level RB-11
       checks it for a bottom epoch that meets its verify condition around
       detection, where the cycle of its last compare is not visible, so
       the test checks one consistent cycle across a sweep.
   * - Last verification after an escalation at the ports
     - Not seen exactly. The escalation backlog sweeps bound each epoch's
       verify cycle by the runs that did and did not write its stores, and
       check the order and the rate of one epoch per cycle. Whether the last
       epoch verifies in the cycle after detection, and not a fixed number
       of cycles earlier or later, is not visible, because the compare and
       verify cycles have no port.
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
     - Not measured on a free machine. One ``make ci JOBS=3`` from an empty
       build folder took 5,096 s on the shared 8-core machine while two
       layouts, a synthesis and other simulations ran, at a one-minute load
       average of 11 to 36. It failed on the two formal time-outs and on the
       cover point ``amo.no_monitor@0``, which is now listed in section 4
       (verification plan, section 2.12). The tests below the formal runs'
       priority and the stages that keep going past a failure were added
       after that run and have not been timed.

4 Cover Points Not Reached
==========================

The cover points that no passing top-level run reaches are listed in the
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

The per-landing set of ``make test`` leaves out the tests marked ``full``.
The points that only those tests reach are listed in the table, and the
per-landing merge accepts them. ``make test-top`` fails if one of them is not
reached.

.. list-table:: Cover points not reached in modes 0 and 1 left to the full set
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Reason
   * - ``amo.no_monitor@0``
     - Reached only by SplitPrograms lock-atomics without an exclusive
       monitor, a run of the lock program in split mode that runs in
       ``make test-top`` alone.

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
   * - ``bank.at_detection.off@2``
     - In rollback mode the bank of every free slot is held in retention, so
       a bank is off in mode 2 only in the first 8 cycles after a change
       from mode 1, and a rollback's halt would have to fall there. Not
       reached in the runs of ``dv/top/test_policy.py``,
       ``dv/top/test_rollback.py`` and ``dv/top/test_rollback_corners.py``
       made after the banks changed. The runs of ``dv/top/test_ecc.py`` and
       ``dv/top/test_cover.py`` were not repeated.
   * - ``stall.3@2``
     - In rollback mode the bank of every free slot is held in retention, so
       the next slot's bank is off only in the first 8 cycles after a change
       from mode 1, and a store or drain point would have to wait for a slot
       there in a run that has stayed in mode 2 since its last counter clear.
       Not reached in the last full ``make test-top`` run.
   * - ``stall.4@2``
     - A cause 4 cycle is credited to mode 2 only by a run that has stayed in
       mode 2 since its last counter clear and in which the leading core holds
       a data request through a rollback's halt. Earlier full runs reached
       it. The last full ``make test-top`` run, made after the read stop at
       detection, the ingress queue that holds the raw request and the
       sequencer's acknowledge rules were added, did not, and which change
       removed the case has not been found.
   * - ``stall.1@2``
     - A stall under cause 1 needs a request held behind a drain point at
       the head of the request queue. The core model presents nothing after
       a drain point until its response, which the data port allows but does
       not require, so no request waits behind one.

5 Lines and Branches Not Reached
================================

The reachable lines and branches of ``rtl/`` that no run of ``make
coverage`` reaches are given in the table, each with the reason it has no
test. ``build/coverage/unreached.txt`` lists them after every run.

.. list-table:: Lines and branches not reached by ``make coverage``
   :header-rows: 1
   :widths: 34 66

   * - Line or branch
     - Reason
   * - ``kun_checkpoint``: the head start copied from a boundary that
       allocates the new head slot (five lines and one arm)
     - No test reaches it. Whether a boundary can allocate the slot that
       becomes the head in the same cycle has not been shown either way.
   * - ``kun_ckpt_restore``: error cause ``ERR_SHADOW_ECC`` of an
       uncorrectable word read by the restore walk
     - No unit or top-level test gives the restore walk an uncorrectable
       shadow word. Undo-word errors reach the same line.
   * - ``kun_policy_distance``: the saturated arm of ``saturating_inc``
     - The count is 32 bits wide, so it saturates only after 2^32 cycles
       without a resume.
   * - ``kun_dcls_top``: a second retry-limit source in the same cycle, left
       out of the error log
     - Needs two sources whose causes count against the retry limit to
       report in the same cycle once the retries are spent. No test makes
       two such reports coincide.
