..
   ============================================================================
   design_review.rst
   Findings of the design reviews and their fixes
   ============================================================================

=============================
Kununurra-DCLS Design Review
=============================

1 First Review
==============

The design was reviewed before the RTL was written, by working concrete cases
through its rules. Each finding below was checked against those rules, and
the rules were changed as the fix states. The table gives the failing case,
its severity, the fix and the unit or top-level test that covers it in the
repository. Detection-only lockstep is covered where the finding applies to
it.

.. list-table:: First review findings
   :header-rows: 1
   :widths: 4 34 9 31 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A trailing fetch mismatch in epoch 6 targets epoch 5. While halting, the
       trailing core finishes epoch 5, the CRCs match and epoch 5 commits. The
       restore then reads a bank that is off, or epoch 5's stores drain and are
       written again after re-execution.
     - Serious
     - Verification and commit freeze when the mismatch is latched, and every
       epoch unverified at that moment is restored.
     - Unit test ``dv/unit/checkpoint`` (freeze stops verification and
       commit, in-order resume after). Top-level tests
       ``dv/top/test_counterexamples.py`` RB-1 and SG-1, which pass.
   * - 2
     - A boundary splits a cycle between a ``lui a0`` in lane 0 (end of epoch
       E) and a dependent ``addi a0`` in lane 1 (start of E+1). Lane 1 saves
       the value from before the ``lui``, so a rollback to E+1 restores a
       wrong a0 unnoticed. The start PC has the same defect.
     - Serious
     - Lane 1's old value bypasses lane 0's same-cycle write and forwards from
       writes in flight. Start PC and counts come from lane 0 on a split cycle.
     - Unit tests ``dv/unit/shadow`` and ``dv/unit/checkpoint`` (``lui`` and
       ``addi`` across the lanes, rollback to the new epoch). Top-level test
       ``dv/top/cocotb_lockstep.py`` LaneSplitBoundary, detection only.
   * - 3
     - An epoch with a device load is rolled back and a timer interrupt rises
       meanwhile. Both cores take the interrupt first, and the handler's device
       load either mismatches the replay entry or frees it, so the device is
       read twice.
     - Serious
     - After a resume, interrupt delivery is held while a replay entry is
       pending, until the replayed access completes.
     - Unit test ``dv/unit/io`` (interrupts held while a replayed access is
       pending). Top-level tests ``dv/top/test_counterexamples.py`` RB-3 and
       ``dv/top/test_rollback_corners.py`` device-replay, which pass.
   * - 4
     - After split-to-lockstep entry or a rollback, the cores' caches, TLBs and
       predictors differ, one core misses where the other hits, and a healthy
       pair mismatches.
     - Serious
     - The restore port's invalidate resets all timing-relevant core state.
       Lockstep entry and every rollback invalidate.
     - Top-level test ``dv/top/cocotb_lockstep.py`` ModeSwitch (split to
       lockstep with a different program per core). One ``inv_req`` to each
       core in every restore is checked in every top-level rollback test.
   * - 5
     - Store-buffer epoch tags wrap while verified device stores wait behind a
       slow bridge. The head then looks unverified, so a drain point deadlocks
       or a rollback drops a verified store.
     - Serious
     - Each entry has a verified bit set by broadcast. Drain gate and squash
       use the bit.
     - Unit test ``dv/unit/store_buffer`` (verified bit, squash keeps
       verified stores). Top-level test ``dv/top/cocotb_lockstep.py``
       SlowDeviceStores.
   * - 6
     - With one code per store-buffer entry, a forward merged from several
       entries cannot be corrected, and an address upset silently gains or
       loses a forward, giving both cores the same wrong data.
     - Serious
     - Per-byte codes decoded after the byte select, and an address code word
       matched within Hamming distance 1. Distance 2 escalates.
     - Unit test ``dv/unit/store_buffer`` (upsets on data bytes, strobe
       copies and address bits, with forwarding).
   * - 7
     - The forwarding compare, youngest select over 64 entries, 64-to-1 select
       and decode need about 22 gate levels, twice the cycle.
     - Serious
     - Three-stage lookup. An entry freed by B is not reallocated while a
       lookup that saw it is in flight.
     - Unit test ``dv/unit/store_buffer``. ``make synth`` of the whole
       design, which has no failing endpoint before placement. The store
       buffer has not been laid out.
   * - 8
     - Every drain point waited for the whole store buffer to empty (53 to 108
       cycles), so lock or polling loops stall 10 to 25%.
     - Serious
     - Drain points wait for older epochs to verify and only for the older
       stores they must follow. A store-age trigger closes epochs with waiting
       stores.
     - The stall target, measured by RollbackTargets at full rate in
       ``make test`` and ``make test-targets`` (Verification Plan, section
       5), and met in the final per-landing run (README, Release Status).
   * - 9
     - Single-beat drain writes 16 stores per 40-cycle round trip, so a 4 KB
       memset takes about 1,200 cycles instead of 512.
     - Serious
     - Ascending stores within one 64-byte block of normal memory drain as one
       burst of up to 8 beats.
     - Burst combining in unit test ``dv/unit/store_buffer``. The stall
       target, as for finding 8.
   * - 10
     - An AMO's exclusive write is still on AXI when a mismatch quiesces.
       Quiesce waited only for reads, so the re-executed AMO updates the
       location a second time.
     - Serious
     - Quiesce waits for an issued device load or atomic. A completed one goes
       to the replay buffer, and one whose write never issued or was refused is
       abandoned.
     - Top-level test ``dv/top/test_counterexamples.py`` RB-4-amo, which
       passes.
   * - 11
     - A permanent fault on trailing lane 1 lets one instruction through per
       rollback. The forced post-rollback epoch verifies each time and clears
       the retry counter, so the fault never escalates.
     - Serious
     - The retry counter is cleared only when an epoch opened after the forced
       post-rollback epoch verifies. Retirement counts are absolute.
     - Top-level tests ``dv/top/test_rollback_corners.py`` retry-limit-1 and
       retry-limit-2 (a fault after every resume escalates after exactly
       RETRY_LIMIT rollbacks) and transients-recover, which pass.
   * - 12
     - A detection-only to rollback switch opens the first epoch on an off
       bank, and chains of short epochs open slots before their banks reach
       retention. The wake queue overflows and an undo word is lost.
     - Serious
     - A slot is never opened before its bank reaches retention. Optional
       boundaries wait, drain points stall, forced boundaries are deferred, and
       the mode switch waits for such a boundary.
     - Unit test ``dv/unit/checkpoint`` (in rollback mode a slot is ready
       only once its bank is out of the off state, checked every cycle, and
       the wake queue keeps every undo write). Top-level tests
       ``dv/top/test_rollback_corners.py`` banks-waking and
       split-to-rollback, and ``dv/top/test_mode2.py`` SwitchRollback (two
       switches from mode 1 to mode 2, each followed by a rollback), which
       pass.
   * - 13
     - A device store is known only from its request, which can come after its
       record, so the boundary before it cannot be placed.
     - Minor
     - A store's record carries its address in the write-data field, and the
       device check runs one stage ahead of the policy.
     - Top-level test ``dv/top/cocotb_lockstep.py`` BracketedDeviceStore.
   * - 14
     - Each 96-by-72 undo array needs two macros, 32 in all.
     - Minor
     - Accepted. Each array is tiled from a ``fakeram7_128x64`` and a
       ``fakeram7_256x32`` macro. The latter replaced the ``fakeram_512x8`` of
       the first tiling for the power grid (section 6, finding 4, and Physical
       Design, section 1).
     - ``make synth`` of the whole design maps the 32 macros. The undo banks
       have no finished layout (Known Issues, section 3).

2 Second Review
===============

A second review of the revised rules found six further failing cases. The
rules that fix them are stated in the interface specification. The table uses
the same columns.

.. list-table:: Second review findings
   :header-rows: 1
   :widths: 4 34 9 31 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - One upset in a store-buffer strobe makes a load skip the youngest store,
       because the strobes drive the youngest select but were corrected only
       after it.
     - Serious
     - Strobes are held in triplicate with a majority voter ahead of the
       youngest-byte select. Data bytes keep their (13,8) code, decoded after
       the select.
     - Unit test ``dv/unit/store_buffer`` (upsets on every strobe copy,
       with forwarding).
   * - 16
     - A split-to-lockstep change loses stores that have retired but were not
       yet presented, and a lockstep-to-split change strands the trailing
       core's copies of the last stores.
     - Serious
     - Mode changes use the draining halt, the trailing core's halt is delayed
       by the skew, and the last epoch is closed, verified and drained before
       the switch.
     - Unit test ``dv/unit/rollback_seq`` (draining halts at entry and
       exit). Top-level test ``dv/top/cocotb_lockstep.py`` ModeSwitch and
       LockstepExit.
   * - 17
     - A core that never acknowledges a halt or an invalidate hangs the
       recovery while the fault pair reads healthy.
     - Serious
     - ACK_TIMEOUT bounds both acknowledges, bus waits excluded, and expiry
       escalates.
     - Unit test ``dv/unit/rollback_seq`` (acknowledge timeouts for the
       entry halt, the invalidate and the exit halt).
   * - 18
     - minstret and mcycle were not restored, so after a rollback the two
       cores read different counter values and a healthy pair mismatches.
     - Serious
     - minstret and mcycle are restored from counter mirrors kept on the
       leading core's stream (instret skips trap records and follows CSR
       writes, mcycle moves on with time), the same to both cores, and the
       counters stop while a core is halted.
     - Every top-level rollback test checks mcycle and minstret written alike
       to both cores and minstret through the restored step, and the
       counterexample and corner tests mcycle against the cycles since
       lockstep entry. These pass. A discarded epoch with a trap or a write
       to minstret is not yet covered.
   * - 19
     - A corrupted fetch address in the leading core can read a device before
       any comparison.
     - Serious
     - In lockstep a fetch to a device range is answered with the fetch error
       flag and no AXI read.
     - Unit test ``dv/unit/bus`` (``lockstep_device_fetch_refused``).
   * - 20
     - A failed store write leaves memory different from the program while the
       fault pair reads healthy.
     - Serious
     - In the lockstep modes a write error response escalates, besides the log
       and the interrupt.
     - Unit test ``dv/unit/rollback_seq`` (ERR_BUS_WRITE escalates in
       lockstep and not in split mode) and ``dv/unit/store_buffer`` (write
       error reports). Top-level tests ``dv/top/test_errors.py``
       WriteErrorFence and WriteErrorStream (SLVERR and DECERR in mode 1) and
       MismatchThenWriteError.

3 Model Checking Counterexamples
================================

The Murphi models of the rollback handshake and the store gate found the
failing cases below, each described in the Model Checking document,
section 7. Each is fixed by a rule of that document, section 6, and the rule
is stated in the interface specification or the architecture. Most of them
concern the rollback sequence. The table uses the same columns as above.

.. list-table:: Model checking counterexamples
   :header-rows: 1
   :widths: 6 36 9 27 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RB-1
     - The target epoch verifies and commits during the halt, so the restore
       finds its slot free.
     - Serious
     - M1
     - Top-level test ``dv/top/test_counterexamples.py`` RB-1, passes
   * - RB-2
     - A normal load's data reaches the leading core after its halt
       acknowledge.
     - Serious
     - M2
     - Top-level test ``dv/top/test_counterexamples.py`` RB-2, passes
   * - RB-3
     - An interrupt taken before the replayed device load lets the handler
       free the replay entry, so the device is read twice.
     - Serious
     - M3
     - Top-level test ``dv/top/test_counterexamples.py`` RB-3, passes
   * - RB-4
     - The restore does not wait for a device load on the bus, and its data
       reaches the restored core.
     - Serious
     - M4
     - Top-level tests ``dv/top/test_counterexamples.py`` RB-4-device and
       RB-4-amo, pass
   * - RB-5
     - A core acknowledges a draining halt with its device load still on the
       bus, and the data arrives at the halted core.
     - Serious
     - M5
     - Top-level test ``dv/top/test_counterexamples.py`` RB-5, passes
   * - RB-6
     - A mismatch during a draining halt leaves a core waiting for an access
       that is never issued, so its acknowledge never comes.
     - Serious
     - M6
     - Top-level test ``dv/top/test_counterexamples.py`` RB-6, passes
   * - RB-7
     - A late verified broadcast for a reopened slot marks a new store
       verified before its own epoch is checked.
     - Serious
     - M7
     - Top-level test ``dv/top/test_counterexamples.py`` RB-7, passes
   * - RB-8
     - A mode change switches to split mode with a replay entry still held,
       so the device would be read again.
     - Serious
     - M8
     - Top-level test ``dv/top/test_counterexamples.py`` RB-8, passes
   * - RB-9
     - A squash applied after the resume drops a re-executed store that has
       already verified.
     - Serious
     - M9
     - Top-level test ``dv/top/test_counterexamples.py`` RB-9, passes
   * - SG-1
     - A mismatch in the cycle of a commit latches a bottom pointer that the
       commit moves past, so the target is free.
     - Serious
     - M1
     - Top-level test ``dv/top/test_counterexamples.py`` SG-1, passes
   * - SG-2
     - An epoch tag that aliases a live epoch makes the escalation drop
       verified stores.
     - Serious
     - M10
     - Top-level test ``dv/top/test_counterexamples.py`` SG-2, passes
   * - SG-3
     - Without a store threshold the stores of one epoch fill the buffer and
       nothing can verify or drain.
     - Serious
     - M11
     - Top-level test ``dv/top/test_counterexamples.py`` SG-3, passes
   * - SG-4
     - A store joins the open epoch past the threshold while the threshold
       boundary waits.
     - Minor
     - M11
     - Unit tests ``dv/unit/policy`` (store hold, and at most STORE_THRESH
       stores an epoch for a core that retires a store as it is taken) and
       ``dv/unit/ingress`` (hold through the skew line). Top-level test
       ``dv/top/test_counterexamples.py`` SG-4-slot and SG-4-mismatch pass,
       with epochs of at most St + 16 stores as the interface allows.
   * - SG-5
     - An escalation in the cycle after a verify drops the stores before
       their verified bits are set.
     - Serious
     - M12
     - Top-level test ``dv/top/test_counterexamples.py`` SG-5, passes in
       mode 2 with the SLVERR at an AMO's exclusive read.

4 RTL Review
============

The RTL of modes 0 and 1 was read against the interface specification, unit by
unit, except the policy, which was read only in part. Each finding below was
first given a directed test on the design as it stood. The table gives the
outcome.

.. list-table:: RTL review findings
   :header-rows: 1
   :widths: 6 38 20 36

   * - #
     - Finding
     - Outcome
     - Test
   * - 1
     - The policy stopped during the draining exit halt, so a drain point's
       close request was never answered and the exit escalated.
     - Fixed
     - ``dv/unit/policy`` policy_runs_in_exit_halt, top-level ExitAtDrainPoint
   * - 2
     - io dropped a drain point's compare verdict that came before the
       request, and then waited for ever.
     - Fixed
     - ``dv/unit/io`` compare_before_request
   * - 3
     - The local reservation survived a mode change.
     - Fixed
     - ``dv/unit/bus`` mode_change_clears_reservation
   * - 4
     - Responses reached a core after its halt acknowledge, and the trailing
       delay line was not cleared.
     - Fixed
     - ``dv/unit/ingress`` responses_stop_at_acknowledge, top-level
       SplitAckResponses
   * - 5
     - A draining store with an uncorrectable address or byte was written.
     - Fixed, never written. A store with an address error leaves without
       an AXI write, and one with a byte error is sent with every strobe low
     - ``dv/unit/store_buffer`` uncorrectable_store_not_written and
       uncorrectable_store_in_burst
   * - 6
     - The squash one cycle after an escalation dropped the stores of an
       epoch that had verified in the detection cycle.
     - Fixed
     - Top-level VerifyAtEscalation
   * - 7
     - The CRC watchdog restarted whenever the queue head changed.
     - Fixed, timed from each leading close
     - ``dv/unit/signature``
   * - 8
     - Response data was not zero with ``err`` set.
     - Fixed
     - ``dv/unit/bus``, ``dv/unit/store_buffer``
   * - 9
     - The acknowledge timer counted cycles in which the core's request was
       held, and timed the trailing core from the leading core's halt.
     - Fixed, one timer per core
     - ``dv/unit/rollback_seq`` held_request_pauses_timeout,
       trailing_timeout_from_own_halt and exit_halt_timer_after_resume,
       top-level AckTimeout
   * - 10
     - AXI payloads and response data were not zero in reset.
     - Fixed
     - ``dv/unit/bus`` payloads_zero_in_reset, ``dv/unit/lib``
       data_zero_in_reset
   * - 11
     - A lockstep START raised ``halt_drain`` while ``halt_req`` was high.
     - Fixed
     - ``dv/unit/rollback_seq`` entry checks
   * - 12
     - A refused device fetch beside a set-0 write error would be lost.
     - Wrong, the two cannot fall in one cycle
     - ``dv/unit/bus`` write_error_then_refused_fetch and an assertion
   * - 13
     - An error in the decode cycle of an ERR_CLR write was lost.
     - Fixed
     - ``dv/unit/control``
   * - 14
     - An escalation during a start set STATUS.RUNNING.
     - Fixed
     - ``dv/unit/control``
   * - 15
     - A split-mode FENCE without ``pred.w`` waited for every access.
     - Fixed, answered at once
     - ``dv/unit/bus`` split_fence_without_pred_w
   * - 16
     - Timing: the signature's close match, the store-buffer wait and lookup
       reductions and youngest select, the lockstep fetch's device-range
       check, the APB decode and the checkpoint's store-count compare each
       held more logic than one cycle allows.
     - Restructured. A lockstep fetch takes two more cycles and a forwarded
       load one more. The device-range check of the leading core's data
       request runs on the ingress queue head and on the first stage of the
       request delay line, with no added cycle.
     - Unit tests of each unit, unchanged in behaviour at the ports

The new top-level error, cover and random tests found three more faults,
fixed in the same way. The checkpoint verified an epoch whose last store still
waited in the request queue, so the verified broadcast missed it and the drain
stopped (``dv/unit/checkpoint`` stores_wait_for_the_buffer, random store
runs). A core that retired stores far ahead of its data port let one epoch
outgrow the buffer, which the core port contract now bounds at 14 stores. The
stall watch of the tests classified by the port rather than by the head of the
request queue, which was a test fault.

5 Review of the Lockstep Data-Path Change
==========================================

A change that issues the leading core's normal loads beside the store-buffer
lookup, keeps bursts whole under W backpressure and measures the stall target
with every ready of the testbench memory high was reviewed against the
requirements before its RTL was written. The table gives each finding, its
fix and the tests that cover it now.

.. list-table:: Data-path review findings
   :header-rows: 1
   :widths: 4 34 9 31 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A load covered entirely by forwarding is answered before its read
       returns. The core frees its ID, a new load reuses it, and the old
       read's data returns into the new load's slot. Both cores get the
       wrong data and nothing compares it.
     - Serious
     - Every normal load reads. A fully forwarded load keeps its slot until
       its R returns and then takes every byte from the snapshot. A read
       error is passed on as for any load. A read slot, which is the ARID,
       stays taken until its read ends, so a load ID reused after a
       rollback never meets an abandoned read.
     - ``dv/unit/store_buffer`` slverr_on_full_forward and
       id_reuse_after_full_forward, top-level ForwardedReadError (SLVERR
       and DECERR) and LoadPath
   * - 2
     - With the read issued at once, a memory that answers one cycle after
       AR returns data before the lookup's byte decode ends. A merge on R's
       arrival loses the forwarded bytes.
     - Serious
     - The response goes to the core at the later of the R data and the end
       of the lookup.
     - ``dv/unit/store_buffer`` read_latency_with_forwards and
       flush_between_ar_and_r, top-level LoadPath at read latencies 1 to 3
       and FlushInGap
   * - 3
     - A burst address formed ahead of the beat reads has been accepted on
       AW when a beat's byte code is found uncorrectable. The store must
       never be written, yet the burst owes that beat.
     - Serious
     - The beat is sent with every strobe low and the error escalates. A
       store with an uncorrectable address is never combined and leaves
       without a transaction (Interface, section 6.2).
     - ``dv/unit/store_buffer`` uncorrectable_store_in_burst and
       uncorrectable_store_not_written
   * - 4
     - A rule that charges a full-buffer cycle with a W beat taken to the
       bus also charges the gate's stalls there. With the SoC always ready,
       a buffer of one verified and one unverified epoch streams its beats
       while the core stalls for the gate.
     - Serious
     - The counting rule stays as it was. The stall target is measured with
       the memory at 40 cycles of latency and every ready high, and the runs
       with W backpressure keep their figures beside it.
     - Full-rate runs of ``dv/top/test_targets.py`` for every program at
       skews 1 and 4 (``make test-targets``)

The same change closes a hazard found while it was specified. A read issued
before the B response of an older store to the same bytes can return the
data from before the write, so the lookup compares every entry that was valid
in the cycle the buffer took the load, and an entry freed by its B response
is not reused while such a lookup is in flight (Interface, section 5.5). It is
covered by ``dv/unit/store_buffer`` b_against_ar_full and
b_against_ar_partial and by the top-level RaceBAgainstAr and
RaceBAgainstLookup at skews 1 and 4.

6 Review of the Data-Path RTL
=============================

The RTL and tests of the lockstep data-path change of section 5 were read
once they were written: the load read beside the lookup, the read slots, the
response merge, the burst and beat rules of the drain, and the load path,
target and escalation tests. The reading found no fault in the load path, and
four faults elsewhere: two in the tests, one in the device-store rule and one
in the undo-bank macro. A fifth was found by the top-level test of the
device-store fix, and a sixth by the fault-injection campaign on the final
RTL. The table gives each finding, its
fix and the tests that cover it now.

.. list-table:: Data-path RTL findings
   :header-rows: 1
   :widths: 5 30 9 32 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The escalation sweep with slave errors put the error on stores 36
       to 48, whose writes all answered 14 to 18 cycles after the release,
       before the first epoch verified at 20. Every run wrote the same 60
       stores, so the sweep bounded no epoch's verify cycle and its order
       check compared nothing.
     - Minor (test)
     - The error goes on the held write of store 32, and its B handshake is
       placed 11 to 24 cycles after the release, one run per cycle. This
       brackets epochs 7, 10, 11 and 12. The sweep fails when it bounds
       fewer than two epochs, and its expected-failure mark is gone.
     - ``dv/top/test_counterexamples.py`` escalation-backlog-slverr, and
       escalation-backlog-fetch with its window re-centred
   * - 2
     - After the reset St went from 32 to 16, no test reached a detection
       while the bank of a slot was still off after a change from mode 1 to
       mode 2. SwitchRollback still passed, because it accepted any
       BANK_STATE read within 6 cycles of the halt, not the last one before
       it.
     - Minor (test)
     - SwitchRollback presents a spurious trailing fetch 2 cycles after the
       STATUS read that shows mode 2, so detection comes 7 to 9 cycles after
       the change. It fails unless the point is reached, and checks that the
       restored banks are active before and during the restore writes, that
       the first write comes at least 12 cycles after detection, and the
       restored state against Spike.
     - ``dv/top/test_mode2.py`` SwitchRollback
   * - 3
     - A device store with an uncorrectable written byte was written as a
       beat with every strobe low. A device register can act on any write
       (a FIFO push, a clear-on-write, a doorbell), so the program would see
       a write it never made.
     - Serious
     - A device store's address waits at AW for its own decoded beat and
       for the data of every older burst. A store with a bad byte is then
       dropped without AW or W once every older write is acknowledged, and
       the error escalates. Normal stores keep the beat with every strobe low
       (Interface, sections 5.5 and 6.2).
     - ``dv/unit/store_buffer`` uncorrectable_device_store_dropped,
       uncorrectable_device_store_behind_burst and drain_latency, top-level
       DeviceStoreAlone and DeviceStoreBehindBurst in
       ``dv/top/test_ecc.py``, and the store-gate proof
   * - 4
     - The check bits of each undo RAM were held in a ``fakeram_512x8``
       macro, whose M4 power pins span 4.08 um, less than the 5.09 um gap
       between the M5 VDD and VSS strap pairs of the platform's grid. A
       macro placed in a gap had no via to the grid (PDN-0233), so
       ``kun_ckpt_banks`` could not be laid out.
     - Serious (layout)
     - The check bits move to a ``fakeram7_256x32``, whose pins span 8.26 um
       and always cross a strap pair. The RAM wrapper's ports, read latency
       and power states are unchanged (Physical Design, section 1).
     - The layout run up to the power grid, ``make lint`` and ``make elab``
       of the macro build, ``dv/unit/lib`` RAM wrapper tests and the
       checkpoint unit tests on the macro build. The unit's layout now
       passes the grid and placement and stops at hold repair (Known
       Issues).
   * - 5
     - A device load waiting as a drain point behind a device store dropped
       for a bad byte saw its wait clear in the cycle the error reached the
       sequencer, and was issued in the first escalated cycle. The device
       answered a read 1 to 4 cycles after the fault pair went to 10.
     - Serious
     - io holds itself stopped from the escalation to reset. No drain-point
       access is issued or answered after it, and one already taken by the
       bus runs to its end with its result going to no core (Interface,
       section 5.7).
     - ``dv/unit/io`` escalation_while_load_waits and
       escalation_after_issue, top-level DeviceStoreAlone
   * - 6
     - An upset cleared bit ``last`` of the leading core's lane 1 record
       (``make inject``, seed 5007, atomics program, skew 4, injection 5),
       so the leading retirement count fell one behind the trailing one. The
       atomic that followed waited as a drain point for its epoch to close,
       and the close boundary is placed on the leading stream after an
       instruction's last record, which never came. Neither core closed an
       epoch, so the two-way CRC watchdog, which times only a closed CRC,
       never started, and the run hung with no error logged and the fault
       pair at 01. A first fix that timed trailing closes as well did not
       catch it.
     - Serious
     - In lockstep the signature unit registers the difference of the two
       retirement counts and reports a trailing count above the leading
       count as a signature mismatch (ERR_CRC with FLD_SIGNATURE), once per
       count load and never in a flush or count-load cycle. The trailing
       core runs the same stream SKEW cycles later, so an error-free run
       never reaches this (Interface, section 5.3). The watchdog on either
       queue head is kept.
     - ``dv/unit/signature`` trailing_count_ahead_reported_once,
       count_order_quiet_in_split_mode, count_order_quiet_without_errors
       (skews 1 to 4) and discard_before_count_order_error, and the
       top-level cases ``dv/top/test_lockstep.py`` lead_late at skew 1 and
       ``dv/top/test_inject.py`` atomics-skew4-s5007-fault5.

7 Review of the Final RTL
=========================

Every RTL file of the block was read against the Units document and the
Interface specification after the final per-landing run (README, Release
Status), and the top-level tests of the error log, the self-test and the
escalation hold were added beside the reading. Findings 7 to 15 were found
after that reading. The findings fixed in the RTL are given in the table,
each with its fix and the tests that cover it. The findings left open are
listed in the Known Issues, section 1. The release status table of the
README says which RTL each of its figures comes from.

.. list-table:: Final RTL findings
   :header-rows: 1
   :widths: 5 30 9 32 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The tail, issue and head pointers of the write table
       (``kun_bus_wtable``) wrapped only at a power of two, while
       AXI_OUTSTANDING may be 2 to 16. At a depth such as 12 they ran past
       the last entry.
     - Serious (sizes other than 2, 4, 8 and 16)
     - Each pointer wraps at the last entry. The wrap compare folds away at
       a power-of-two depth, so the logic there is unchanged, which Yosys
       ``equiv_simple`` and ``equiv_induct`` showed at depths 2 and 16 in a
       check run by hand, outside any make target. An assertion keeps every
       pointer inside the table.
     - ``dv/unit/bus`` write_table_wraps, and the whole bus set, at
       AXI_OUTSTANDING 12 and 16
   * - 2
     - A fetch that the leading core still presented while it acknowledged
       a rollback's halt was taken and discarded, but also entered the
       compare skew line. A discard written after the flush reached the
       comparator after the resume with no trailing partner and raised a
       false fetch mismatch.
     - Serious
     - ``kun_ingress`` puts into the line only the fetches passed on to set
       0, as it already did for data requests. An assertion holds that
       nothing enters the line during a rollback.
     - ``dv/unit/ingress`` request_held_through_halt (a fetch and a data
       request held through the halt at skews 1 and 4), top-level
       HeldThroughHalt (Verification Plan, section 2.13)
   * - 3
     - A flush dropped the self-test verdicts. The flush stays high from an
       escalation to reset, so a self-test started after an escalation
       walked every step, checked none and ended as a pass, and a
       rollback's squash skipped a step. The comparator also logged the data
       address for a fetch mismatch, and the stale leading port when only
       the trailing side was valid.
     - Serious
     - In ``kun_compare`` the self-test steps bypass the flush. The
       difference stage registers the data and the fetch address, each from
       the valid side, and the verdict stage picks one by cause.
     - ``dv/unit/compare`` selftest_after_escalation_checks_every_step,
       selftest_step_kept_through_squash and
       error_address_of_mismatched_request
   * - 4
     - At skew 4 with cores that acknowledge in one cycle, a lockstep entry
       from split mode reached the end of its drain wait before the skew
       line held the halt on every tap. Core 1's ``halt_req`` fell for one
       cycle, and the entry's register writes reached a core that had
       dropped its acknowledge.
     - Serious
     - The entry's drain wait in ``kun_rollback_seq`` also waits until the
       line holds the halt on every tap.
     - ``dv/unit/rollback_seq`` split_to_lockstep_fast_acknowledge and
       reentry_after_exit_fast_acknowledge, top-level EscalationHold on a
       change from split mode at skew 4, which is no longer an expected
       failure
   * - 5
     - An escalation in the cycle that ends an entry drain, loads the
       counts, switches between the lockstep modes or ends an exit still
       changed the mode and issued ``shadow_init``, ``epoch_entry`` or
       ``count_load``.
     - Serious
     - The escalation ends the change. The mode is kept and those strobes
       are dropped.
     - ``dv/unit/rollback_seq`` escalation_at_entry_drain_end,
       escalation_at_entry_init, escalation_at_lockstep_switch and
       escalation_at_exit_load, beside the reference case
       escalation_at_rollback_load
   * - 6
     - With fixes 1 to 5 in, ``make synth`` of the whole design missed
       setup by 8.2 ps before placement, and of the reduced design by
       28.0 ps, on the policy's retirement count: from the sequencer's
       ``count_load_o`` register through the count's load select into a
       64-bit add, which ABC mapped as one long chain.
     - Timing
     - ``kun_policy_count`` takes the carry into the count's high half from
       a flag of a low half that is all ones above bit 0, registered with
       the count or taken from the loaded target, as the counter mirrors of
       the checkpoint do. Yosys ``equiv_simple`` and ``equiv_induct`` proved
       the module equivalent to its earlier form (asynchronous reset
       modelled as synchronous), in a check run by hand, outside any make
       target; the same check fails on a carry with one term left out. An
       assertion ties the flag to the count.
     - ``dv/unit/policy``, ``make synth`` at both sizes (README, Release
       Status)
   * - 7
     - A core that drives ``halt_ack_i`` from a register still acknowledges
       in the cycle after ``halt_req`` falls, in which it presents its first
       request. ``kun_ingress`` dropped a trailing request from the compare
       whenever the trailing acknowledge was high, so such cores escalated
       at every lockstep start and resume (ERR_INFO 0x800000A1).
     - Serious
     - A one-bit skew line beside the trailing inputs carries the leading
       discard. A trailing request is dropped only when the ready that took
       it was the counterpart of a leading discard, and an assertion holds
       that such a drop follows a rollback cycle by SKEW.
     - ``dv/unit/ingress`` release_with_late_acknowledge (modes 1 and 2,
       skews 1 to 4), top-level RegisteredAck in modes 1 and 2 at skews 1
       and 4, and RegisteredAckSplit
   * - 8
     - A rollback left the reservation of set 0 set, so an SC re-executed
       after a rollback past its LR was written and succeeded.
     - Serious
     - The read stop clears the reservation of set 0.
     - ``dv/unit/bus`` rollback_clears_reservation, top-level
       ReservationAfterRollback
   * - 9
     - The assertion ``retry_steps`` of ``kun_rollback_seq_retry`` rejected
       the legal clear of the retry count to 1 by a verify in the detection
       cycle itself and stopped the simulation. The counter was right.
     - Minor (assertion)
     - The assertion admits the clear in the detection cycle or the cycle
       after it.
     - ``dv/unit/rollback_seq``
       retry_clear_from_count_in_detection_cycle, top-level
       RetryClearAtDetection
   * - 10
     - RREADY of the set 0 data master fell for a cycle at a rollback's
       detection when the answer of a load dropped from the AR skid entry
       met arriving R beats. In split mode an atomic or fence answer could
       hold a load beat in the same way.
     - Serious
     - The R slice output never waits. A load beat takes the response port
       first, and the other answers wait for a cycle without one. An
       assertion holds RREADY high.
     - ``dv/unit/bus`` rready_held_at_drop_and_responses and an RREADY
       watch on all four masters in every bus test, top-level
       ReadyAtDetection at skews 1 and 4
   * - 11
     - A device load, AMO or LR still started on AXI up to three cycles
       after detection. In mode 1 ``read_stop_o`` rose only for mismatches
       that can roll back, and the atomic engine had no stop.
     - Serious
     - ``kun_rollback_seq`` raises ``read_stop_o`` in the detection cycle of
       every error that escalates in lockstep operation or an exit. The
       atomic engine drops an access whose first read has not entered the
       AR slice and reports it to io on ``chk_drop``, and io leaves the
       access with no replay entry. An atomic read enters only an empty AR
       slice.
     - ``dv/unit/bus`` read_stop_drops_unread_checked_access, ``dv/unit/io``
       dropped_access_unanswered, ``dv/unit/rollback_seq``
       read_stop_at_escalation and read_stop_at_escalation_in_exit,
       top-level DrainAfterDetection
   * - 12
     - The adaptive distance did not count the first boundary after a
       lockstep entry. With DIST_MIN 26, DIST_MAX 62, MARK1 1 and MARK2 3
       the epochs after a START were 31, 31, 31 and 62 instructions long
       instead of 31, 31 and 62.
     - Minor
     - ``kun_policy_distance`` counts the lockstep entry as the first
       checkpoint and every boundary adds one. A second entry starts again
       at 1. After a rollback the count is 0 until the forced boundary. The
       policy models of the unit and top-level tests follow the same rule.
     - ``dv/unit/policy`` entry_counts_as_first_checkpoint, top-level
       DistanceFromEntry
   * - 13
     - ``kun_reset_sync`` drove ``sync_q`` AND ``rst_ni``, so a low pulse
       too short to clear the synchronizer reached the reset tree directly
       and its release followed ``rst_ni``, untimed.
     - Serious
     - ``rst_no`` is ``sync_q`` alone. Every testbench holds ``rst_ni`` high
       at time 0 and lowers it 1 ps later, so every flop sees a reset edge.
     - ``dv/unit/lib`` reset_sync_short_pulse, top-level
       ResetPulseMidTraffic (seeds 6 and 7)
   * - 14
     - The seven open-burst registers of ``kun_sb_drain`` had no reset. A
       netlist starting from X carried the unknown into AWLEN of the first
       store burst and the gate-level rollback run stopped.
     - Minor (gate level)
     - The registers are reset with ``open_q``.
     - ``dv/unit/store_buffer/test_drain_reset.py``, a Yosys check that no
       drain register other than the queue storage holds state without a
       reset
   * - 15
     - No undo bank power signal left the block, so on the macro build the
       bank power states switched no supply and saved no power.
     - Serious
     - The top-level output ``undo_pwr_o`` gives each bank's supply level
       from a register of the RAM wrapper (``pwr_supply_o`` of
       ``kun_sram``). The supply rises one level at the start of each wake
       step, 7 cycles ahead of retention from off and 4 ahead of active, and
       falls with the state (Interface, section 2.1). The assertion
       ``undo_off_in_split`` holds every bank off in split mode.
     - ``dv/unit/lib`` test_sram (supply against the cycle model, and its
       lead), UndoPowerWatch of the policy tests
   * - 16
     - The read stop dropped only an access whose first read had not
       entered the AR slice. An SC taken by the bus in the two cycles before
       detection, or waiting behind the data of a plain burst, still put its
       AW and W on AXI after detection.
     - Serious
     - The atomic engine drops every access that has sent nothing to AXI,
       an SC in decode or waiting for its address included, and the write
       half withholds the engine's first address while the stop is set. io
       keeps no entry for the dropped SC. An SC whose address entered the
       AW slice runs to its response, which io keeps when the write went
       through. Assertions hold that no first atomic address enters the AW
       slice while stopped and that only an SC writes without a read.
     - ``dv/unit/bus`` read_stop_drops_unwritten_sc, ``dv/unit/io``
       dropped_access_unanswered, top-level ScAtDetection
