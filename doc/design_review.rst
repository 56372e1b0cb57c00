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

The plan was reviewed before design work by reviewers who had no part in it and
worked concrete cases through it. Each finding below was checked against the
plan, and the plan was changed as stated. The table gives the failing case, its
severity, the fix and the test or run that will cover it. No lockstep test has
been written yet, so every test is marked not yet covered.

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
     - Directed mismatch with the trailing core still inside the previous
       epoch holding stores. Not yet covered.
   * - 2
     - A boundary splits a cycle between a ``lui a0`` in lane 0 (end of epoch
       E) and a dependent ``addi a0`` in lane 1 (start of E+1). Lane 1 saves
       the value from before the ``lui``, so a rollback to E+1 restores a
       wrong a0 unnoticed. The start PC has the same defect.
     - Serious
     - Lane 1's old value bypasses lane 0's same-cycle write and forwards from
       writes in flight. Start PC and counts come from lane 0 on a split cycle.
     - Directed boundary between dependent lanes, rollback into the new
       epoch, state compared with Spike. Not yet covered.
   * - 3
     - An epoch with a device load is rolled back and a timer interrupt rises
       meanwhile. Both cores take the interrupt first, and the handler's device
       load either mismatches the replay entry or frees it, so the device is
       read twice.
     - Serious
     - After a resume, interrupt delivery is held while a replay entry is
       pending, until the replayed access completes.
     - Fault in an epoch holding a device read, with an interrupt raised
       during the rollback. Not yet covered.
   * - 4
     - After split-to-lockstep entry or a rollback, the cores' caches, TLBs and
       predictors differ, one core misses where the other hits, and a healthy
       pair mismatches.
     - Serious
     - The restore port's invalidate resets all timing-relevant core state.
       Lockstep entry and every rollback invalidate.
     - Split-to-lockstep test with different split programs, and the injection
       campaign with no false escalation. Not yet covered.
   * - 5
     - Store-buffer epoch tags wrap while verified device stores wait behind a
       slow bridge. The head then looks unverified, so a drain point deadlocks
       or a rollback drops a verified store.
     - Serious
     - Each entry has a verified bit set by broadcast. Drain gate and squash
       use the bit.
     - Slow B responses with many bracketed device stores, then a drain point
       and a mismatch. Not yet covered.
   * - 6
     - With one code per store-buffer entry, a forward merged from several
       entries cannot be corrected, and an address upset silently gains or
       loses a forward, giving both cores the same wrong data.
     - Serious
     - Per-byte codes decoded after the byte select, and an address code word
       matched within Hamming distance 1. Distance 2 escalates.
     - ECC injection on data, strobe and address bits with forwarding. Not
       yet covered.
   * - 7
     - The forwarding compare, youngest select over 64 entries, 64-to-1 select
       and decode need about 22 gate levels, twice the cycle.
     - Serious
     - Three-stage lookup. An entry freed by B is not reallocated while a
       lookup that saw it is in flight.
     - make synth timing report. Not yet run.
   * - 8
     - Every drain point waited for the whole store buffer to empty (53 to 108
       cycles), so lock or polling loops stall 10 to 25%.
     - Serious
     - Drain points wait for older epochs to verify and only for the older
       stores they must follow. A store-age trigger closes epochs with waiting
       stores.
     - Stall measurement with a lock loop and a device-polling loop. Not yet
       covered.
   * - 9
     - Single-beat drain writes 16 stores per 40-cycle round trip, so a 4 KB
       memset takes about 1,200 cycles instead of 512.
     - Serious
     - Ascending stores within one 64-byte block of normal memory drain as one
       burst of up to 8 beats.
     - Stall measurement on memset and memcpy programs. Not yet covered.
   * - 10
     - An AMO's exclusive write is still on AXI when a mismatch quiesces.
       Quiesce waited only for reads, so the re-executed AMO updates the
       location a second time.
     - Serious
     - Quiesce waits for an issued device load or atomic. A completed one goes
       to the replay buffer, and one whose write never issued or was refused is
       abandoned.
     - Mismatch during an AMO with slow B, memory compared with Spike. Not yet
       covered.
   * - 11
     - A permanent fault on trailing lane 1 lets one instruction through per
       rollback. The forced post-rollback epoch verifies each time and clears
       the retry counter, so the fault never escalates.
     - Serious
     - The retry counter is cleared only when an epoch opened after the forced
       post-rollback epoch verifies. Retirement counts are absolute.
     - Permanent-fault test, escalation after RETRY_LIMIT rollbacks. Not yet
       covered.
   * - 12
     - A detection-only to rollback switch opens the first epoch on an off
       bank, and chains of short epochs open slots before their banks reach
       retention. The wake queue overflows and an undo word is lost.
     - Serious
     - A slot is never opened before its bank reaches retention. Optional
       boundaries wait, drain points stall, forced boundaries are deferred, and
       the mode switch waits for such a boundary.
     - Mismatch while banks are waking, and a mode switch under traffic. Not
       yet covered.
   * - 13
     - A device store is known only from its request, which can come after its
       record, so the boundary before it cannot be placed.
     - Minor
     - A store's record carries its address in the write-data field, and the
       device check runs one stage ahead of the policy.
     - Bracketed device store with boundaries checked. Not yet covered.
   * - 14
     - Each 96-by-72 undo array needs a 128x64 and a 512x8 macro, 32 macros in
       all.
     - Minor
     - Accepted and recorded in the plan.
     - make synth and make pnr. Not yet run.

2 Second Review
===============

A second review of the revised plan found six further failing cases. The rules
that fix them are stated in the interface specification. The table uses the
same columns.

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
     - Strobe upset injection with forwarding. Not yet covered.
   * - 16
     - A split-to-lockstep change loses stores that have retired but were not
       yet presented, and a lockstep-to-split change strands the trailing
       core's copies of the last stores.
     - Serious
     - Mode changes use the draining halt, the trailing core's halt is delayed
       by the skew, and the last epoch is closed, verified and drained before
       the switch.
     - Split-to-lockstep switch with stores outstanding, and lockstep exit
       under store traffic. Not yet covered.
   * - 17
     - A core that never acknowledges a halt or an invalidate hangs the
       recovery while the fault pair reads healthy.
     - Serious
     - ACK_TIMEOUT bounds both acknowledges, bus waits excluded, and expiry
       escalates.
     - Core model that withholds each acknowledge. Not yet covered.
   * - 18
     - minstret and mcycle were not restored, so after a rollback the two
       cores read different counter values and a healthy pair mismatches.
     - Serious
     - minstret is restored from the target's start retirement count and
       mcycle from the block's cycle count, the same to both cores, and the
       counters stop while a core is halted.
     - Counter reads after a rollback in both cores. Not yet covered.
   * - 19
     - A corrupted fetch address in the leading core can read a device before
       any comparison.
     - Serious
     - In lockstep a fetch to a device range is answered with the fetch error
       flag and no AXI read.
     - Fetch into a device range in lockstep, device read count checked. Not
       yet covered.
   * - 20
     - A failed store write leaves memory different from the program while the
       fault pair reads healthy.
     - Serious
     - In the lockstep modes a write error response escalates, besides the log
       and the interrupt.
     - Write error injection in lockstep and in split mode. Not yet covered.
