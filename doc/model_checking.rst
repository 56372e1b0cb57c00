..
   ============================================================================
   model_checking.rst
   Murphi models of the rollback and store-gate protocols
   ============================================================================

==============
Model Checking
==============

1 Models
========

The ordering and replay rules of the subsystem are checked in two small
Murphi models, which were written before the rollback sequencer and follow the
rollback sequence of the interface specification, sections 5.8, 9.2, 9.3 and
10. The first model (``dv/model/kun_rollback.m``) works at the
level of messages. It holds the rollback sequencer, both cores, the store
buffer, the io unit with its replay buffer and the bus, and it runs a short
program with a store before and after a device load and an atomic, under
faults, an interrupt, a mode change and bus errors. The second model
(``dv/model/kun_store_gate.m``) works cycle by cycle. It holds the checkpoint
slot table, the store buffer with verified bits, the verified broadcast
register and the AXI writes outstanding, and it steps the verify, commit,
freeze and drain pipeline with free inputs every cycle.

Both models are run by ``make model`` from the repository root, which calls
the Makefile in ``dv/model``. It translates each model with rumur, compiles
the verifier with ``cc -O2 -mcx16``, runs it with a limit of 300 seconds and
fails on any error trace, time-out or crash. The search uses two threads
(``THREADS``). Outputs go to ``build/model``. The target is not part of CI.
The rollback model is run in five configurations (section 5), because a pass
over every environment event at once runs past the limit.

Every rule that the models showed to be needed is held in a constant named
``RULE_*`` at the top of each model. The ``counterexamples`` target of the
Makefile in ``dv/model`` (``make -C dv/model counterexamples``), which the
top-level Makefile does not have, builds one copy of the model per rule with
that constant set false and expects an error trace from each. Section 7
lists what each trace shows.

2 Rollback Handshake Model
==========================

2.1 Agents and State
--------------------

The model is a set of agents that exchange messages over bounded channels.
Requests from the cores (store presentation, normal load, checked access)
are taken by the subsystem in the step that issues them, because the ports
have no queue of their own. The table lists each agent and the state it
keeps.

.. list-table:: Agents of the rollback model
   :header-rows: 1
   :widths: 22 78

   * - Agent
     - State
   * - Leading core
     - Run, wait or halted, architectural point (retirement count, program
       position, in handler), one retired store not yet presented, draining
       flag, a sticky fault flag and the count at which the fault hit
   * - Trailing core
     - As the leading core, plus the stop count of a draining halt. It retires
       an instruction only after the leading core has retired it, and it
       takes a response only after the leading core has taken it, which is
       the skew delay line at message level
   * - Sequencer
     - Run, halt, restore, draining halt, mode drain, split, escalated.
       Halt, acknowledge and invalidate flags per core, retry counter with a
       limit of 1 (2 in one run), the post-rollback phase, the restore target, a flag for
       the one verification still allowed after detection and a flag for the
       trailing core's resume still on its way
   * - Checkpoint, policy, signature
     - Three slots in a ring with state, start point, end count, one CRC
       verdict per core, stores retired and stores compared. Shared state,
       changed atomically by the steps that place boundaries and verify
   * - Store buffer
     - Two entries with store identifier, slot tag, verified bit and sent
       flag, fed by verified broadcasts and the squash through its channel
   * - io unit and replay buffer
     - Each core's presented checked access, the access on the bus (device
       read, exclusive read or exclusive write) with its slot, count and
       generation, one replay entry with its access and slot
   * - Bus
     - One normal read, one checked access and up to two writes outstanding.
       Writes are answered in order, other responses in any order

Ghost state that only the properties read is kept beside it: the next store
owed to memory, the number of times each device load and the atomic were
performed, a verified flag per store, and a stale flag on a checked access
that was on the bus at a restore, so that its response can be told from a
fresh one.

2.2 Messages
------------

Each channel is an ordered queue. The table lists the channels, their depth
and the messages they carry. A message taken in a state that does not expect
it stops the run with an error, as does an overflowing queue.

.. list-table:: Channels of the rollback model
   :header-rows: 1
   :widths: 26 10 64

   * - Channel
     - Depth
     - Messages
   * - Sequencer to each core
     - 3
     - Halt request, restore (point), invalidate request, resume
   * - Subsystem to each core
     - 2
     - Load response, checked-access response, each tagged with the count
       of the instruction it answers and the stale flag
   * - Cores to sequencer
     - 2
     - Halt acknowledge (with the stop point), invalidate acknowledge
   * - Checkpoint and sequencer to store buffer
     - 4
     - Verified broadcast (slot), squash

The errors that a core raises are a response while it is not waiting, a
stale response, a response of the wrong kind, a halt request while halted or
draining, and a restore, invalidate or resume while running. The sequencer
raises an error on an acknowledge it did not request. The store buffer raises
an error on any other message.

2.3 Program and Environment
---------------------------

Both cores run the same program, given in the table. The epochs follow the
policy's device, interrupt and post-rollback triggers. A fault-free run
without the interrupt forms four epochs, so the ring of three slots wraps
even without a rollback.

.. list-table:: Program of the rollback model
   :header-rows: 1
   :widths: 12 22 66

   * - Position
     - Instruction
     - Role
   * - 0
     - Store 0
     - Gated store in the first epoch
   * - 1
     - Load
     - Normal load, issued at once, outstanding during a halt
   * - 2
     - Device load
     - Drain point with boundaries before and after
   * - 3
     - Store 1
     - Store to the atomic's word, which the atomic must follow
   * - 4
     - AMO
     - Drain point through the exclusive read and write
   * - 5
     - End
     - The policy closes the last epoch
   * - Handler
     - Device load
     - Reads the interrupting device, which clears the interrupt line

The environment can do each of the following at any step, within the budgets
given. Each budget is the smallest at which the events meet one another.

.. list-table:: Environment of the rollback model
   :header-rows: 1
   :widths: 30 12 58

   * - Event
     - Budget
     - Effect
   * - Transient fault in a core
     - 2 (3 in one run)
     - The core's later records, requests and fetches differ. Detected by
       CRC, request compare or fetch compare
   * - Interrupt line rises
     - 1
     - Taken by the leading core at a boundary and by the trailing core at
       the same retirement count
   * - Mode change request
     - 1
     - Lockstep exit through the draining halt
   * - Core never acknowledges
     - 1
     - A halt or invalidate request stays unanswered until the acknowledge
       limit expires
   * - Store write answered SLVERR
     - 1
     - Escalation
   * - Exclusive write refused
     - 1
     - The atomic repeats from the read, or is abandoned while halting

3 Store Gate Pipeline Model
===========================

3.1 Registers
-------------

The second model has one rule, the clock. Every register below is read at the
start of the cycle and written at its end, and each choice of the inputs in
section 3.2 is one instance of the rule. The table lists the registers.

.. list-table:: Registers of the store gate model
   :header-rows: 1
   :widths: 24 12 64

   * - Register
     - Size
     - Content
   * - Slot table
     - 3
     - State (free, open, closed), wrap bit, start store sequence, stores
       retired, stores compared, trailing CRC present. Bottom and top
       pointers
   * - Store buffer
     - 3
     - Sequence, epoch tag (slot and wrap), verified bit. The first
       entries up to the count sent are on AXI
   * - Writes outstanding
     - 2
     - One AXI identifier, so B responses free the head in order
   * - Verified broadcast
     - 1
     - Valid and epoch, written by the verify stage, read by the store
       buffer one cycle later
   * - Leading core
     - 1
     - Store waiting for a free entry, forced boundary pending
   * - Sequencer
     - 1
     - Run, halt or escalated, restore target, escalation squash pending

Store sequence numbers are kept relative to the next store owed to AXI, so
the model stays finite across any number of rollbacks. The store threshold
is 2 in a buffer of 3.

3.2 Inputs
----------

The inputs of one cycle are chosen freely, except where the state rules an
input out (a CRC only for a closed slot, a compare only for a store not yet
compared, a B response only for a write outstanding). The table lists them.

.. list-table:: Inputs of one cycle
   :header-rows: 1
   :widths: 22 30 48

   * - Input
     - Values
     - Meaning
   * - Leading core
     - None, store, boundary
     - A store request into the open epoch, or a boundary from the
       instruction trigger. Stores continue during the halt and are squashed
   * - Trailing core
     - None, CRC equal, CRC differs, store compared
     - Arrival of the trailing CRC for the oldest closed slot without one, or
       the compare of the oldest uncompared store
   * - Bus
     - None, OKAY, SLVERR
     - B response for the oldest write outstanding
   * - Mismatch
     - Yes, no
     - A request compare failure from elsewhere
   * - Quiesced
     - Yes, no
     - The sequencer's halt and quiesce have finished

3.3 Timing
----------

The model holds the stalls of the design (a full buffer, and a boundary
waiting for a free slot, Architecture, sections 5 and 9), the two that rules
M11 and M12 add, and no bypass.
In one cycle the following happens, all from registered values:

- The verify stage commits the bottom slot when it is closed, its trailing
  CRC is present and equal, and its stores are all compared, and it loads the
  broadcast register.
- The drain issues the next unsent entry when its verified bit is set and
  fewer than two writes are outstanding.
- A B response frees the head entry.
- The broadcast register sets the verified bit of every entry with the same
  slot and wrap bit that was held at the start of the cycle.
- A store allocates the tail entry when the buffer was not full at the start
  of the cycle, and a store that reaches the threshold requests a boundary.
- A boundary closes the open slot and opens the next one when that slot was
  free at the start of the cycle.
- A mismatch latches the bottom pointer as the target, and a later quiesced
  cycle squashes the entries without their verified bit and reopens the
  target.
- An SLVERR response escalates, and the entries without their verified bit
  are dropped in the first cycle with no broadcast in flight.

4 Properties
============

Both models check the properties in the table. A property that fails ends the
run with a trace. For the deadlock check each model has a rule that settles
the environment at any point, after which no fault, interrupt, mode change,
hang, bus error or mismatch is injected. The liveness property is asked only
of settled states, because otherwise a later fault and its rollback could
satisfy it from a state that is in fact stuck.

.. list-table:: Properties
   :header-rows: 1
   :widths: 32 34 34

   * - Property
     - Rollback model
     - Store gate model
   * - No store reaches AXI before its epoch verifies
     - Checked at each write issue against the store's ghost verified flag,
       and its data must come from a core without a fault
     - Checked at each write issue against the ghost verified flag of the
       entry
   * - Every verified store is written exactly once and in order
     - Each write must carry the next store owed. A squash must not drop an
       entry whose epoch verified. At the end of the program both stores
       have been written
     - Each write must carry relative sequence 0. A squash or escalation
       must not drop an entry whose epoch verified or that is on AXI
   * - No device load or atomic is performed twice
     - Each device read and each accepted exclusive write is counted and may
       happen once. A mode switch must leave no replay entry and no
       presented access behind
     - Not modeled
   * - The restore target is the oldest epoch unverified once verification
       has stopped
     - At restore the target equals the slot latched at detection (the
       bottom slot, or the one above it when the bottom slot may still
       verify), is the bottom slot, is not verified, and starts no later
       than the first fault of either core
     - At restore the target is still live and equals the bottom pointer
   * - No deadlock
     - No state without a successor (rumur's stuck check). After the
       environment settles, from every state a finished state can be
       reached: program end, mode switch, or escalation with every verified
       store written
     - After the inputs stop injecting errors, from every state a state with
       an empty store buffer and only the open slot live can be reached
   * - Recovery
     - No more transient faults than RETRY_LIMIT raise the fault pair
     - A store threshold epoch never holds more stores than the threshold

5 Results
=========

The models were run with rumur v2025.02.02 (Debian package 2025.02.02-1) and
gcc 12.4 on an 8-core machine that other jobs were loading at the same time
(load average about 30). The command is ``make model`` from the repository
root. The verifier uses 2 threads for the search and one for the liveness
pass that follows it. The configurations of the rollback model differ only
in which environment events of section 2.3 are enabled, which the Makefile
sets on a copy of the source. The table gives the result of each run in an
earlier ``make model`` of the models in their present form. The ``make
model`` that the README gives (Release Status), of the same models on a
loaded machine, also ended with no error and took 151 s, 29 s, 279 s, 40 s,
70 s and 188 s in the order of the table. Two tries before it stopped
``kun_rollback_live_irq`` at the 300 s limit under a heavier load, so the
wall times depend on the load of the machine.

.. list-table:: Results of ``make model``
   :header-rows: 1
   :widths: 22 28 14 16 10 10

   * - Run
     - Environment
     - Liveness
     - States
     - Rules fired (millions)
     - Wall time
   * - ``kun_rollback_safety_irq``
     - Every event but the mode change
     - Not run
     - 13,314,212
     - 45.5
     - 112 s
   * - ``kun_rollback_safety_mode``
     - Every event but the interrupt
     - Not run
     - 2,736,598
     - 9.3
     - 20 s
   * - ``kun_rollback_live_irq``
     - Faults and interrupt
     - Proved
     - 3,279,714
     - 11.4
     - 212 s
   * - ``kun_rollback_live_mode``
     - Faults and mode change
     - Proved
     - 705,260
     - 2.5
     - 34 s
   * - ``kun_rollback_retry``
     - Three faults at a retry limit of 2
     - Proved
     - 739,550
     - 2.5
     - 50 s
   * - ``kun_store_gate``
     - Every input
     - Proved
     - 968,544
     - 19.6
     - 146 s

Every run ended with no error. The rollback model with every event enabled
and no liveness pass explored 32,850,864 states without error, but took
325 s on two threads, past the limit, so the interrupt and the mode change are
now taken in separate safety runs as well. The ``counterexamples`` target
of the Makefile in ``dv/model`` gave an error trace for each of the 16 rule
switches.

6 Rules Decided While Modeling
==============================

Writing the models needed the decisions below. Each one is a rule that the
RTL follows and the specification states. Those marked with a counterexample
in section 7 were shown necessary by a trace.

.. list-table:: Rules
   :header-rows: 1
   :widths: 8 72 20

   * - Rule
     - Statement
     - Evidence
   * - M1
     - Verification and commit stop with the timing of an escalation. The
       bottom epoch still verifies when its condition holds in the detection
       cycle, and no later epoch does. The target is the bottom slot once
       verification has stopped, and the restore reads it only then.
     - RB-1, RB-11, SG-1
   * - M2
     - From detection until a core is resumed, no load or checked-access
       response is delivered to it, and the responses already in the delay
       line toward the trailing core are dropped at detection. From the
       leading core's resume, the responses it receives go into the delay
       line as usual and reach the trailing core after its own resume.
     - RB-2, RB-10
   * - M3
     - After a resume, while a replay entry waits for its access to be
       executed again, interrupt delivery to both cores is held.
     - RB-3
   * - M4
     - Quiesce waits for an issued device load or atomic to finish. Its
       result goes to the replay buffer and never to a core.
     - RB-4
   * - M5
     - With halt_drain set, a core that has presented a drain-point access
       completes it before it acknowledges. The trailing core stops at the
       retirement count of the leading core's acknowledge.
     - RB-5
   * - M6
     - A mismatch latched during a draining halt clears halt_drain on both
       cores, so a core still draining stops at once.
     - RB-6
   * - M7
     - The verified broadcast carries the slot and wrap bit and sets only
       entries allocated before it. A slot freed by a commit is not opened
       again before its broadcast has reached the store buffer.
     - RB-7
   * - M8
     - A mode change does not start its draining halt while a replay entry
       waits for its access to be executed again.
     - RB-8
   * - M9
     - The squash of unverified entries takes effect before either core is
       resumed.
     - RB-9
   * - M10
     - The drain gate and the squash read the entry's verified bit. The
       epoch tag is never looked up among live epochs for this purpose.
     - SG-2
   * - M11
     - The store threshold is below the store buffer depth, and while a
       threshold boundary waits for a free slot the next store request is
       stalled (data-port ready low).
     - SG-3, SG-4
   * - M12
     - Escalation drops the unverified entries only in a cycle with no
       verified broadcast in flight.
     - SG-5
   * - M13
     - An entry freed by a B response is allocated again at the earliest in
       the next cycle.
     - Model choice
   * - M14
     - The policy places no boundary while the sequencer halts, and the
       forced post-rollback boundary waits for a slot that is free and whose
       broadcast has been applied.
     - Model choice
   * - M15
     - The acknowledge limit is set above a healthy core's acknowledge time
       without bus waits, so only a core that never answers reaches it.
       Expiry escalates, and the escalation neither restores nor resumes.
     - Model choice
   * - M16
     - The fetch compare can detect a fault at any time, so a rollback can
       start while a checked access is on the bus. The quiesce rules above
       are written for that case.
     - Model choice
   * - M17
     - The rollback ends when the leading core is resumed, and the trailing
       core is resumed skew cycles later. A mismatch after the leading
       core's resume starts a new rollback, and the trailing core then sees
       its resume before the new halt request.
     - Model choice
   * - M18
     - From detection to the resume, no request of the leading core is
       taken, and a store or checked access the trailing core presents is
       discarded without a compare.
     - Model choice
   * - M19
     - A mismatch escalates instead of rolling back when the retry counter
       has reached RETRY_LIMIT, so RETRY_LIMIT rollbacks are made without
       progress. The counter is cleared when an epoch opened after the
       forced post-rollback epoch verifies.
     - Model choice

7 Counterexamples
=================

Each counterexample below was found by a model run and is reproduced by the
``counterexamples`` target of the Makefile in ``dv/model`` (``make -C
dv/model counterexamples``, not a target of the top-level Makefile) with its
rule switched off. The search
is multi-threaded, so the trace found, and its length (4 to 71 steps so
far), can change from one run to the next. The summaries give the case that
the traces of several runs share. The table also names the rule that fixes
each one.

.. list-table:: Counterexamples
   :header-rows: 1
   :widths: 8 20 52 20

   * - Trace
     - Switch and failure
     - Summary
     - Fix
   * - RB-1
     - ``RULE_FREEZE``, restore target already verified
     - The leading core takes the interrupt and closes the epoch of its trap
       record at the handler's device load. A fault in the leading core is
       caught by the fetch compare before the trailing core has reached the
       trap, so the epoch is latched as the target. The trailing core then
       takes the interrupt, the epoch meets its verify condition during the
       halt and is committed, and the restore finds its slot free.
     - M1
   * - RB-2
     - ``RULE_FLUSH``, response to a core that is not waiting
     - The leading core's load is on the bus when a fetch mismatch is
       detected. The load data is delivered after detection, and the
       leading core takes it after its halt acknowledge.
     - M2
   * - RB-3
     - ``RULE_HOLD_IRQ``, device load performed twice
     - A fault rolls back into the device-load epoch after the read has
       completed into the replay buffer. After the resume both cores take
       the interrupt before the replayed access. The trap epoch verifies in
       the reopened slot and frees the replay entry, the handler's own
       device load is issued, and the program's device load is then issued
       to the bus again.
     - M3
   * - RB-4
     - ``RULE_QUIESCE_CHK``, response to a core that is not waiting
     - A fetch mismatch is latched while a device load is on the bus. The
       restore does not wait for it, the cores resume, and the read data
       reaches the restored leading core, which is not waiting for it. One
       run showed the same with the atomic's exclusive write.
     - M4
   * - RB-5
     - ``RULE_DRAIN_CHK``, response to a core that is not waiting
     - After a rollback, the draining halt for a mode change reaches the
       leading core while its device load is on the bus. The core
       acknowledges without waiting and the read data then arrives at the
       halted core. Before M2 was in the model the same run ended with the
       access left behind at the mode switch, to be read again in split
       mode.
     - M5
   * - RB-6
     - ``RULE_DRAIN_CANCEL``, deadlock
     - The leading core waits for a device load when the draining halt
       reaches it. A fault is then detected (signature or fetch compare)
       and the sequencer latches. The io unit issues nothing during a
       rollback and the draining core keeps waiting for the access, so its
       acknowledge never comes.
     - M6
   * - RB-7
     - ``RULE_BCAST_FIRST``, store reached AXI before its epoch verified
     - After a rollback the ring of three slots wraps. A verified broadcast
       for a slot is still queued when that slot opens again for the epoch
       of store 1, and it sets store 1's verified bit. Store 1 drains before
       its own epoch is checked.
     - M7
   * - RB-8
     - ``RULE_HOLD_MODE``, replay entry left at a mode switch
     - A fault found during a draining halt rolls back into a device-load
       epoch with its read complete. The mode change
       starts its draining halt at once after the resume, both cores stop
       before the replayed access, and the subsystem switches to split mode
       with the entry still held. The split-mode core would read the device
       again.
     - M8
   * - RB-9
     - ``RULE_SQUASH_FIRST``, squash dropped a verified store
     - The squash is still queued at the store buffer when the cores
       resume. Store 0 is executed again, compared and verified, and the
       late squash then drops it.
     - M9
   * - RB-10
     - ``RULE_TRAIL_LINE``, deadlock
     - A rollback returns to the epoch of the normal load. The leading core
       resumes, issues the load and takes its data before the trailing core
       is resumed. The data is not passed into the delay line, so the
       resumed trailing core waits for it forever, and the draining halt of
       a mode change requested meanwhile never completes.
     - M2
   * - RB-11
     - ``RULE_GRACE_WAIT``, restore target is not the oldest unverified
       epoch
     - The interrupt boundary closes the first epoch and both cores reach
       it, so it meets its verify condition when a fetch mismatch is
       detected. It may still verify, and the target is the slot above it.
       The restore starts before that verification, so the slot it reopens
       is not the oldest unverified one.
     - M1
   * - SG-1
     - ``RULE_KILL_INFLIGHT``, restore target already verified
     - An epoch with stores closes and its trailing CRC arrives. A mismatch
       arrives in the cycle in which the verify stage commits that epoch.
       The latch takes the bottom pointer of that cycle, which the commit
       moves past, and the restore finds the target free.
     - M1
   * - SG-2
     - ``RULE_VERIFIED_BIT``, escalation dropped a verified store
     - Two stores of the first epoch verify and wait for AXI. A rollback
       frees a younger slot, and after one more boundary a live epoch has
       the same slot and wrap bit as those stores. The tag lookup sees them
       as unverified, and the escalation after an SLVERR drops them.
     - M10
   * - SG-3
     - ``RULE_STORE_THRESH``, liveness violated
     - With no store threshold, four stores enter one open epoch. Three fill
       the buffer and the fourth waits, so the core retires nothing more,
       the open epoch cannot close, and nothing verifies or drains.
     - M11
   * - SG-4
     - ``RULE_THRESH_STALL``, no epoch fills the store buffer
     - The second store reaches the threshold and a mismatch stops the
       policy in the same cycle. The third store joins the open epoch past
       the threshold. Here the epoch is squashed and nothing is lost, but
       the buffer sizing relies on the threshold being exact.
     - M11
   * - SG-5
     - ``RULE_SQUASH_WAIT``, escalation dropped a verified store
     - An epoch with three stores verifies, and a store write is answered
       SLVERR in the next cycle, while the broadcast is still in flight.
       The escalation drops the entries before their verified bits are set.
     - M12

Each counterexample calls for a directed test of the RTL. The table gives the
stimulus and the expected outcome. Until the RTL that passes it exists, each
test is carried in the known issues.

.. list-table:: Directed tests from the counterexamples
   :header-rows: 1
   :widths: 8 46 46

   * - Trace
     - Stimulus
     - Expected outcome
   * - RB-1
     - An epoch with a store closes at a device load. Before the trailing
       core presents that store, a fault is injected into the leading
       core's fetch address.
     - The epoch does not verify during the rollback and is the restore
       target. Its store is written once, after the re-execution, and the
       memory image matches Spike.
   * - RB-2
     - A load to normal memory with 40 cycles of latency is outstanding when
       a fetch mismatch is injected.
     - No beat of the load's response reaches either core after its halt
       acknowledge. The re-executed load returns data that matches Spike.
   * - RB-3
     - A fault in the epoch of a completed device load, with the device
       interrupt raised during the rollback.
     - After the resume the device load is served from the replay buffer
       before the interrupt is taken. The device sees exactly one read of
       each address.
   * - RB-4
     - A fetch mismatch is injected while a device load waits for a slow R
       response, and again while an AMO's exclusive write waits for a slow
       B response.
     - The restore starts only after the response. The re-executed access
       is served from the replay buffer, the device sees one read, memory
       is written once, and no response reaches a core during the rollback.
   * - RB-5
     - A lockstep exit is requested while a device load is on the bus to a
       slow slave.
     - Both cores complete the device load before acknowledging, at the
       same retirement count. The device sees one read and split mode
       resumes after the load.
   * - RB-6
     - A lockstep exit is requested while a device load waits, and a CRC
       mismatch is injected before the acknowledges.
     - halt_drain falls, both cores acknowledge, the rollback completes
       within the recovery budget, and the acknowledge limit does not
       expire.
   * - RB-7
     - Short epochs with one store each, a rollback, then boundaries placed
       as fast as slots free so that a slot is reopened in the cycle after
       its commit, with a store in the new epoch.
     - The new store's verified bit stays clear until its own epoch
       verifies, and no write reaches AXI before that.
   * - RB-8
     - A fault in a device load's epoch after the read completed, with a
       lockstep exit requested in the cycle after the resume.
     - The draining halt waits until the replayed device load has
       completed. The device sees one read, and no replay entry remains at
       the switch.
   * - RB-9
     - A rollback whose target epoch starts with a store, with the restore
       walk as short as the design allows.
     - The squash is applied before the first resume. The re-executed store
       is written once.
   * - RB-10
     - A rollback whose target epoch starts with a normal load to memory
       with a short latency, at skew 4, with a lockstep exit requested
       during the rollback.
     - The load data reaches the trailing core after its resume, both cores
       complete the load at the same retirement count, and the exit
       completes.
   * - RB-11
     - A mismatch injected in the cycle in which the bottom epoch's last CRC
       compare completes, with a younger epoch live.
     - The bottom epoch verifies and its stores are written once. The
       restore returns to the start of the younger epoch.
   * - SG-1
     - A mismatch injected in the cycle in which the bottom epoch's last
       store compare completes.
     - The epoch does not commit, it is the restore target, and its stores
       are not written before the re-execution.
   * - SG-2
     - A verified store held on AXI by a slave that delays B, a rollback,
       then boundaries until a slot reopens with the held store's wrap bit,
       then an SLVERR.
     - The held store is neither dropped nor written twice, and the drain
       continues in order.
   * - SG-3
     - A run of stores with no other instruction, the store threshold at
       its largest value and the trailing core slow to verify.
     - The threshold boundary closes the epoch before the buffer fills, the
       stores drain, and the data port never stays not ready.
   * - SG-4
     - A store in the cycle in which a threshold boundary waits for a slot,
       and again in the cycle a mismatch is latched.
     - The store is stalled and no epoch holds more stores than the
       threshold.
   * - SG-5
     - A store write answered SLVERR in the cycle after an epoch verified.
     - The fault pair rises, the just-verified stores are still written,
       and only unverified entries are dropped.

8 What the Models Leave Out
===========================

The rollback model was cut down for time in one way. Each of its runs has
either the interrupt or the mode change, never both, so no run checks an
interrupt and a mode change in one trace. The liveness pass also runs
without a core hang, exclusive-write refusal or SLVERR. The items below are
outside the models by choice.

- Data values. Stores, loads and CRCs carry only good or faulty, and a fault
  in both cores never yields equal values. Byte merging, forwarding to loads
  and the lookup pipeline are not modeled.
- Store-buffer ECC and the triplicated strobes with their voter. They are
  data-path rules with no ordering of their own and are left to the ECC
  injection tests.
- The undo banks, their power states and wake latency, the restore walk and
  the register writes. A restore is one message per core carrying the
  target slot's start point, the same for both cores, and the retirement
  count in it stands for the instret mirror. The mcycle mirror and the
  stopping of the core counters while halted are not modeled.
- Fetches. The fetch compare is a mismatch source, and the rule that a
  lockstep fetch to a device range returns the fetch error flag without an
  AXI read is not modeled.
- Fences, LR and SC, and the split-mode ordering rules. The atomic is an
  AMO on a slave with an exclusive monitor.
- Write bursts. Each store is one write.
- The CRC watchdog, the comparator self-test, detection-only mode and mode
  entry into lockstep.
- In the rollback model, cycle timing, the store threshold and a full store
  buffer. The skew is the ordering of the trailing core behind the leading
  core, and the trailing core's resume may come any number of steps after
  the leading core's. The 10-cycle quiesce wait, the retirement settle time
  and the recovery budget of section 10 are timing and are not modeled. In
  the store gate model, the cores, the io unit and the replay buffer.
- Mode 1 epochs after a change between the lockstep modes, and with them the
  escalation of a mismatch whose target was opened in mode 1.
- The request queue of the leading core. A store is taken by the store
  buffer in the step that presents it, so the squash of a queued request is
  not modeled.
- More than two faults, more than one interrupt, mode change, hang, SLVERR
  or refusal in a run, and a retry limit other than 1. The run
  ``kun_rollback_retry`` is the one exception, with three faults at a retry
  limit of 2 and no other event.
