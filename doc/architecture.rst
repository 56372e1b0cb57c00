..
   ============================================================================
   architecture.rst
   Design of the lockstep and rollback subsystem
   ============================================================================

============================
Kununurra-DCLS Architecture
============================

1 Design
========

Kununurra-DCLS sits between two RV64GC cores and the SoC. In split mode the
cores run independently, each through its own AXI set. In the two lockstep
modes core 0 leads and core 1 trails by a programmed skew of 1 to 4 cycles.
Every input of the leading core is replayed to the trailing core skew cycles
later, so two healthy cores produce identical requests skew cycles apart, and
only the leading core's requests reach the SoC.

Errors are caught in two ways. The trailing core's fetch and data requests are
compared field by field, every cycle, with delayed copies of the leading core's
requests. Each core's retirement records are folded into a CRC-64 per epoch,
and the two CRCs are compared once both cores have passed the epoch boundary.
This keeps comparator activity low, but an error in a register value can
surface up to an epoch late, so stores wait in a gated store buffer until their
epoch verifies. In rollback mode the block also keeps a shadow of the
architectural state and an undo log per epoch, and repairs a mismatch by
restoring both cores to the last verified boundary.

The design has one clock (575 MHz on ASAP7) and one active-low asynchronous
reset released through a synchronizer. The checking units run on a gated copy
of the clock that is stopped in split mode. What is seen at the ports and
registers is specified in the Kununurra-DCLS Interface document. This document
describes how the block meets it.

2 Units
=======

The block is eleven units under the top level ``kun_dcls_top``. The table gives
each unit and its job.

.. list-table:: Units
   :header-rows: 1
   :widths: 16 20 64

   * - Unit
     - Module
     - Job
   * - ingress
     - ``kun_ingress``
     - Capture of both cores' ports, record formatting, CSR address to shadow
       index mapping, skew delay lines toward the trailing core and for the
       leading core's requests, routing of requests by mode
   * - compare
     - ``kun_compare``
     - Field-wise comparison of delayed leading requests with trailing
       requests, count of compared stores per epoch, comparator self-test
   * - signature
     - ``kun_signature``
     - Two-stage CRC-64 over up to two records per cycle per core, epoch close
       by retirement count, CRC comparison, trailing-arrival watchdog
   * - shadow
     - ``kun_shadow``
     - 95 entries of 64 bits with SEC-DED in flops plus the PC, two write
       ports, first-write detection, scrub
   * - checkpoint
     - ``kun_checkpoint``
     - Eight slots in an in-order buffer, dirty and lane vectors, undo RAMs
       with power states, wake warning, verification and commit, parallel
       restore
   * - store buffer
     - ``kun_store_buffer``
     - 64 entries with per-byte SEC-DED, epoch tags and verified bits,
       byte-merged forwarding to loads, in-order drain with bursts, squash
   * - policy
     - ``kun_policy``
     - Boundary triggers and the adaptive minimum distance
   * - io
     - ``kun_io``
     - Device ranges, drain points, compare before issue, replay buffer,
       interrupt delivery
   * - rollback sequencer
     - ``kun_rollback_seq``
     - Start-up, halt, quiesce, undo, restore, resume, retry and escalation,
       lockstep entry and exit
   * - bus
     - ``kun_bus``
     - Two sets of AXI4 fetch and data masters, AXI_OUTSTANDING (16 by
       default) outstanding per direction, atomic engine, split-mode
       ordering, error mapping
   * - control
     - ``kun_control``
     - APB4 registers, clock enable, error logs, counters, fault pair

The shared pieces are the package ``kun_pkg`` (records, requests, epoch
identifiers, enums and the build-time CSR list), the SEC-DED codes (72,64) for
shadow and undo words, (13,8) for store-buffer bytes and (44,37) for
store-buffer addresses, a FIFO, an AXI register slice whose skid entry can be
dropped, and the wrappers ``kun_sram`` (one-port RAM with active, retention
and off states), ``kun_clock_gate``, ``kun_sync`` and ``kun_reset_sync``.

3 Data Flow by Mode
===================

In split mode ingress passes each core's fetch and data requests straight to
its own bus set. The bus orders a load after an older outstanding write to the
same word, and device loads, atomics and fences after every older write. The
checking units receive no clock.

In the lockstep modes ingress sends the leading core's fetches to set 0 at
once, and splits its data requests three ways: stores to the store buffer,
normal loads to the store buffer's lookup (which issues the AXI read), and
drain points (device loads, atomics, fences and any request to a device range)
to the io unit. Both cores' requests go to compare, the leading core's through
a delay line of skew cycles. Only the requests that ingress passes on enter
that line, so a request that the leading core presents while it acknowledges
a rollback's halt, which ingress takes and discards, never reaches the
compare. Both cores' records go to the signature unit, and the leading
core's records go through the policy to the shadow. Every response
and ready toward the trailing core comes from a delay line of skew cycles fed
by what the leading core received, which the rise of the trailing core's halt
acknowledge clears (Interface, section 3.6). Set 1 is idle.

4 Epochs and Checkpoints
========================

An epoch is the run of instructions between two boundaries, and a boundary is a
retirement count. The policy watches the leading core's records, places
boundaries and pushes each boundary count to both CRC engines. Each engine
closes its epoch when its own core's count reaches the boundary, so a boundary
can fall between lane 0 and lane 1 of a cycle and the two streams need no
alignment. The policy can also close the open epoch at the current count with
no record pending, which drain points need. Closing an empty epoch does nothing.

Each epoch owns one of eight checkpoint slots, allocated at the top and
committed from the bottom, as in the in-order checkpoint buffer of Checkpoint
Allocation and Release, section 3 (Checkpoint Buffer Organization). The table
lists what a slot holds.

.. list-table:: Checkpoint slot
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Content
   * - Epoch identifier
     - Slot index and a wrap bit
   * - Start PC
     - Next PC of the last instruction before the boundary (lane 0's when the
       boundary splits a cycle), in flops, so the restore PC is ready at once
   * - Start counts
     - Retirement count and store sequence number at the boundary
   * - Dirty vector
     - 95 bits, one per shadow entry, set on the first write in the epoch
   * - Lane vector
     - 95 bits, the lane whose undo RAM holds the saved value
   * - State
     - Free, open, closed or verified
   * - Undo bank
     - Two one-port RAMs, one per retirement lane, 96 words of 72 bits

An epoch verifies when both CRCs are present and equal, every store that
retired in it has been presented by both cores, compared equal and taken into
the store buffer, and every older epoch has verified. The store buffer reports
how many stores it has taken, because a store can be compared while it still
waits in the ingress queue behind a full buffer, and the broadcast below would
miss it. A verified slot is committed at once, its bank is
switched off, and a broadcast sets the verified bit of its stores in the store
buffer. When the sequencer latches a mismatch, verification and commit freeze
in the cycle of detection. A verify that meets its condition in that cycle is
cancelled, and the target is the bottom slot of that same cycle, so a commit
cannot move the bottom pointer past the target while the latch is taken. Every
younger epoch is restored with the target, because a commit during the
rollback would free a bank and drain stores that the restore still needs.

The verified broadcast carries the slot index and the wrap bit, and it sets
only entries that were allocated before it. A slot freed by a commit is not
opened again until its broadcast has reached the store buffer, so a late
broadcast can never mark a store of the slot's next epoch.

5 Store Path
============

The store buffer is an in-order queue of 64 entries in flops. Each leading-core
store allocates the tail entry. Its epoch is the slot whose store-sequence range
holds the store's sequence number, which works for any delay between retirement
and request. A full buffer holds the data port's ready low.

Each byte lane holds 8 data bits with a (13,8) SEC-DED code and its strobe in
triplicate. The strobes feed the youngest-byte select through a majority
voter, because the select needs them correct before any code is decoded, and
the data code is decoded after the byte select. The address is held as a
(44,37) code word, and the forwarding compare matches when the stored word is
within Hamming distance 1 of the encoded load address, so a single upset
neither gains nor loses a forward. Distance 2 is an uncorrectable error.

Every entry has a verified bit set by the checkpoint unit's broadcast. The
drain gate and the squash read that bit, and the epoch tag is never looked up
among the live epochs for this purpose, because a tag can alias a younger live
epoch once the slot ring wraps while a verified store waits for AXI. Stores
drain in order with one AXI identifier and up to AXI_OUTSTANDING writes
outstanding, 16 by default. The bus keeps them in a write table of that
depth, whose pointers wrap at its last entry, so the depth need not be a
power of two. Consecutive stores to ascending words of one 64-byte block of
normal memory form one INCR burst of up to 8 beats, so sequential stores
drain at one beat per cycle.
Device stores are never combined. An entry is freed by its B response and can
be allocated again in the next cycle at the earliest. A load taken in the cycle
of the B response or the one before it delays the reuse by up to two cycles
(section 6).

A leading-core stall behind a full buffer is charged by what holds the drain.
When set 0's AW or W channel is refused by the SoC, or the next verified store
waits because AXI_OUTSTANDING writes are outstanding at the port, the cycle is
counted as bus backpressure (STALL_BUS). Otherwise it is counted as
STALL_SB_FULL, the subsystem's own share, which covers stores waiting for their
epoch to verify and a buffer whose every written store waits for its response.
The bus and the store buffer register the flags for this split, and control
delays the stall causes by one cycle to meet them.

On rollback the entries without their verified bit are dropped from the tail.
Verified entries keep draining throughout. A write error response cannot be
precise, because up to AXI_OUTSTANDING - 1 younger stores are already on AXI
when it returns, so it is logged, raises the bus-error interrupt and, in
lockstep, escalates.

The store threshold forces a boundary when the open epoch holds St stores, with
St at most 48. This follows the store-count trigger of Checkpoint Allocation
and Release, section 4 (Checkpoint Allocation). A threshold boundary that waits
for a slot lets later stores join the epoch, but the store hold and the core's
limit of 14 retired stores not yet transferred keep the epoch at St + 16
stores at most. The oldest unverified epoch then always fits the buffer, so
the buffer cannot deadlock full of one epoch.

6 Loads and Drain Points
========================

A normal load is read on AXI beside its forwarding lookup. The store buffer
places the read in its bus register in the cycle after it takes the load,
unless older reads wait for the bus. The lookup takes a snapshot of the
youngest byte for each of the load's bytes across every entry that was valid
in the cycle the load was taken, including entries written but not yet
acknowledged. After the load address is encoded, the lookup takes four stages:
the address compare, the youngest candidate of each group of eight entries
with its lane read, the youngest group, and the byte decode. The load holds
its slot, whose number is the read's AXI identifier, until both the R data and
the snapshot are in, and the forwarded bytes then replace those of the R data.
A load covered entirely by the snapshot is read all the same and takes every
byte from the snapshot, because answering it earlier would free an identifier
whose read is still in flight.

A B response can free a store's entry after the load's read has left and
before the compare reaches that entry. AXI does not order the read after the
write, so the compare keeps every entry that was valid when the load was
taken. An entry freed in the cycle a load is taken or in the cycle after is
therefore not reallocated until that lookup has read its lanes and epoch.

Device loads, atomics and fences are drain points. The policy closes the open
epoch, the io unit waits until every older epoch has verified and the older
stores that the access must follow have drained, then waits for the compare
unit to report the trailing copy equal, and only then issues the access or
answers it from the replay buffer. The result is kept in the replay buffer,
tagged with the epoch, and the epoch is closed again after the access's
instruction completes. Closing and verifying an open epoch that holds
retired instructions adds a few cycles to the access's latency (Kununurra-DCLS
Interface, section 6.5).
Because a drain point waits for every older epoch, at most one
drain-point access is unverified at a time, and a rollback that reaches it
restarts exactly at it. A replay entry is freed when its epoch verifies.

The atomic engine uses AXI exclusive access. An AMO is an exclusive read, an
ALU step and an exclusive write, repeated from the read until the write returns
EXOKAY. A read answered OKAY marks a slave without a monitor, and a plain write
follows. An atomic's write reaches AXI only after its request compared equal
and every older epoch verified, so its effect depends on verified state alone.

7 Shadow, Undo and Restore
==========================

The shadow holds 31 integer, 32 FP and 32 listed CSR entries as 72-bit code
words in flops, plus the PC (the next PC of the last completed instruction).
It is fed from the leading core's records in both lockstep modes, so a switch
from detection only to rollback needs no copy. Each lane has one write port. A
write whose entry is clear in its epoch's dirty vector is a first write, and
the old code word goes to that lane's undo RAM at the entry's address. When
lane 0 writes the same entry in the same cycle, lane 1's old value is lane 0's
new code word, and the old-value read also forwards from writes still in the
pipeline. An entry is saved at most once per epoch, and each lane writes one
word per cycle, so the one-port RAMs never conflict. A scrubber corrects one
entry per cycle through an idle write port and marks an entry it cannot correct
as poisoned.

In rollback mode an undo bank is active while its slot is open and in
retention while the slot is closed and unverified or free. Outside rollback
mode every bank is off, except that a requested switch to rollback mode
raises the free banks to retention. Free banks are kept in retention, so boundaries can
follow in consecutive cycles while slots are free, as a run of device stores
needs. A bank takes 8 cycles to leave the off state, longer than the warning
a device store gives, so no smaller set of banks could bracket every run. The
policy raises a wake warning when a boundary is near, which makes the next
bank active, and undo writes that arrive while a bank is still waking wait in
a queue sized for the wake latency. A slot whose bank has not reached
retention is never opened. Optional boundaries wait, drain points stall and
forced boundaries are deferred, so no undo write is dropped. This applies the
drowsy storage of Checkpoint Allocation and Release, section 6 (Leakage Power
of Checkpointed and Released Registers), to storage that is read only on
recovery.

The banks must be out of the active state for at least 70% of bank-cycles in
error-free rollback mode. Retention counts as out of the active state, so the
free banks held in retention cost leakage but nothing against this budget.
Over an epoch of L cycles the active bank-cycles are those given in the
table.

.. list-table:: Active bank-cycles per epoch
   :header-rows: 1
   :widths: 50 20 30

   * - Cause
     - Cycles
     - Note
   * - Open slot
     - L
     - One bank
   * - Hold after the close
     - 5
     - Slot-state register and CLOSE_HOLD of 4
   * - Wake warning of the next bank
     - W
     - 16 for the distance trigger at one instruction per cycle. The store
       trigger warns 4 stores ahead of the threshold.

With W of 16 the active share is (L + 21) / 8L, and the budget holds for
epochs of 15 cycles or more on average. At the default minimum distance of 128
instructions and one instruction per cycle it is 14.6%, so the banks are out of
the active state for 85.4% of bank-cycles. Bursts of short epochs, such as
boundaries around device accesses, are allowed while the average stays above
15 cycles.

The restore computes for every entry its source, the oldest unverified slot
with the entry's dirty bit set, and then walks the entries two per cycle. Each
entry is read from its source RAM, or from the shadow if it has no source,
corrected, written back into the shadow and sent to both cores' restore ports.
Two entries in the same RAM cost an extra cycle, so the walk takes at most 95
cycles. The restore PC is the oldest unverified slot's start PC. mcycle and
minstret are written from the block's counter mirrors rather than the
shadow, because the cores do not report counter increments as records and a
trap record ends an instruction that does not retire. An uncorrectable error
in an undo word or a poisoned shadow entry escalates.

8 Rollback Sequence
===================

In rollback mode a mismatch starts the sequence below in the cycle after
detection. The sequencer steps through the states below. Detection also starts
the wake of every unverified bank.

1. Halt. Freeze verification and commit, raise halt to both cores (the trailing
   one skew cycles later) and stop the policy. No fetch or normal load is
   presented on AR for the first time after the detection cycle, and no
   device load or atomic read starts on AXI after it. An atomic whose read
   was on AXI before detection runs to its end, its exclusive write and any
   repeated read included.
2. Quiesce. Wait for both halt acknowledges, every outstanding read, and an
   issued device load or atomic. Load and fetch responses are dropped. The
   result of an issued device load or atomic goes to the replay buffer and
   never to a core. A drain-point access that completed, including an AMO or
   SC whose write returned EXOKAY, is kept there. An atomic whose write never
   issued or was refused left memory unchanged and is abandoned. Verified
   stores keep draining.
3. Restore. Walk the entries, set both retirement counts to the target slot's
   start count and invalidate both cores in parallel.
4. Resume. Load the PC, resume the leading core and the trailing core skew
   cycles later. The restored epoch reopens in the target slot, and the policy
   forces a boundary after the first completed instruction.

When the target is taken, two cycles after detection, control records it in
ROLLBACK_LOG with the epoch open in the policy in that cycle and the number
of epochs restored, which it reads from the checkpoint unit's live-slot count.

The policy places no boundary while the sequencer halts the cores. The forced
post-rollback boundary waits for a slot that is free and whose verified
broadcast has been applied in the store buffer.

Each rollback increments a retry counter, which is cleared only when an epoch
opened after the forced post-rollback epoch verifies. A permanent fault that
lets one instruction through per rollback therefore still escalates. A halt or
invalidate acknowledge that does not arrive within ACK_TIMEOUT cycles, bus
waits excluded, escalates rather than hanging the recovery with a healthy
fault pair.

9 Policy
========

The policy places a boundary for any of the triggers below, always after an
instruction's last record. The table gives the rule for each trigger.

.. list-table:: Boundary triggers
   :header-rows: 1
   :widths: 18 82

   * - Trigger
     - Rule
   * - Instruction
     - Instructions in the open epoch reach the distance D
   * - Store
     - Stores in the open epoch reach St, or the open epoch's oldest store has
       waited STORE_AGE cycles
   * - Device
     - Before and after every drain point and device store, a device store
       being recognized from its record's address one stage ahead of the
       policy
   * - Interrupt
     - Before a trap record whose cause is an interrupt, when a slot is free
   * - Post-rollback
     - After the first completed instruction following a resume, which is the
       forced checkpoint after a rollback of Checkpoint Allocation and
       Release, section 4 (Checkpoint Allocation)
   * - Mode
     - At a mode change, to close the last epoch

The distance D adapts with the rollback-history scheme of Checkpoint Allocation
and Release, section 4 (Adaptive Checkpoint Allocation Policy). A count of
checkpoints since the last rollback sets D to Dmin until it reaches Mark 1, to
Max/2 until Mark 2, and to Max after that, and a rollback clears the count.
The lockstep entry counts as the first checkpoint, and every boundary adds
one.
While the checkpoint buffer and the store buffer are both above their
utilization marks, D is at least Max/2, after the resource-aware part of the
same scheme. Every value is a register with a reset default. A new epoch needs
a free slot whose bank has reached retention.

10 Modes
========

Modes change only at a drained boundary, where every epoch has verified, the
store buffer is empty and no transaction is outstanding. Every halt for a mode
change is a draining halt, in which each core presents every retired store
before it acknowledges. In the lockstep modes the trailing core's halt request
and drain flag are always the leading core's delayed by the skew, through a
delay line in the sequencer that runs in every state, escalation included.
Entering lockstep halts both cores, waits for their transactions, loads the
shadow with the entry state, writes it to both cores, invalidates both and
resumes them with the skew, because the cores' caches and predictors would
otherwise differ and a healthy pair would mismatch. An entry from split mode
moves core 1's halt request onto the delay line, so its drain wait also
waits until the halt has reached every tap of the line, and core 1's
request never falls before the release. Leaving lockstep first
halts both cores, then asks the policy to close the last epoch at the count
where they stopped, waits until it has verified and drained, loads core 1's PC
from its split entry register and resumes both, core 0 continuing at the
shadow PC. Halting first means the closed epoch holds every instruction the
cores completed. A switch between the two lockstep modes needs no halt and
takes effect at a boundary. An escalation ends a change in progress. The mode
in force is kept, and the shadow load, epoch entry and count load of the
change are not issued.

11 Timing and Area Plan
=======================

At 575 MHz a cycle is 1.74 ns and a 32-bit add takes about 1.1 ns at the slow
corner, about ten gate levels per cycle. The paths below are pipelined in the
RTL as given in the table. The worst paths after synthesis are listed in the
Kununurra-DCLS Physical Design document, section 4.

.. list-table:: Pipelining
   :header-rows: 1
   :widths: 40 60

   * - Path
     - Plan
   * - Store-buffer forwarding lookup
     - Probe encode, then four stages: address compare, youngest in each
       group of eight entries, youngest group, byte decode
   * - CRC-64 fold of two records
     - Whole fold in the first stage, state loop in the second
   * - Shadow old-value read with ECC encode
     - Registered 95-to-1 read ahead of the undo write
   * - Device-range compare on the record path
     - One stage ahead of the policy
   * - Device-range compare of a leading data request
     - On the request queue head and on the first stage of the request
       delay line, never between the core port and a register
   * - Device-range compare of a lockstep fetch
     - Request registered, then the range compares registered, then the
       refusal ahead of the AR slice
   * - Restore source selection
     - Two cycles
   * - Checkpoint store-count compare
     - Split at bit 16, both halves subtracted and registered, the sign put
       together in the commit cycle
   * - APB decode and read multiplexer
     - Address, data and strobes registered in the setup cycle, read data
       registered, one wait state
   * - Undo write toward the RAMs
     - Registered ahead of the RAMs, so the address never waits on the
       bank-state lookup
   * - Shadow scrub
     - Three cycles
   * - Atomic add and compare
     - 32-bit halves over two cycles

The undo RAMs are sixteen 96-by-72 arrays behind ``kun_sram``, each tiled from
a 128x64 and a 256x32 macro on ASAP7, 32 macros in all. The shadow (about 7,000
flops) and the store buffer (about 10,000 flops) are flop arrays. These figures
are estimates. The synthesized cell and flop counts are given in the
Kununurra-DCLS Physical Design document, section 3.
