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
   * - Device store with an uncorrectable written byte
     - Such a store leaves without an AXI transaction and the error
       escalates (Interface, section 5.5). Its address waits at AW for its
       own decoded beat and for the data of every older burst, which adds
       one cycle to the drain of a lone device store (Interface, section
       6.5). The store-gate proof shows that a device store's address goes
       out only with its own beat, not marked for drop, at the head of the
       beat queue. That a beat marked for drop never reaches W is checked
       by an assertion in simulation only and is not part of the proof.
       A normal store with an uncorrectable written byte is still written
       with every strobe low, which changes no byte.
   * - SC address in the AW slice at detection
     - An SC whose write address entered the AW slice of set 0 before the
       detection cycle is presented on AW after it when an earlier address
       still waits there with AWREADY low. The write runs to its response.
       In mode 2 a write that went through is kept in the replay buffer and
       a refused one leaves memory unchanged (Interface, section 9.2). In
       mode 1 the write, which had compared equal behind verified epochs,
       reaches memory. The Interface, section 5.7, gives no rule for when
       the write of an SC issued before detection may appear on AW.
   * - Logic depth left after the last fixes
     - A reading of the last fixes found paths that are deeper than their
       neighbours and were not shortened: the read stop now takes the
       acknowledge time-out, which is decoded from ``core_halt_ack_i``
       through the timer compare, and drives the AR and AW slices, the
       load ready and the reservation clear in the same cycle; the policy's
       ``retired_ones`` flag waits for the low half's sum; the compare's
       error address is picked by a decode of the same stage; and the RAM
       wrapper's supply compares ``pwr_req_i`` after the state's next value.
       The whole-design synthesis and the unit layouts meet the clock with
       them.
   * - Atomic read behind a waiting load
     - The read of a device load, AMO or LR enters the AR slice of its data
       master only while the slice is empty, so that it is on AR in the next
       cycle and a read stop never finds it in the skid entry. When a normal
       load already waits on AR with ARREADY low, the atomic read enters
       only after that load's handshake and reaches AR one cycle later than
       the skid entry would allow. The figures of the Interface, section
       6.5, assume nothing ahead of the request, so they hold.
   * - Two uncorrectable store addresses in one drain cycle
     - The header path reads two entries a cycle. When both have an
       uncorrectable address, only the older is logged in ERR_ADDR and
       ERR_INFO. Both are dropped and the error escalates.
   * - Entry reuse after a load
     - An entry freed by its write response is held from reuse while a load
       taken in the last two cycles is in its lookup (Interface, section
       5.5). The compare runs one cycle after the load is taken and the read
       reaches AR no earlier, so one cycle of that hold is more than the
       data needs. It costs at most one cycle of buffer capacity after a
       load.
   * - Halt acknowledge into the sequencer's timers
     - ``core<N>_halt_ack_i`` reaches the rollback sequencer's acknowledge
       timers (``wait_q`` of ``kun_rollback_seq_timer``) through the
       sequence's next-state logic, 20 levels of logic behind the core
       port's input delay. It is the one deep cone left from a core port.
       Counted in generic gates, unit by unit with Yosys and added across
       unit boundaries, every other core input reaches a register within
       about 12 levels, the deepest being the halt acknowledge into the stall
       counters. The whole-design synthesis of the final RTL lists no
       acknowledge path into the timers among its 20,000 worst endpoints;
       its worst path from a halt acknowledge runs from
       ``core0_halt_ack_i`` into the data master's AR slice in 16 cells with
       +538.8 ps of slack, the 520 ps input delay included. Registering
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

A design review read every RTL file of the block against the Units document
and the Interface specification. Its findings that were fixed are in the
Design Review document. The table lists those left open, each from reading
the code unless it says otherwise. None has a failing test.

.. list-table:: Review findings left open
   :header-rows: 1
   :widths: 40 60

   * - Finding
     - State and reason
   * - STORE_THRESH lowered in an open epoch
     - The store hold of ``kun_policy`` uses the smaller of the live
       STORE_THRESH and the open epoch's copy, while the threshold boundary
       uses the copy fixed when the epoch opened (Interface, section 5.9).
       Lowered mid-epoch, the hold stops taking stores at the new St while
       the boundary still waits for the old St in retired stores, so the
       epoch ends only on its STORE_AGE trigger, up to 65,535 cycles later.
       It is a stall once per such write, not a hang. Holding on the epoch's
       copy alone is the fix; it lies on the policy's tightest path and was
       not made.
   * - No time limit on the restore walk
     - The rollback sequencer waits in the restore without a limit for every
       dirty undo bank to wake and for ``restore_done``. A bank whose power
       switch never reports would leave both cores halted. The banks are
       the flop or macro models of ``kun_sram``, which always wake in 8
       cycles, so only a hardware fault outside the model reaches it. An
       ACK_TIMEOUT count in the restore state with its own escalation cause
       is the fix.
   * - Unit outputs on the checking clock read on the free-running clock
     - The error reports of the compare, signature, shadow, io, checkpoint
       and store buffer, and ``ecc_corrected_o`` of the shadow, hold their
       last value while the checking clock is gated in split mode, and
       ``kun_control`` reads them on ``clk_i``. The enable is registered, so
       the gated units see one edge in the first split cycle, and a strobe
       raised on that edge would stay high through split mode, counting in
       ERR_COUNT or CNT_ECC in every cycle. Only a correctable upset found
       by the shadow scrub in that one cycle raises one. Qualifying those
       strobes with a registered copy of the enable in the top level is the
       fix.
   * - Load taken in the detection cycle
     - ``ld_ready_o`` of the store-buffer lookup is not qualified by its
       flush or read stop, while its accept is, so a load handed over in
       the cycle of a detection, or after an escalation, is dropped without
       a slot or a response. Each such case is followed by a halt without
       drain, so no core waits for the load. An assertion or the qualified
       ready is the fix.
   * - Escalation in the last cycle of a mode 2 exit
     - The sequencer cannot roll back in SEQ_EXIT_LOAD, so a mismatch in
       that one cycle escalates, while the Interface specification, section
       5.8, says a mismatch during a mode 2 exit starts a rollback.
   * - FENCE ordering of device stores in split mode
     - In lockstep a FENCE waits for every older store when ``pred.w`` or
       ``pred.o`` is set, and in split mode only for ``pred.w`` or a
       FENCE.I, so a split-mode ``fence o,i`` does not wait for an older
       device store's write response. The Interface specification, section
       9.1, names ``pred.w`` only.
   * - LR/SC in split mode without an exclusive monitor
     - Each AXI set keeps its own reservation. When the slave answers an LR
       with OKAY, as one without an exclusive monitor does, a store of the
       other core to the reserved address does not clear it, and the SC
       succeeds. Atomicity across the two split cores then depends on the
       interconnect.
   * - Self-test under continuous traffic
     - The compare injects self-test steps in idle cycles only, so a lockstep
       stream without an idle cycle keeps SELFTEST_BUSY set with no limit
       and no report.
   * - Halt acknowledge into the port readies
     - ``core<N>_halt_ack_i`` reaches the same core's request readies and
       response valids in ``kun_ingress`` with no register between them. A
       core that forms its acknowledge from one of those signals would
       close a combinational loop. The Interface specification, section 3.6,
       does not require the acknowledge to come from a register.
   * - Error log contents of some causes
     - The Interface specification, section 7.6, gives ERR_ADDR for causes
       1 and 2, but not what the epoch field holds for them, nor either
       field for cause 9. Compare errors log epoch 0, and shadow ECC errors
       log the epoch of the last record written, which after a restore need
       not be the poisoned entry's.
   * - Deep combinational paths
     - Read, not timed: in ``kun_ingress`` the queue head, the eight device
       range compares, the route and the store-buffer and io readies back
       to the queue pop form one path, and in ``kun_bus_split`` the sixteen
       same-word compares of the write table, the hazard and the load
       handshake back to the read queue. The second store's join of the
       drain (``kun_sb_drain``) follows the first through a 34-bit compare.
       The policy's store hold chains a minimum on ``cfg_i``, a 32-bit add
       and two subtracts, 29 cells with +293.5 ps in the synthesis of the
       final RTL (physical design, section 4).
   * - Code kept for checks only
     - ``issued_q`` (64 flops) and the 32-bit ``corrected_count_q`` of
       ``kun_store_buffer`` are read only by assertions and by the
       testbench, and are synthesized. Wide data registers of the compare,
       the ingress record format and the signature delay line take the
       asynchronous reset that only their valid bits need, which loads the
       reset tree.
   * - Style points
     - ``verible-verilog-format --verify`` fails on ``kun_bus_lane_extract``,
       ``kun_sb_lookup`` and ``kun_policy``, and no make target checks
       formatting. A few lines exceed 100 characters. Some
       widths are literals rather than named (the compare's field-diff
       masks, the ingress format's destination index, the atomic engine's
       lane pick, register fields of ``kun_control_regs``, the size masks of
       ``kun_pkg``, the lookup's lane pick and the drain's word index).
       ``kun_sb_wait`` has a cover and no assertion. ``kun_dcls_top`` is
       1,062 lines, most of them ports and instances. ``kun_io`` keeps
       ``cfg_i`` and ``req_device_i`` and ``kun_control`` keeps ``skew_i``
       unread, and the waiver's reason for ``cfg_i`` of io names a check io
       does not have. ``rtl/ingress/kun_ingress.f`` leaves out the device
       matcher it uses, which its unit test adds.
   * - Policy epoch numbering and the checkpoint's slot count
     - ``kun_policy`` numbers epochs modulo eight, while ``kun_checkpoint``
       wraps at its ``SLOTS`` parameter. The top level always builds eight
       slots; only the formal harness builds four, with its own epoch
       source.
   * - Restore busy flag
     - ``busy_o`` of ``kun_ckpt_restore`` looks at the valid flags of lane 0
       only. When lane 0's last word is dropped as uncorrectable, busy falls
       while lane 1 may still write. That error escalates and freezes the
       checkpoint, so no commit follows.

2 Failing and Expected-to-Fail Tests
====================================

A test that fails stays in the suite, marked as an expected failure so that it
runs in CI without failing it. The table names each one.

.. list-table:: Expected failures in ``make test``
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Reason
   * - ``dv/top/test_targets.py`` store_loop at skews 1 and 4 with each
       ready lowered in 30% of cycles
     - Not the target figure, which is measured at full rate (next
       paragraph), but listed because it misses 3%. At the reset St of 16,
       causes 0 to 5 reach 3.84% of CNT_CYCLES at skew 1 (259 cycles of
       cause 0 and 62 of cause 2 in 8,361) and 5.20% at skew 4 (397 and 41
       in 8,430) (the store_loop runs of ``make test-targets`` with
       backpressure). A cycle in which the SoC takes a W beat while the
       buffer is full is cause 0 (Interface, section 7.7), so these runs
       charge part of the W channel's limit to the subsystem. At St 32 the
       same runs gave 6.64% and 7.14% after the drain rework, and 7.34% and
       8.32% before it.

       At full rate store_loop missed the target at St 32 with 9.54% at
       skew 1 and 10.17% at skew 4, almost all cause 0. A run at St 32 and
       skew 1 with the store buffer, drain and port signals sampled in every
       cycle (not part of the repository) found each store waiting 32.4
       cycles on average for its epoch to verify, out of 89.5 cycles in the
       buffer, so 64 entries carried only about 0.7 stores per cycle, and
       the 16-write limit was never reached. Two changes were made: the
       drain reads two entries a cycle (9.54% at St 32, from 10.62% before
       it), and the reset St is 16, which gives 1.73% at both skews. The
       settings measured on store_loop at full rate are listed in the
       table, with STORE_AGE 256 unless given (``RollbackTargets`` with
       ``KUN_STALL=0`` and the seeds of ``make test-targets``).

       .. list-table:: store_loop at full rate
          :header-rows: 1
          :widths: 40 30 30

          * - Setting
            - Skew 1
            - Skew 4
          * - St 32
            - 9.54%
            - 10.17%
          * - St 24
            - 3.80%
            - 6.82%
          * - St 20
            - 1.36%
            - 2.71%
          * - St 16
            - 1.73%
            - 1.73%
          * - St 12
            - 2.31%
            - 2.31%
          * - St 8
            - 3.47%
            - 3.46%
          * - St 32, STORE_AGE 32
            - 3.36%
            - 7.10%
          * - St 32, STORE_AGE 16
            - 0.00%
            - 0.00%

       St 16 is the highest value measured that leaves no cycle of cause 0
       at either skew, and below it the cause 2 cycle of each threshold
       boundary outweighs the shorter wait. STORE_AGE 16 was not made the
       reset value, because the boundary policy model of the testbench does
       not place store-age boundaries, and the top-level tests that keep the
       reset STORE_AGE could then meet boundaries that the model does not
       predict.
   * - ``dv/top/test_targets.py`` stall figure, fences: cover, fences and
       outstanding at skews 1 and 4, at full rate (``test_rollback_targets``)
       and with backpressure (``test_split_targets``)
     - Missed. The counted share is 0.00% in every run, and the share of
       cycles added over the split-mode pair is 16.82% and 17.46% for cover,
       17.46% and 18.67% for fences and 14.29% and 14.75% for outstanding at
       full rate, and 16.15% and 16.76%, 18.14% and 18.69%, and 12.56% and
       13.71% with backpressure (``make test-targets``). The port accounts
       measure the cause. The cycles in which the core model retires nothing
       while its head step waits for a fence grow most in every pair: by 642
       and 656 in cover, against 546 and 571 extra cycles, by 117 and 125 in
       fences, against 129 and 140, and by 65 in outstanding, against 79 and
       82. A fence with ``pred.w`` is answered once every older store is
       written and acknowledged (Interface, section 9.1). In mode 2 those
       stores wait in the store buffer until the epoch that the fence closes
       has verified, so each fence waits for the verification, the drain and
       the 40-cycle B response. A cover fence is answered 52 to 53 cycles
       after its handshake against 6 in split mode, where the run's stores
       were acknowledged before it, a fences fence 40 to 41 against 25, and
       the one FENCE of outstanding 68 against 3. The SC waits of cover grow
       by 51 and 57 cycles, and the load and fetch waits by at most 8. The
       fence has been taken when it waits, so none of these cycles is a
       stall cycle of the counters (Interface, section 7.7).
   * - ``dv/top/test_targets.py`` stall figure, device loads: device at
       skews 1 and 4, at full rate (``test_rollback_targets``) and with
       backpressure (``test_split_targets``)
     - Missed. The counted share is 0.00%, and the added share is 18.82%
       and 20.57% at full rate and 18.45% and 19.99% with backpressure
       (``make test-targets``). At full rate the retirement waits on the 82
       device loads grow by 1,387 and 1,538 cycles, against 1,314 and 1,468
       extra cycles. A device load reaches AR 32.6 and 34.5 cycles after its
       handshake in mode 2 against 16.7 in split mode. The lockstep path of
       15 cycles with the open epoch empty (Interface, section 6.5), the
       close and verification of an open epoch that holds retired
       instructions, and the drain-point waits of section 5.6 make the
       difference, and the waits grow with the skew.
   * - ``dv/top/test_targets.py`` stall figure, fetches: csr at skew 4, full
       rate (``test_rollback_targets``)
     - Missed. The added share is 3.70%, 243 cycles against 234, and 2.50%
       at skew 1 (``make test-targets``). The retirement waits on fetches
       grow by 5 cycles, as a fetch reaches AR 2 cycles after its handshake
       against 1 (Interface, section 6.5) on 7 fetches. The other 4 cycles
       are the skew, because the counters are read once both cores have
       finished, and the skew 1 run is 3 cycles shorter with the same
       accounts. With backpressure the pair adds 1.14% at skew 4.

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
       of the size mask function of the store-buffer lookup, and the
       LOAD_BUSY arm of its slot-state function with its three returns, are
       not measured, because Verilator 5.052 never counts an arm whose
       statement is a return (verification plan, section 9). A load slot
       passes through LOAD_BUSY in every lockstep load, so the arm is
       reached in every run with one. The lines and branches
       that the tests can reach and do not are listed in section 5.
   * - Setup timing at 575 MHz of the whole design after layout
     - Not checked. ``make synth`` of the whole design meets the clock
       before placement with +13.8 ps and no failing endpoint, with ideal
       clocks and no wire parasitics, and the reduced design with +297.8 ps
       (physical design, section 3). The worst path, through the policy's
       store-hold logic, had +293.5 ps in the synthesis before the last bus
       change with the same policy RTL, so the mapping of the flattened
       design moves a path's slack by some 280 ps from run to run. The
       whole design has not been laid out.
   * - Failure checks of the synthesis and layout targets
     - Checked on stand-in reports made by hand, which are not in the
       repository, and passed by the runs of the final RTL. ``make synth``
       fails on a negative or unreadable setup, recovery or removal slack,
       ``make pnr`` ends with the checks of ``make pnr-report``, and ``make
       pnr-report`` fails on a negative setup or hold slack at either
       corner, a negative or missing recovery or removal slack, or a router
       DRC count above zero. No real synthesis or layout has failed them.
       The refusal of ``make pnr`` to take a layout variable from the
       command line was run once (``make -n pnr UNIT=x``).
   * - Reduced sizes
     - Two top-level runs take the reduced build of ``dv/top/top_build.py``
       (32 store-buffer entries, 4 outstanding): store_loop in mode 1 and a
       store-data mismatch with rollback on the stores program in mode 2,
       both against Spike (``dv/top/test_reduced.py``). Every other test
       runs at the default sizes, and no unit test runs at a reduced size.
       ``SHADOW_CSRS`` below 32 is linted and elaborated (at 8) but not
       simulated, because the lockstep entry and restore checks of the
       testbench expect the full CSR list. One reduced design (32 entries, 4
       outstanding) is synthesized, for the gate-level runs.
   * - Formal proofs at the product sizes
     - Not run. The proofs run at 4 checkpoint slots and 4 store-buffer
       entries, as the verification plan, section 6, gives.
   * - More than four live epochs in the store-gate proof
     - Not proved. The harness assumes at most four live epochs, while the
       product holds up to eight, one per checkpoint slot, and the start
       table of the store buffer has eight rows. The proof therefore never
       has more than three rows pending and never fills the table.
   * - Reservation of an LR answered from the replay buffer
     - Checked in part. The io unit test ``replay_hit_after_resume`` has a
       re-executed LR answered from the replay buffer with no second bus
       access. No top-level test checks that the SC after it fails without
       an AXI access (Interface, section 6.3). ScAtDetection allows either
       result of its faulted SC.
   * - Status after an acknowledge time-out
     - Not checked. The AckTimeout runs check STATUS[1:0] and ERR_INFO but
       not MODE_BUSY and RUNNING after the escalation, which EscalationHold
       checks for its own cases.
   * - Reservation after an LR answered with an error
     - Not checked. The interface, section 6.3, has an LR answered with an
       error set no reservation, and no test presents an SC after a failed
       LR.
   * - Register behaviour the error log tests leave open
     - Not checked. No test saturates ERR_COUNT or wraps an event counter,
       times ERR_CLR against the rule of section 9.4, or writes BUSERR_CLR
       in the cycle of a new write error.
   * - Escalation sources during a mode change
     - Reached in part. The ChangeEscalation runs raise the escalation with
       an acknowledge time-out or a fetch mismatch only, with no write or
       ECC error, and with no stores in flight at an exit. No run
       escalates just after a switch between modes 1 and 2 has taken
       effect, because the idle cores never reach the switch's boundary
       and the program case escalates before it. Both switch_down runs
       escalate at the last cycle of the testbench's 4-cycle allowance
       after ACK_TIMEOUT, so a one-cycle change of the design or of the
       testbench's count of bus-busy cycles would fail them.
   * - Trailing ``halt_drain`` when an escalation ends a lockstep entry
       from split mode
     - Bounded only. The interface, section 3.6, drives both cores in the
       same cycle in split mode, has the trailing core's halt lines follow
       the leading core's by SKEW in the lockstep modes, and clears the
       trailing ``halt_drain`` SKEW cycles after the leading one when a
       draining halt is ended, but does not say which rule holds during a
       lockstep entry from split mode. The lockstep monitor therefore lets
       the trailing ``halt_drain`` stay set for at most SKEW cycles after
       the leading one falls, and its skew rule checks the exact cycle only
       once it is armed, after the entry. With the halt lines logged around
       the fault pair (a probe not kept in the repository, on the runs of
       ``dv/top/test_errors.py``, ``test_error_log.py`` and
       ``test_mode_escalation.py``), the leading ``halt_drain`` fell one
       cycle before the fault pair rose in every run. The trailing one fell
       in the same cycle as the leading one when the entry's draining halt
       timed out (AckTimeout in mode 0, ChangeEscalation entry_halt), and
       SKEW cycles later when the entry's invalidate or an exit's draining
       halt timed out.
   * - Responses reordered between IDs
     - Reached by three runs only. The AXI memory of the testbench answers
       every B in AW order and every read burst whole unless a test sets
       its reorder settings, which only the ReorderedResponses runs of
       ``dv/top/test_axi_side.py`` do (verification plan, section 2.15).
       Every other run leaves the atomic's B behind older store writes and
       never interleaves fetch beats. In split mode no B can pass another,
       because an atomic waits for every older write's B.
   * - Response to the leading core between the two resumes (RB-10)
     - Not reached at the ports. The invalidate clears the leading core's
       I-cache, and its first fetch beat after a resume arrives 7 cycles
       later with memory answering in one cycle, so nothing reaches it
       before the trailing core resumes at skew 4 or less. The RB-10 tests
       check the delay line with the load's data there when the exit's
       draining halt rises instead.
   * - ``make pnr`` of every unit
     - Missed. ``make pnr`` was not run as a whole, and it fails until
       ``kun_ckpt_restore`` and the shadow slices ``kun_shadow_array_24``
       and ``kun_shadow_array_48`` finish. ``kun_ckpt_restore`` has +30.2 ps
       of setup and +16.0 ps of hold over both corners after global routing
       in two earlier runs, both stopped in detailed routing. The second
       slice reached global routing in this release with +520.6 ps and
       +28.4 ps and was stopped at the start of detailed routing, and the
       third was not run. The first slice, which differs from them only in
       the constant that init loads, finished with no violation. Of the
       other 15 layouts, those of ``kun_ingress``, ``kun_signature``,
       ``kun_policy``, ``kun_io``, ``kun_compare``, ``kun_rollback_seq``,
       ``kun_ckpt_mirror`` and the own logic of ``kun_dcls_top`` and
       ``kun_shadow`` were made in this release, and ``kun_bus``,
       ``kun_store_buffer``, ``kun_ckpt_banks``, ``kun_control`` and the own
       logic of ``kun_checkpoint`` were not run again to the end after the
       last change of the Makefile. Their figures are from earlier runs of
       the same settings on RTL unchanged since (physical design, section 5).
   * - Top-level tests on the macro build
     - Not run. The top-level models are built without ``KUN_SRAM_MACRO``,
       so every top-level test runs the undo RAMs on the wrapper's flop
       array, and the undo-word upsets of those tests are written into it.
       The macro path, with the ``fakeram7_128x64`` and ``fakeram7_256x32``
       models, is run by the RAM wrapper tests and by the checkpoint unit
       tests on the macro build. On that path the contents survive the off
       state, because the fakeram macros have no power pins, while the flop
       array reads all ones after it.
   * - Coverage files of a crashed run
     - ``make coverage`` merges the files that the runs of its own ``make
       test`` listed. A listed run that wrote no file, such as a simulation
       that crashed or was killed, is named in the summary and left out of
       the merge instead of failing it, because an expected failure can end
       before its file is written. The test itself still fails the run.
   * - Per-corner layout slack
     - ``make pnr-corners`` reads each corner's worst slack with
       ``sta::worst_slack -scene``, an internal command of OpenROAD 26Q2,
       because ``report_worst_slack`` has no corner option there. It was run
       on every finished layout of the physical design document, section 5.
   * - Forced boundary after a restore, formal cover
     - The ``ckpt_cover_restore`` task ties off undo writes, so its trace
       restores every entry from the shadow. A restore that reads an undo
       bank before the forced boundary is covered in simulation only.
   * - Recovery and removal of the synchronized reset
     - Checked before placement and in the unit layouts only. ``make synth``
       of the whole design times them from the reset synchronizer's
       register at the slow corner with buffers but no wires, and a unit
       layout times them from ``rst_ni`` at both corners (physical design,
       section 3). The reset tree of the whole design after layout is not
       checked, because the whole design is not laid out.
   * - Gate-level simulation
     - Reduced sizes only. ``make gate-sim`` and ``make gate-reset`` pass on
       the reduced netlist of the final RTL, in Icarus at zero delay
       (physical design, section 6). The full-size netlist was not
       simulated, and the Verilator build of the netlist was stopped
       unfinished. ``make gate-reset`` drives every input other than
       ``rst_ni`` to 0 from time 0, and ``rst_ni`` high at time 0 and low
       1 ps later, so X on inputs and a reset in mid-run are not tried.
   * - Scan test mode
     - Scan shift and capture are not simulated. SplitTestMode and
       RollbackTestMode hold ``test_mode_i`` high from reset and compare
       memory, registers and counters with the same runs made with it low
       (verification plan, section 2.13). Every other test ties it low.
   * - Device store dropped for an uncorrectable address at the top level
     - Not tested. DeviceStoreAlone and DeviceStoreBehindBurst of
       ``dv/top/test_ecc.py`` drop a device store for an uncorrectable
       written byte only.
   * - Compare verdict before io takes a drain point
     - Seen at the top level only through the port counts. DrainBehindStores
       finds a drain point whose trailing copy was taken, and stayed for 3
       more cycles, while more than 64 stores had no B response, so a store
       still waited in the request queue ahead of it (verification plan,
       section 2.13). The cycle in which io takes the drain point has no
       port.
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
   * - Rollback with a completed FENCE on either side of the target
     - Not tested at the top level. An LR and its SC on either side of the
       target are tested by ReservationAfterRollback (verification plan,
       section 2.9) at skew 3 only, with the SC's failure given to the core
       models.
   * - Stall cycles of the drain-point waits
     - Counted only through the added share. A stall cycle of the counters
       is a cycle with a data request held by ``dreq_ready_o`` low, so a
       core that waits for the answer to a drain point already taken is not
       stalled by them. The stall figure of ``test_targets.py`` is therefore
       the larger of the counted share and the share of cycles that a run
       adds over its split-mode pair. That share is net, so a program that
       finishes sooner in mode 2 (store_loop, stores, muldiv, smoke,
       fetch_fault, traps and memcpy) hides any wait that the subsystem adds
       to it unless the wait outweighs the gain. The lock program waits on
       its AMOs for most of its run with no stall cycle counted, and adds
       0.74% and 1.35% at skews 1 and 4.
   * - Undo bank supply at the macros
     - Not simulated. ``undo_pwr_o`` carries each bank's supply level out of
       the block for the SoC's power switches and the RAMs' retention
       control (Interface, section 2.1). The fakeram macros of the ASAP7
       flow have no power or retention pins, so the layouts and the
       gate-level runs keep all 32 macros powered, and no run shows a macro
       losing or keeping its contents. The RAM wrapper's behavioural model
       fills an off bank with all ones.
   * - Stall causes that the ports do not decide
     - Bounded only. The stall check of the reference model (verification
       plan, section 1.1) and StallCauses cannot tell cause 1 from 2 or 3,
       cause 2 from 3, or cause 0 from 6 while the writes are at the limit
       with an entry not yet written or while AW or W waits on an atomic,
       because the io unit, the slots, the bank state and the verify state
       of the next entry are not visible. After a rollback the
       squashed stores are not seen either, so a store at the head may then
       be under a full buffer or not. Cycles after an escalation, and cycles
       with fewer than two requests taken since the queue emptied, are
       counted in the sum only. Runs that never read all seven stall
       counters, most rollback and injection runs among them, are not
       checked.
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
   * - Faults followed by a failed SC
     - Not checked against Spike. After a rollback between an LR's read and
       its SC, the re-executed SC fails (Interface, section 6.3) where
       Spike's succeeded. The core models replay Spike's trace and cannot
       follow the program's retry of the LR, so the injection campaign
       classifies that fault and the later ones up to the next program
       start by the ports alone and prints each. In ``make inject`` these
       are 11 of the 1,060 faults that fired, in the atomics and cover runs,
       and none of them escalated. The case atomics-skew4-s5007-fault5 of
       ``test_inject_case`` classifies its faults 4 and 5 so, and still
       checks the detection cause of fault 5.
   * - Shadow and undo-word upsets found late
     - The injection campaign waits at most 2,000 cycles for an upset shadow
       entry or undo word to be corrected, written again or freed. An upset
       still present at a later restore is charged to the fault that caused
       that restore.
   * - A request held through the rollback halt at the top level
     - Reached in part. HeldThroughHalt of ``dv/top/test_mode2.py`` has a
       core keep its fetch or data request valid at the halt, and the block
       takes and discards it in the first cycle of the acknowledge, so the
       core presents nothing more before the resume. No top-level run
       presents requests in the last cycles before the resume, where a
       discarded fetch must stay out of the compare line (Design Review,
       section 7, finding 2). The ingress unit tests
       ``request_held_through_halt``, at skews 1 and 4, and
       ``release_with_late_acknowledge``, at skews 1 to 4, do.
   * - verible-verilog-lint
     - Not run in CI. Its default naming rule rejects the upper-case constant
       names of the house style. It also reports six lines over 100
       characters (``kun_compare``, ``kun_policy``, ``kun_sig_engine``,
       ``kun_store_buffer``) and blocking assignments in an ``always_ff`` at
       three lines of ``kun_checkpoint``, which are loop-local temporaries of
       the store-count subtraction.
   * - Per-landing CI time
     - Above the ten-minute aim, within the half-hour aim.
       The last ``.ci/run`` of the final RTL, from a fresh clone with an
       empty ``HOME`` on the 8-core machine with nothing else running,
       passed in 1,423 s, of which the top-level tests took 1,406 s and the
       store-gate proof 607 s. The run before it, on the same RTL, passed in
       704 s with 11.6 minutes of top-level runs. The cause of the
       difference was not found.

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
No point of modes 0 and 1 is left to them. ``amo.no_monitor@0``, which only
the lock program in split mode reached before, is reached in the per-landing
set by an AtomicErrorSplit run of ``dv/top/test_axi_side.py``, in which the
read of an atomic in split mode is answered with DECERR.

The points of mode 2 are listed from one session of ``dv/top/test_mode2.py``,
``dv/top/test_policy.py``, ``dv/top/test_ecc.py``, ``dv/top/test_cover.py``
and ``dv/top/test_rollback_corners.py``, whose passing runs reach every other
point of mode 2 (verification plan, section 3.3). ``change.0-2@2`` is reached
there by the split-to-rollback case of ``dv/top/test_rollback_corners.py``
alone.

.. list-table:: Cover points not reached in mode 2
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Reason
   * - ``stall.1@2``
     - A cause 1 cycle needs a drain point at the head of the request queue
       waiting for io while io is not held by an epoch close without a
       ready slot, and a request held behind it. A drain point is presented
       only once every older instruction has completed, so it waits at the
       head only while io finishes the previous one. RollbackStalls with
       loads presented behind drain points (``KUN_PAST_DRAIN``) presents 85
       such loads on ``drain_behind`` (seed 124, skew 2) and 2 on
       ``fences`` (seed 126, skew 4), and reads CNT_STALL1 at zero in both,
       as does DrainBehindStores (seed 128, skew 2), which counts causes
       0, 2, 4 and 6. A run that read
       the stall counters and BANK_STATE around the pair of AMOs after the
       full fence of each round saw free slots in retention there and no
       stall counted.
   * - ``stall.3@2``
     - The next slot's bank is off only in the first 8 cycles after a
       change from mode 1, and a store held by the store threshold or a
       drain point behind an epoch close must wait for it there. The change
       itself waits for a boundary whose slot has reached retention, so it
       falls where slots are free and the next slots have long left the off
       state. SwitchRollback (seed 127, skew 1) reads CNT_STALL3 at zero
       after its change to mode 2, although a BANK_STATE read 3 cycles
       before the rollback's halt shows one slot off and every other slot
       in retention or active. So
       did a version of it with STORE_THRESH 1 and a boundary every four
       instructions on ``store_loop``, in which each change waited about
       3,000 cycles for a boundary whose slot had reached retention. A
       CNT_STALL3 read above zero counts for mode 2 whatever the other
       modes since the last clear.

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
