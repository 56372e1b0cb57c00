..
   ============================================================================
   units.rst
   Unit descriptions: jobs, port groups, pipelines, state
   ============================================================================

=====================
Kununurra-DCLS Units
=====================

Every unit has ``clk_i`` and ``rst_ni`` (the synchronized reset), and every
unit but the sequencer, which drives it, takes ``mode_i``. The checking units
(compare, policy, signature, shadow, checkpoint and store buffer) take the
gated clock, and ingress and io also take the gated clock as ``clk_check_i``,
so their split-mode paths run while the checking clock is stopped. Port groups
are given by name, and the clock, reset and mode are left out of the tables.
Types are the package's. The shadow, checkpoint and store buffer each report
a corrected single-bit error on ``ecc_corrected_o``, which control counts in
CNT_ECC. A unit's state enums and records are declared in its own package
(``kun_<unit>_pkg``, with ``kun_sb_pkg`` for the store buffer and
``kun_ckpt_pkg`` for the checkpoint), except those that a unit parameter
sizes.

The top level passes its size parameters (Interface, section 1.1) to the
units in the table below. Each defaults to the package constant named with
it, so a unit built alone has the specified sizes. Widths derived from a
parameter (pointers, counts) are local parameters of the unit. The shadow
index keeps the package's 7 bits, because it is a field of ``kun_rec_t``,
and the store-buffer fill count on ``used_o`` keeps the 7 bits of the
UTIL_MARKS field it is compared with.

.. list-table:: Unit size parameters
   :header-rows: 1
   :widths: 22 40 38

   * - Parameter
     - Units
     - Default
   * - ``SB_ENTRIES``
     - control (STORE_THRESH and UTIL_MARKS limits and resets), store
       buffer as ``DEPTH``
     - ``SB_DEPTH`` (64)
   * - ``SHADOW_CSRS``
     - ingress, shadow, checkpoint, rollback sequencer
     - ``NUM_CSR`` (32)
   * - ``AXI_OUTSTANDING``
     - bus (fetch and write masters, write table), store buffer (drain
       queues of bursts in flight)
     - ``AXI_MAX_OUTSTAND`` (16)

1 Ingress
=========

Ingress captures both cores' ports, formats retirement records (``kun_rec_t``),
maps a CSR address to its shadow index and marks device stores, and routes
requests by mode. In split mode each core's fetch and data requests pass to its
bus set. In lockstep it splits the leading core's data requests into stores,
normal loads and checked accesses, feeds the compare unit, and delays every
response, ready and interrupt toward the trailing core by the skew.

.. list-table:: Ingress ports
   :header-rows: 1
   :widths: 22 48 30

   * - Group
     - Ports
     - Peer
   * - Cores
     - ``core_retire_i``, ``core_dreq_*``, ``core_drsp_o``, ``core_freq_*``,
       ``core_frsp_o``, ``core_halt_ack_i``, ``core_irq_o``
     - Top-level core ports
   * - Split data and fetch
     - ``split_dreq_*``, ``split_drsp_i``, ``fetch_*``, ``fetch_rsp_i``
     - bus
   * - Lockstep stores and loads
     - ``st_*``, ``st_device_o``, ``ld_*``, ``ld_rsp_i``
     - store buffer
   * - Store hold
     - ``st_hold_i``
     - policy
   * - Checked accesses
     - ``chk_*``, ``chk_device_o``, ``chk_rsp_i``, ``chk_rsp_ready_o``
     - io
   * - Compare feeds
     - ``cmp_lead_dreq_*`` with ``cmp_lead_dreq_device_o``,
       ``cmp_trail_dreq_*``, ``cmp_lead_freq_*``, ``cmp_trail_freq_*``
     - compare
   * - Records
     - ``lead_rec_o``, ``trail_rec_o``
     - policy, signature
   * - Interrupts
     - ``irq_sync_i``, ``bus_err_irq_i``, ``lead_irq_i``
     - synchronizer, control, io
   * - Stall cause
     - ``stall_o``, ``slot_free_i``, ``slot_ready_i``, ``close_wait_i``
     - control, checkpoint, io
   * - Control
     - ``cfg_i``, ``skew_i``, ``flush_i``, ``rollback_i``
     - control, sequencer

The records are registered once at capture (``kun_ingress_format``), and the
device-range check on a store's record address takes one stage, ahead of the
policy. The leading core's data requests pass through a two-entry queue rather
than a register slice, so that a rollback can drop a request that was accepted
but not yet routed. A request is written to the queue and to the request delay
line as the core presents it. Its device-range check runs on the queue head,
where it decides the route, and on the first stage of the delay line, whose
result follows the request in a one-bit line to the compare unit. No bound
compare lies between a core port and a register, and no cycle is added. The
delay lines
(``kun_skew_line``) are shift registers of depth 4 tapped at the skew. Every
ready toward the cores is qualified by a flop that is clear in reset and in
the first cycle after it. A halt without drain stops every response toward
that core, and so does the core's halt acknowledge. The rise of the trailing
core's acknowledge clears the delay line. A store is kept at the queue head
while the policy's store hold (``st_hold_i``) is set, so the ready toward both
cores falls as it does for a full store buffer. ``stall_o`` names the cause of
a leading-core stall cycle in the cycle after it. The cause is decoded from
the core ports and registered on ``clk_i``, which runs while the checking clock
is gated, so the decode ends at a register and no core port reaches an output
through it. The causes are a rollback, a full store buffer, the store hold, a
drain point waiting in io, and otherwise the bus. A held store, or a drain
point behind an io unit that waits for its epoch close, is charged to the bank
wake when a checkpoint slot is free (``slot_free_i``) but cannot be opened
(``slot_ready_i`` low), and to the slot cause otherwise. Control charges a
stall during a mode change or start to the mode cause, unless a rollback runs.

While ``rollback_i`` is set, from the cycle after detection to the leading
core's resume, no leading-core request is passed on from the queue, no fetch
goes to set 0, no response reaches either core (responses already in the
trailing delay line included), and the compare feeds carry no request. Both
ready flags toward the leading core are low until it acknowledges the halt,
and from then on a request it still presents is taken and discarded. A
discarded request enters neither the request queue nor the leading request
line, so none of them reaches the compare unit after the resume. The
readies still enter the trailing delay line, so the trailing core stops
taking requests at the same point of its stream. A one-bit line beside it
marks the discarding readies, and a trailing-core request taken by one of
them is not compared. Such a request is taken SKEW cycles after its leading
counterpart, before the trailing core's own resume. A request taken by an
ordinary ready is compared, also in the first cycle after the resume, in
which the core can still hold its halt acknowledge high. The flush with the
squash empties the request queue and the leading request line.

2 Compare
=========

Compare checks the trailing core's requests against the leading core's requests
of skew cycles earlier, field by field, and reports the first differing field.
It counts compared stores per epoch (``store_seq_o``) so that the checkpoint
unit knows when every store of an epoch has been compared, and signals
``drain_ok_o`` when the trailing copy of a pending drain point has compared
equal. The self-test presents fixed equal and unequal pairs to the comparator
between live requests.

.. list-table:: Compare ports
   :header-rows: 1
   :widths: 22 48 30

   * - Group
     - Ports
     - Peer
   * - Requests
     - ``lead_dreq_*`` with ``lead_dreq_device_i``, ``trail_dreq_*``,
       ``lead_freq_*``, ``trail_freq_*``
     - ingress
   * - Store and drain status
     - ``store_seq_o``, ``drain_ok_o``
     - checkpoint, io
   * - Self-test
     - ``selftest_start_i``, ``selftest_busy_o``, ``selftest_fail_o``
     - control
   * - Rollback
     - ``flush_i``, ``count_load_i``, ``target_i``
     - sequencer, checkpoint
   * - Error
     - ``err_o``
     - control, sequencer

The comparison has three stages: input capture (where the self-test patterns
are injected on idle cycles), field differences and verdicts. A self-test
verdict therefore arrives two cycles after its injection. State is the store
sequence count and the self-test counter.

``flush_i`` clears the valid bits of the capture and difference stages and
drops the verdict of its own cycle, so no mismatch, ``drain_ok_o`` or store
count comes from a request pair presented up to two cycles before the flush.
A verdict already registered in the flush cycle is still reported. Self-test
steps are not flushed, because the flush stays high from an escalation until
reset and a dropped step would end the self-test as a pass.
``count_load_i`` sets the store sequence count to ``target_i.store_seq`` and
takes priority over a store compared in the same cycle.

The difference stage registers both the data and the fetch address, each
from the leading side when its request is valid and from the trailing side
otherwise. The verdict stage logs the fetch address for a fetch cause and the
data address for a data cause.

3 Signature
===========

Signature keeps one CRC-64 per core for the open epoch and folds up to two
records per cycle. Each engine closes its epoch when its own core's retirement
count reaches the boundary count, which can fall between the two lanes of a
cycle. The closed CRCs are compared in epoch order. A CRC whose partner from
the other core arrives more than CRC_WATCHDOG cycles after it is a mismatch,
whichever core closed the epoch first. In lockstep a trailing retirement count
greater than the leading count is a mismatch too.

.. list-table:: Signature ports
   :header-rows: 1
   :widths: 22 48 30

   * - Group
     - Ports
     - Peer
   * - Records
     - ``lead_rec_i``, ``trail_rec_i``
     - ingress
   * - Boundaries
     - ``boundary_i``
     - policy
   * - Counts and result
     - ``lead_count_o``, ``trail_count_o``, ``result_o``
     - checkpoint
   * - Rollback
     - ``flush_i``, ``count_load_i``, ``target_i``
     - sequencer, checkpoint
   * - Configuration
     - ``cfg_i`` (CRC_WATCHDOG)
     - control
   * - Error
     - ``err_o``
     - control, sequencer

Each core has one engine (``kun_sig_engine``) of two stages: the close
position, count and whole fold of two records in the first, and the state
loop with the epoch close in the second. At most one epoch closes per engine
per cycle. State is the two CRC registers, the two
retirement counts, a queue of pending boundary counts and one queue of closed
CRCs per core. Each CRC is queued with the cycle in which its partner becomes
late, so every epoch is timed from its own first close. In lockstep the
watchdog fires once for a queue head that is late while the other queue is
empty, and the error carries that head's epoch.

The count-order check registers the wrapped difference of the two retirement
counts, trailing minus leading, with the high half formed for either borrow
of the low half. A positive difference in lockstep reports ERR_CRC with
FLD_SIGNATURE and the leading engine's open epoch, two cycles after the
trailing count passes the leading one. It is reported once, in the first cycle with no pair verdict
and no watchdog error, and again only after the next count load. It catches a
leading record that lost its ``last`` bit before a drain point, where no
boundary is ever placed and so neither engine closes an epoch that the
watchdog could time.

``flush_i`` and ``count_load_i`` each clear the record delay lines, both
engine pipelines, the boundary queue and both queues of closed CRCs, and
give no verdict for a pair at the queue heads in their cycle. A flushed CRC
therefore never fires the watchdog. The count load also sets both retirement
counts to ``target_i.count`` and the open epoch to ``target_i.epoch``, so the
re-executed epochs close and pair from the target on. A flush holds the
count-order check off until the next count load, because it leaves the counts
apart, and a difference formed in a flush or count-load cycle is ignored.

4 Shadow
========

The shadow holds 95 entries (31 integer, 32 FP, 32 listed CSRs) as (72,64)
code words and the PC. It writes the leading core's records through two write
ports, detects the first write of each entry in its epoch and sends the old
code word to the undo bank of its lane. Lane 1's old value bypasses a same-cycle
lane 0 write to the same entry and forwards from writes still in the pipeline.

.. list-table:: Shadow ports
   :header-rows: 1
   :widths: 22 48 30

   * - Group
     - Ports
     - Peer
   * - Records
     - ``rec_i``, ``rec_epoch_i``
     - policy
   * - Undo writes
     - ``undo_wr_o``
     - checkpoint
   * - Restore
     - ``rd_idx_i``, ``rd_code_o``, ``wr_i``
     - checkpoint
   * - Entry state and PC
     - ``init_i``, ``entry_pc_i``, ``pc_load_i``, ``pc_i``, ``pc_o``
     - sequencer, control
   * - Error
     - ``err_o``, ``ecc_corrected_o``
     - control, sequencer

The pipeline has two stages, encode with index decode and then first-write
detection, followed by the registered 95-to-1 old-value read and the undo
write. The scrub takes three cycles per entry (read, check, write back) and
never collides with a record write. State is the entry array, the PC, the
written vector of the current epoch, the poison bits and the scrub pointer.

The entry array is built from three column slices (``kun_shadow_array``),
each of which holds 24 bits of every entry's code word. A slice takes the
registered write lanes of the second stage (valid bit, index, one-hot select
and its part of the code word), ``init_i``, the restore read indices, and the
scrub pointer, check index, check result and write-back word. It registers
its part of the old-value read, the restore read and the scrub read, so every
slice output comes straight from a register and a slice can be laid out alone.
The old-value registers of the slices form the code field of ``undo_wr_o``.
The encoders, the first-write detection, the scrub decoder, the poison bits
and the error report stay in ``kun_shadow``. The table gives the parameters of
a slice.

.. list-table:: Array slice parameters
   :header-rows: 1
   :widths: 22 26 52

   * - Parameter
     - Default
     - Use
   * - ``SHADOW_CSRS``
     - ``NUM_CSR`` (32)
     - Listed CSRs, so the slice holds 63 + ``SHADOW_CSRS`` entries
   * - ``SLICE_BASE``
     - 0
     - Lowest code-word bit held, 0, 24 or 48 in the shadow
   * - ``SLICE_W``
     - 24
     - Code-word bits held

In a rollback the PC is loaded from ``pc_i`` on ``pc_load_i`` (the count
load), and the restore walk writes every entry on ``wr_i``, two per cycle,
while both cores are halted. A restore write takes its lane ahead of a
record, and no record may arrive with it. The PC load and every restore write
drop the written vector, so the reopened target epoch, which keeps its
identifier, saves each entry's first write to the undo bank again. A restore
write clears the entry's poison bit. The read ports return the stored code
word without correction, so the walk's decoder finds a poisoned or otherwise
uncorrectable entry and reports it with cause ERR_SHADOW_ECC (9). The scrub
reports a poisoned entry once, when it finds it.

5 Checkpoint
============

Checkpoint holds eight slots in an in-order buffer with start PC, start counts,
dirty and lane vectors, state and the mode each slot was opened in, and the
undo RAMs with their power states. It verifies epochs in order from the
signature verdicts and store counts, commits them, broadcasts each verified
epoch and reports the rollback target. It keeps the instret and mcycle
mirrors and marks the boundary at which a switch between the lockstep modes
takes effect. On restore it selects each entry's source and walks the
entries two per cycle.

.. list-table:: Checkpoint ports
   :header-rows: 1
   :widths: 22 48 30

   * - Group
     - Ports
     - Peer
   * - Boundaries and undo
     - ``entry_i``, ``boundary_i``, ``undo_wr_i``, ``wake_warn_i``,
       ``slot_ready_o``, ``used_o``
     - sequencer, policy, shadow
   * - Counter mirrors
     - ``rec_i``, ``rec_epoch_i``, ``lead_run_i``
     - policy, top level
   * - Mode switch
     - ``mode_switch_o``
     - sequencer
   * - Verification
     - ``sig_result_i``, ``store_seq_i``, ``taken_seq_i``, ``verified_o``,
       ``all_verified_o``
     - signature, compare, store buffer, io
   * - Rollback
     - ``freeze_i``, ``wake_all_i``, ``target_o``, ``open_epoch_o``,
       ``restore_start_i``, ``restore_done_o``
     - sequencer, control
   * - Restore walk
     - ``shadow_rd_idx_o``, ``shadow_rd_code_i``, ``rest_wr_o``
     - shadow, sequencer
   * - Power
     - ``cfg_i``, ``bank_pwr_o``
     - control
   * - Error
     - ``err_o``, ``ecc_corrected_o``
     - control, sequencer

An epoch never verifies in the cycle after the boundary that closes it,
because the store buffer retags a late boundary's stores in that cycle. Both
units assert this contract. ``freeze_i`` rises two cycles after detection,
so the last epoch can verify in the cycle after detection, and ``target_o``
is taken in the first frozen cycle.

The banks, wake queues and power requests are in ``kun_ckpt_banks``, the
source selection and walk in ``kun_ckpt_restore`` and the counter mirrors in
``kun_ckpt_mirror``. Undo writes are registered ahead of the RAMs, so the
address never waits on the bank-state lookup. In rollback mode the bank of
every free slot is held in retention, so no boundary waits for a bank while a
slot is free. In detection-only mode every bank stays off, and undo writes for
a slot opened in that mode are dropped. While a switch to rollback mode is
requested the bank of every free slot is raised to retention.

``slot_ready_o`` tells the policy whether a boundary decided in this cycle
finds a slot. A boundary on ``boundary_i`` takes the next slot in this cycle,
so the output then describes the slot after it. It is computed for both
cases from registers, and the boundary's valid bit only selects between them.
In rollback mode, or from a boundary at which rollback mode takes effect, the
slot's bank must be out of the off state.

``mode_switch_o`` is combinational with the boundary that opens the first
slot of the new mode, so the sequencer's mode register changes in the next
cycle and the shadow logs the new epoch's first records. ``target_o.logged``
is the AND of the opened-in-rollback bits of every live slot. ``open_epoch_o``
is the epoch of the open slot, and with ``target_o.epoch`` and ``used_o`` it
gives control the epochs a rollback restores.

The mirrors follow the leading core's records on ``rec_i`` (the policy's
output) and count mcycle while ``lead_run_i`` is high. The mcycle mirror is
saved as an offset against a free-running count that starts at lockstep
entry. The offset subtract and the restore add are split at bit 32 over two
cycles, so a slot's copy is written two cycles after its boundary. The
restore values are ready two cycles after ``restore_start_i``, ahead of the
first write of the walk, and replace the decoded words of entries 64
(minstret) and 65 (mcycle), whose check bits are then ignored. The compared store
count is checked against each closed slot's end in two 16-bit halves,
registered ahead of the commit. Source selection takes two cycles and the walk
runs through the (72,64) decoder in a pipeline of up to four stages. A word
with an uncorrectable error is reported on ``err_o`` in the cycle its write
would have gone out, and that write is dropped. State is
the slot array, the bank power state machines, the wake queues, the walk
pointer, the two mirrors with the free-running count and each slot's copy
of them.

6 Store Buffer
==============

The store buffer queues the leading core's stores, tags each with its epoch,
forwards youngest bytes to loads, drains verified stores to the bus in order
with bursts, and squashes unverified entries on rollback. It also tells a
drain point when the older stores it must follow have drained.

.. list-table:: Store buffer ports
   :header-rows: 1
   :widths: 22 48 30

   * - Group
     - Ports
     - Peer
   * - Stores and loads
     - ``st_*``, ``st_device_i``, ``ld_*``, ``ld_rsp_o``
     - ingress
   * - Bus reads
     - ``bus_ld_*``, ``bus_ld_rsp_i``
     - bus
   * - Bus writes
     - ``wr_burst_*``, ``wr_beat_*``, ``wr_done_i``
     - bus
   * - Epochs
     - ``boundary_i``, ``verified_i``, ``target_i``
     - policy, checkpoint
   * - Drain-point waits
     - ``wait_i``, ``wait_clear_o``
     - io
   * - Rollback
     - ``squash_i``, ``flush_i``, ``count_load_i``, ``read_stop_i``
     - sequencer
   * - Status
     - ``used_o``, ``taken_seq_o``, ``empty_o``, ``err_o``, ``ecc_corrected_o``,
       ``verified_wait_o``
     - policy, checkpoint, sequencer, control

The submodules are ``kun_sb_epoch`` (store sequence and epoch of each new
store), ``kun_sb_lookup`` (load slots and forwarding, with the compare and
pick stages in ``kun_sb_forward``), ``kun_sb_drain`` (burst drain) and
``kun_sb_wait`` (drain-point waits). A store that reaches the buffer ahead of
its epoch's boundary is retagged when the boundary arrives. The load lookup
has a probe-encode stage and then four stages (address compare with voted
strobes, youngest candidate per group of eight entries with the lane read,
youngest group, byte decode). The lowest entry whose address code is
uncorrectable, whose epoch the address error carries, is picked in the same
two levels, the lowest entry of each group in the second stage and the lowest
flagged group in the third. The drain builds bursts from the address fields
alone. Its header path reads up to two verified entries a cycle from the
drain pointer, decodes their addresses in a second stage and extends or
closes the open burst with them, in order, in a third. Each store closes at
most one burst, so up to two headers a cycle enter the header queue (16
headers). The read of the header path is the issue point of an entry, and
the store buffer marks up to two entries issued a cycle. A beat path follows
it over the issued entries, reads and decodes the byte lanes and strobes of
one entry a cycle in two stages and queues the beat (16 beats). The header
path waits only for room in the header queue and the beat path for room in
the beat queue, so W backpressure never cuts a burst short. A burst closes when the next store does not join it, when
it reaches the last word of its block, or in the first cycle in which no
verified entry was left to read. A gap left by a full header queue keeps it
open. An entry is freed only by the B response of an outstanding burst,
except a store with an uncorrectable address, which forms a header of its own
marked for drop and is freed without a write once no burst is outstanding. A
normal store with an uncorrectable written byte keeps its place in its burst,
and its beat leaves with every strobe low. A device store's header waits at
the head of the header queue until no older burst owes data and the store's
own beat heads the beat queue. The beat of a device store with an
uncorrectable written byte is marked for drop, and the store then leaves like
one with an uncorrectable address. ``verified_wait_o`` is registered and is
set in the cycle after one in which a verified store had not yet been handed
to the bus: the entry at the drain pointer was verified, or a store was in the
header path's read, decode or burst-build stage or in the header queue.
State is the 64-entry array
(address code word, byte lanes with (13,8) codes and triplicated strobes,
epoch tag, verified bit, device bit), head, drain and tail pointers, and the
load slots.

Every load is read. Its read goes to the bus register in the cycle after the
load is taken, or waits in the issue queue behind older reads, and the slot
number is the read's identifier. A slot waits for its lookup and its read in
either order and answers when both are in, so a load covered entirely by
forwarding still waits for its R data. The compare covers every entry valid
in the cycle the load was taken. While a load taken in the last two cycles is
in its compare, allocation counts free entries from the head of that load's
cycle, so an entry freed by a B response is not rewritten before the lookup
reads it. Otherwise a freed entry is reused in the next cycle.

6.1 Rollback
------------

The verified entries are always a run from the head, because verification is
in epoch order, and ``squash_i`` keeps exactly that run. Every entry without
its verified bit is dropped, including a store taken in the squash cycle, and
in the next cycle the tail is set to the end of the kept run. A squash comes
in a frozen cycle, so no verification meets it. The rules below complete the
buffer's part of a rollback.

* Kept entries drain as before. Bursts already sent, their write responses and
  the beats queued behind them are verified entries and are not touched, so
  each verified store is written exactly once and in order.
* A late-boundary retag never changes a verified entry.
* From the cycle after the squash until ``count_load_i``, ``st_ready_o`` is
  low. The count load sets the store sequence count to
  ``target_i.store_seq`` and the epoch of new stores to ``target_i.epoch``,
  and clears the queued boundary starts, so the re-executed stores take the
  same numbers and tag as before. No store may be taken in the count-load
  cycle. An escalation squashes without a count load, and no store is taken
  after it.
* ``flush_i`` discards every load in the lookup and its bus read, whose
  response is dropped when it arrives. The slot stays taken until then, so
  its identifier is not reused while the read is in flight.
* ``read_stop_i`` (from the sequencer, from the detection cycle to the
  resume) discards the loads in the lookup as the flush does, except that a
  finished load still answers, and withdraws a read offered to the bus and
  not yet taken. No load is offered to the bus while it is set.

7 Policy
========

Policy places boundaries on the leading core's stream from the instruction,
store, device, interrupt, post-rollback, close and mode triggers, and sets the
distance D from the rollback history and the buffer utilization. It tags each
record with its epoch for the shadow and raises the wake warning ahead of a
boundary.

.. list-table:: Policy ports
   :header-rows: 1
   :widths: 22 48 30

   * - Group
     - Ports
     - Peer
   * - Records
     - ``rec_i``, ``rec_o``, ``rec_epoch_o``
     - ingress, shadow, io
   * - Boundaries
     - ``boundary_o``, ``slot_ready_i``, ``wake_warn_o``
     - signature, checkpoint, store buffer
   * - Utilization
     - ``cb_used_i``, ``sb_used_i``
     - checkpoint, store buffer
   * - Drain points and exit
     - ``close_req_i``, ``close_ack_o``, ``close_after_i``
     - io, sequencer
   * - Store hold
     - ``store_take_i``, ``store_hold_o``
     - store buffer handshake, ingress
   * - Sequencer
     - ``stop_i``, ``resumed_i``, ``count_load_i``, ``target_i``
     - sequencer, checkpoint
   * - Configuration
     - ``cfg_i``
     - control

The close request is the OR of the io unit's and the sequencer's, the latter
for lockstep exit. ``slot_ready_i`` already counts the boundary on
``boundary_o``, so the policy places a boundary whenever it is high, also in
the cycle after another boundary. The decision takes ``POLICY_LAT`` (2) cycles from a record
at the input. Stage 1 (``kun_policy_count``) forms the absolute counts and
lane flags, and ``kun_policy_distance`` registers the configuration and sets
D. The rules of the policy as built are given in the interface specification,
section 5.9. State is the instruction and store counts of the open epoch, the
oldest store's age, the close hold count, the count of checkpoints since the
last rollback and the current epoch. The store hold keeps its own count of
the stores the store buffer has taken, with the open epoch's first store
number and threshold, and registers the hold from them one cycle ahead.

8 IO
====

The io unit handles drain points (device loads, atomics, fences and any
request to a device range). It requests the epoch close, waits for older
epochs and older stores, waits for the compare verdict, issues the access or
answers it from the replay buffer, and closes the epoch after the access. It
also delivers interrupts to the leading core and holds them while a replayed
access is pending after a rollback.

.. list-table:: IO ports
   :header-rows: 1
   :widths: 22 48 30

   * - Group
     - Ports
     - Peer
   * - Requests
     - ``req_*``, ``req_device_i``, ``rsp_o``, ``rsp_ready_i``
     - ingress
   * - Epochs
     - ``rec_i``, ``close_req_o``, ``close_ack_i``, ``close_after_o``,
       ``all_verified_i``, ``verified_i``
     - policy, checkpoint
   * - Stores and compare
     - ``sb_wait_o``, ``sb_wait_clear_i``, ``drain_ok_i``
     - store buffer, compare
   * - Bus
     - ``chk_*``, ``chk_rsp_i``
     - bus
   * - Rollback
     - ``quiesce_i``, ``read_stop_i``, ``squash_i``, ``resumed_i``,
       ``idle_o``, ``replay_pending_o``
     - sequencer
   * - Interrupts
     - ``irq_sync_i``, ``bus_err_irq_i``, ``lead_irq_o``
     - synchronizer, control, ingress
   * - Events and error
     - ``replay_hit_o``, ``err_o``
     - control, sequencer

The request port opens one cycle after reset, like every core-facing port, and
takes a request only on its handshake. State is the drain-point state machine
(one access at a time, as the ordering rules allow no more), the replay entry
with its epoch, the pending and interrupt hold flags, the halted flag and the
number of the epoch that verifies next.

8.1 Replay Entry
----------------

Every access that completes on the bus leaves its request and result in the
replay entry, unless it is an AMO or SC whose write did not go through
(``chk_rsp_i.wrote`` clear). Such an access left memory unchanged and is issued
again when it is re-executed. Device loads and LR are always kept. The entry
is tagged with the epoch that verifies next, which is the access's own epoch
because every older epoch has verified before the access is issued. The unit
follows that number on ``verified_i`` and restarts it at 0 in split mode. The
entry is freed by the ``verified_i`` broadcast of its epoch, and a new entry
is never written while one is held.

A squash with an entry held sets ``replay_pending_o``. The next drain point
then waits for the epoch close, older epochs, older stores and the compare
verdict as usual, and is compared with the entry on every request field except
the data identifier, which a core gives out afresh after a rollback. A match
is answered from the entry with the new identifier and no bus access, pulses
``replay_hit_o`` once (CNT_REPLAY) and clears ``replay_pending_o``. A
difference is reported on ``err_o`` with cause ERR_REPLAY, the entry's epoch
and the request address. The drain point gets no response, no request is
taken until the next resume, and the entry stays pending. A second rollback
before the entry's epoch verifies makes the entry pending again.

8.2 Rollback
------------

From the first cycle of ``quiesce_i`` (or of ``squash_i`` without a quiesce,
as on an escalation) until ``resumed_i``, the unit takes no request, gives no
response, issues no access and gives no ``close_after_o``. ``read_stop_i``
withholds ``chk_valid_o`` from the detection cycle, one cycle before the
quiesce or the escalation, so no access is handed to the bus after
detection. The drain point in
progress is handled by its state, as given in the table. A dropped point is
presented again by the re-executed instruction, and its compare verdict is
cleared with it.

.. list-table:: Drain point at the quiesce
   :header-rows: 1
   :widths: 36 64

   * - State
     - Outcome
   * - Close requested, settling, waiting for older epochs, stores or the
       compare verdict
     - Dropped
   * - Access presented and not yet taken by the bus
     - Withdrawn in the first quiesce cycle and dropped. Nothing was sent.
   * - Access on the bus
     - Runs to its end. ``idle_o`` is low until the result arrives, which is
       kept by the rule of section 8.1 and given to no core.
   * - Access taken by the bus whose read, or for an SC whose write
       address, had not entered its AR or AW slice by the detection cycle
     - Dropped by the bus, which pulses ``chk_drop_i`` in place of a result
       in the first stopped cycle. The unit goes idle, keeps no entry and
       issues the access again when it is re-executed.
   * - Answered, response not yet taken
     - The response is withdrawn. A result from the bus stays in the entry.

``idle_o`` is low while an access is presented to the bus or on it. The
squash of a rollback comes after the quiesce, when no access is in flight.

8.3 Interrupt Hold
------------------

``lead_irq_o`` is the interrupt inputs registered once. A squash with a
replay entry held forces it to 0 from the second cycle after the squash, so
the hold is in force when the leading core resumes. The trailing core takes
the same zeros SKEW cycles later through the skew line. The hold ends when the
leading core's record with ``last`` set for the replayed access's program
counter arrives on ``rec_i`` after the answer from the entry, or when the
entry is freed, and the inputs show again two cycles later.

9 Rollback Sequencer
====================

The sequencer runs start-up, lockstep entry and exit, rollback, retry counting
and escalation, and drives both restore ports. It owns the current mode and
skew and enforces ACK_TIMEOUT.

.. list-table:: Rollback sequencer ports
   :header-rows: 1
   :widths: 22 48 30

   * - Group
     - Ports
     - Peer
   * - Configuration and mode
     - ``cfg_i``, ``start_i``, ``mode_o``, ``skew_o``, ``mode_busy_o``,
       ``mode_switch_i``, ``replay_pending_i``
     - control, every unit, checkpoint, io
   * - Cores
     - ``core_restore_o``, ``core_halt_ack_i``, ``core_inv_ack_i``,
       ``core_held_i``, ``lead_retire_i``
     - top-level restore, data and retirement ports
   * - Quiesce status
     - ``bus_rd_idle_i``, ``bus_wr_idle_i``, ``sb_empty_i``,
       ``all_verified_i``, ``io_idle_i``
     - bus, store buffer, checkpoint, io
   * - Retry
     - ``verified_i``
     - checkpoint
   * - Restore and entry
     - ``target_i``, ``shadow_pc_i``, ``rest_wr_i``, ``restore_start_o``,
       ``restore_done_i``, ``shadow_init_o``, ``count_load_o``,
       ``epoch_entry_o``
     - checkpoint, shadow
   * - Epoch close at exit
     - ``close_req_o``, ``close_ack_i``
     - policy
   * - Controls
     - ``freeze_o``, ``squash_o``, ``flush_o``, ``quiesce_o``,
       ``policy_stop_o``, ``resumed_o``, ``wake_all_o``, ``rollback_o``,
       ``rollback_start_o``, ``read_stop_o``
     - checking units, ingress, store buffer, bus, io, control
   * - Errors
     - ``err_i``, ``escalate_o``, ``err_o``
     - every unit, control

The sequencer runs start-up, lockstep entry, lockstep exit (draining halt
first, then the close of the last epoch), rollback and escalation. The error
classes are decoded from the registered error reports in the detection cycle,
and the halt is registered from that decode alone. The retry check only
chooses the next state, so the halt rises in the cycle after detection
whatever it decides. The target check is made in the quiesce, two cycles
after detection when the target is taken, and a target opened in mode 1
escalates there. ``rollback_start_o`` pulses with the halt, or in the cycle
after that check when the oldest epoch at detection was opened in mode 1.
``read_stop_o`` is the only output with a combinational path from an input.
It follows the error decode in the
detection cycle of a mode 2 mismatch and stays set through the rollback
states, so the store buffer's lookup and set 0 drop every read not yet
presented on AR and io issues no access. Every error that escalates from
lockstep operation or from the exit, a mismatch at the retry limit
included, raises it for the detection cycle alone, and io is stopped by the
escalation from the next cycle.

A rollback takes three states. The quiesce state holds ``quiesce_o``,
``wake_all_o`` and ``rollback_o`` and waits for both halt acknowledges, set 0
reads, ``io_idle_i``, at least 10 cycles and 7 cycles without a leading-core
retirement. The next state gives ``squash_o``, ``flush_o`` and
``restore_start_o`` together, and ``count_load_o`` one cycle later. The
restore state forwards each walk write (``rest_wr_i``) to both cores through
``shadow_rwr`` in the cycle it arrives, gives ``inv_req`` in the second write
cycle and ``pc_load`` with the target's start PC in the cycle after
``restore_done_i``, and releases the leading core once both invalidate
acknowledges are in. ``resumed_o`` pulses in the release cycle. ``freeze_o``
follows the escalation timing, one cycle after the registered decision, and
falls in the release cycle. The retry counter counts rollbacks and is cleared
by the second ``verified_i`` after a resume. A switch between modes 1 and 2
waits in lockstep operation for ``mode_switch_i``, and the exit waits while
``replay_pending_i`` is set.

Escalation overrides every state and clears ``halt_drain``. It ends a start
or mode change in progress, so in the escalation cycle the mode in force is
kept and no ``pc_load``, ``inv_req``, ``shadow_init_o``, ``epoch_entry_o`` or
``count_load_o`` is issued. From the next
cycle it holds ``freeze_o``, with one ``squash_o`` pulse in that cycle, so a
compare result registered with the escalating error still commits. A mismatch
found with the retry count spent is reported again on ``err_o`` with cause 12
three cycles after detection, once the target is taken, and that report
carries the target's epoch. The trailing core's ``halt_req`` and
``halt_drain`` come from a delay line of depth 4 tapped at the skew in both
lockstep modes, and equal the leading core's in split mode. An entry from
split mode changes the mode only once the delay line holds the new halt on
every tap up to the skew, because the trailing core's ``halt_req`` moves to
the line with the mode. Cores that acknowledge in one cycle reach the end of
the entry's drain wait three cycles after the halt rose, which is one cycle
short of a full line at SKEW 4.

Each core has its own acknowledge timer, which starts at that core's own
``halt_req`` of the current halt and is cleared by every change of state. In
lockstep the trailing core's ``halt_req`` is taken as its own only once the
leading core's halt has been high for SKEW + 1 cycles. A halt that rises
within SKEW cycles of a release still finds the trailing core's previous halt
high, and that level neither starts the timer nor carries an acknowledge.
An acknowledge counts from the second cycle of the core's own ``halt_req``.

The state machine, its one-cycle strobes and the invalidate and restore-done
flags are in ``kun_rollback_seq``. The rest of the state is in the submodules
given in the table.

.. list-table:: Rollback sequencer submodules
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Content
   * - ``kun_rollback_seq_retry``
     - Error classes of ``err_i``, the retry counter and its progress count
   * - ``kun_rollback_seq_settle``
     - Quiesce floor of 10 cycles and the count of cycles since the leading
       core's last retirement
   * - ``kun_rollback_seq_port``
     - Restore-port driver: halt and drain delay lines, entry and restore
       register writes, ``pc_load`` select, acknowledge qualification and
       one acknowledge timer per core
   * - ``kun_rollback_seq_timer``
     - Acknowledge timer of one core, expired once its count reaches or
       passes ACK_TIMEOUT

10 Bus
======

The bus unit holds both AXI sets. Its fetch masters issue line reads and return
beats by identifier, answering a lockstep fetch to a device range with error
beats and no read. Its data masters issue split-mode requests with the
split-mode ordering, lockstep loads from the store buffer, store bursts from
the store buffer, and checked accesses through the atomic engine. Error
responses become response error flags, or for writes the error report.
Submodules are ``kun_bus_fetch``, ``kun_bus_data`` with its read half
``kun_bus_read`` (loads and core responses) and write half ``kun_bus_write``
(write table, beats and write errors), ``kun_bus_split``, ``kun_bus_atomic``,
``kun_bus_wtable`` (outstanding writes for the split-mode ordering),
``kun_bus_dev_match`` and ``kun_bus_lane_extract``. The channel records and
the atomic engine's states are declared in ``kun_bus_pkg``.

.. list-table:: Bus ports
   :header-rows: 1
   :widths: 22 48 30

   * - Group
     - Ports
     - Peer
   * - Fetch
     - ``fetch_*``, ``fetch_rsp_o``
     - ingress
   * - Split data
     - ``dreq_*``, ``drsp_o``
     - ingress
   * - Lockstep loads and stores
     - ``ld_*``, ``ld_rsp_o``, ``wr_burst_*``, ``wr_beat_*``, ``wr_done_o``
     - store buffer
   * - Checked accesses
     - ``chk_*``, ``chk_rsp_o``
     - io
   * - Status and error
     - ``rd_idle_o``, ``wr_idle_o``, ``err_o``
     - sequencer, control
   * - Drain hold
     - ``wr_soc_hold_o``, ``wr_limit_o``
     - control
   * - Read stop
     - ``read_stop_i``
     - sequencer
   * - AXI
     - ``m0f_axi_*``, ``m0d_axi_*``, ``m1f_axi_*``, ``m1d_axi_*``
     - top-level AXI ports

The mode is registered inside the unit. In lockstep a fetch request is
registered, and the line is issued or refused from that register after its
device-range check, so its AR leaves two cycles after the request is taken at
the earliest, against one cycle in split mode.

While ``read_stop_i`` is set, set 0 presents no new read of a fetch or a
lockstep load. The fetch master drops the line taken in that cycle, the
line in its request register and the one in the skid entry of its AR slice.
The read half takes no load from the store buffer, and drops a load waiting
in the skid entry of its AR slice, answering it on ``ld_rsp_o`` with an
error and zero data, which reaches no core, in the first cycle without a
load beat. An AR already presented stays valid until it is accepted. The
atomic engine drops a device load, AMO or LR whose first read has not
entered the AR slice, and an SC whose write address has not entered the AW
slice, and pulses ``chk_drop_o`` in the next cycle in place of a response.
The read and write halves withhold that read or address while the stop is
set. Such a read enters the slice only while the slice is empty, so it is on
AR in the next cycle and never waits in the skid entry. A read that entered
the slice before the stop runs to its end with its write and any repeated
read. An SC whose address entered the slice runs to its response, which io
keeps for replay when the write went through. The read stop also clears the
reservation of set 0. The outstanding counts and idle flags count a
dropped load until its answer and leave out every other dropped read.

The R slice's output never waits, so RREADY stays high from the first cycle
after reset. A load beat takes the response port first. The atomic engine
holds its split-mode response and a split-mode fence waits while a load
beat is answered. The
atomic engine splits its add and compare into 32-bit
halves over two cycles. State is the outstanding tables
per direction (16 each), the atomic engine and the local reservation.

The drain hold flags describe set 0's data master and are registered, so each
is set in the cycle after the one it describes. ``wr_soc_hold_o`` follows a
cycle with AWVALID high and AWREADY low, or WVALID high and WREADY low.
``wr_limit_o`` follows a cycle that began with AXI_OUTSTANDING writes
outstanding at the port, counted from each AW handshake to its B handshake.
A write whose B has been taken at the port no longer counts, although the
write table and the store buffer free its place up to three cycles later.

11 Control
==========

Control holds the APB4 registers, the first-error log and the counters
(``kun_control_regs``, ``kun_control_errlog`` and ``kun_control_counters``),
drives the checking clock enable, the START and self-test pulses and the
bus-error interrupt, and holds the fault pair as two complementary flops. The
run state, the STATUS fields passed to the register file and the counter order
are declared in ``kun_control_pkg``.

.. list-table:: Control ports
   :header-rows: 1
   :widths: 22 48 30

   * - Group
     - Ports
     - Peer
   * - APB
     - ``psel_i`` to ``pslverr_o``
     - top-level APB port
   * - Configuration
     - ``cfg_o``, ``start_o``, ``mode_i``, ``skew_i``, ``mode_busy_i``
     - sequencer, every unit
   * - Errors and events
     - ``err_i``, ``escalate_i``, ``events_i``, ``bank_pwr_i``
     - every unit
   * - Drain hold
     - ``drain_held_i``
     - bus, store buffer (through the top level)
   * - Rollback log
     - ``rollback_i``, ``target_i``, ``open_epoch_i``, ``epochs_i``
     - sequencer, checkpoint
   * - Self-test
     - ``selftest_start_o``, ``selftest_busy_i``, ``selftest_fail_i``
     - compare
   * - Outputs
     - ``bus_err_irq_o``, ``check_clk_en_o``, ``fault_o``
     - ingress, io, clock gate, top level

The APB address, data and strobes are registered in the setup cycle and decoded
from those copies, and the read multiplexer is registered, which gives the APB
wait state. STATUS.RUNNING is set after the first busy period that follows the
START pulse, unless the sequencer has escalated, since it then drops its busy
flag without releasing the cores. Escalation is counted on its rising edge.
State is the register file, the run state, the error log, the rollback log,
the counters and the fault flops.

11.1 Counter Timing
-------------------

Every strobe is registered once ahead of its 32-bit incrementer. The stall
cause arrives registered from ingress, in the same cycle as the drain hold
that splits STALL_SB_FULL from STALL_BUS, which is made from flags registered
in the bus and the store buffer. Control registers ``mode_busy_i`` to match,
charges a stall during a mode change to the mode cause, applies the drain-hold
split and registers the result once more. The top level forms ``drain_held_i`` as
``wr_soc_hold_o`` OR (``wr_limit_o`` AND ``verified_wait_o``), so it
describes the same cycle as the registered cause, and a cycle of
STALL_SB_FULL with the hold set is counted as STALL_BUS. Every stall cycle is
still counted exactly once. The delays from the cycle of an event to the
counter value are given in the table, for an event in cycle *t* and for the
decode cycle *c* (the first ACCESS cycle) of a CTRL.CNT_CLR write.

.. list-table:: Counter delays
   :header-rows: 1
   :widths: 34 33 33

   * - Counters
     - In the count from cycle
     - First cycle counted after CNT_CLR
   * - CNT_CYCLES, CNT_GATED, events and banks
     - *t* + 2
     - *c* + 1
   * - CNT_STALL0 to CNT_STALL6
     - *t* + 4
     - *c* - 1

An APB read whose decode cycle is *r* returns the value of cycle *r*, so it
holds the stall cycles up to *r* - 4 and the other counts up to *r* - 2.

11.2 Rollback Log
-----------------

The sequencer's rollback flag on ``rollback_i`` rises in the cycle after
detection, and control registers the rise, so the cycle after it is the cycle
in which the target is taken. In that cycle ROLLBACK_LOG is written from
``target_i.epoch``, ``open_epoch_i`` and ``epochs_i`` (the checkpoint's
``used_o``, the live slots from the target to the open slot), unless
``target_i.logged`` is low, ``escalate_i`` is set or the flag has already
fallen. A target opened in mode 1 escalates in that cycle, and an escalation
in the cycle after detection has already ended the rollback, so neither is
logged. An escalation decided in the cycle the target is taken for another
reason (a fatal error report or an acknowledge time-out) ends a rollback that
has taken its target, and the log is written. No boundary is placed from the
cycle after the halt, and no epoch verifies in the cycle the target is taken,
so the three values describe the same restore. A clear by ERR_CLR is applied
ahead of a write in the same cycle, as in the first-error log.
