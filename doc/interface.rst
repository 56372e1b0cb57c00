..
   ============================================================================
   interface.rst
   Port, timing and register specification
   ============================================================================

=================================
Kununurra-DCLS Interface
=================================

1 Overview
==========

Kununurra-DCLS connects two RV64GC cores to an SoC. Each core attaches through
its own retirement, data, fetch and restore ports and receives its own
interrupt lines. Toward the SoC the block has two sets of AXI4 masters (a fetch
master and a data master per set), an APB4 register slave, three interrupt
lines per core, a two-rail fault pair and the power states of its undo banks.

The block runs in one of three modes, selected through the MODE register.

.. list-table:: Modes
   :header-rows: 1
   :widths: 12 28 60

   * - MODE
     - Name
     - Behaviour at the ports
   * - 0
     - Split
     - Core 0 uses AXI set 0 and core 1 uses AXI set 1. The cores run
       independently and the checking logic is clock-gated.
   * - 1
     - Lockstep, detection only
     - Core 0 leads and core 1 trails by SKEW cycles. Only the leading core's
       requests reach AXI set 0. Any mismatch raises the fault pair.
   * - 2
     - Lockstep with rollback
     - As mode 1, but a mismatch restores both cores to the last verified
       checkpoint. The fault pair rises only after repeated failure or an
       uncorrectable error.

In both lockstep modes the trailing core receives every input of the leading
core exactly SKEW cycles later, so two healthy cores present identical requests
SKEW cycles apart. The trailing core's requests are compared with the delayed
copies of the leading core's requests and never reach AXI. Stores are held in a
64-entry store buffer until their epoch has verified, so only checked stores
reach the SoC. AXI set 1 is idle outside split mode.

1.1 Parameters
--------------

The top level ``kun_dcls_top`` has three size parameters, listed in the table
below. Their defaults are the sizes that this document specifies, and every
figure elsewhere in it is given for the defaults. Smaller values build a
reduced design for layout and test. A value outside the legal range fails an
assertion at the start of simulation.

.. list-table:: Top-level parameters
   :header-rows: 1
   :widths: 20 10 18 52

   * - Parameter
     - Default
     - Legal values
     - Effect
   * - ``SB_ENTRIES``
     - 64
     - 32 or 64
     - Store-buffer entries. The STORE_THRESH limit is ``SB_ENTRIES`` - 16
       and its reset value 16. The store-buffer
       mark of UTIL_MARKS ranges from 1 to ``SB_ENTRIES`` and resets to
       three quarters of it.
   * - ``SHADOW_CSRS``
     - 32
     - 3 to 32
     - CSRs in the shadow state, which are entries 0 to ``SHADOW_CSRS`` - 1
       of the list in section 3.3. A CSR outside them is neither saved nor
       restored.
   * - ``AXI_OUTSTANDING``
     - 16
     - 2 to 16
     - Write transactions outstanding per data master and line reads
       outstanding per fetch master

The store buffer depth must be a power of two. Its lower bound comes from the
store gate (section 5.4). An epoch whose threshold boundary waits holds St
stores in the buffer and up to 16 more in the request queue and the core, and
it must fit the buffer whole, so St is at most ``SB_ENTRIES`` - 16 and a depth
of 16 leaves no legal St. Reads of a data master are bounded by the core's
eight load IDs and one atomic access, not by ``AXI_OUTSTANDING``. Register
field widths and the widths of the port structs do not change with the
parameters.

2 Clock and Reset
=================

The block has one clock, one reset and a test-mode input, listed in the table
below.

.. list-table:: Clock and reset
   :header-rows: 1
   :widths: 15 10 10 65

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 575 MHz target. Every port is sampled and driven on its rising
       edge.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low. Assertion takes effect at once.
       Release is synchronized inside the block and takes effect after two
       rising edges of ``clk_i``.
   * - ``test_mode_i``
     - in
     - 1
     - Scan test mode. While it is high every clock gate of the block is
       held open, so scan shift and capture reach every flop. It must be low
       in functional operation and is static there.

There is one clock domain, so a reset of one domain is the reset of the whole
block. From the assertion of ``rst_ni`` until the second rising edge of
``clk_i`` after its release, every output is held at the value in the table
below and no port accepts a transfer.

.. list-table:: Outputs during reset
   :header-rows: 1
   :widths: 40 60

   * - Output
     - Value
   * - ``core<N>_dreq_ready_o``, ``core<N>_freq_ready_o``
     - 0
   * - ``core<N>_drsp_o.valid``, ``core<N>_frsp_o.valid``
     - 0
   * - ``core<N>_restore_o.halt_req``
     - 1, to both cores
   * - Other fields of ``core<N>_restore_o``
     - 0
   * - ``core<N>_irq_o``
     - 0
   * - AXI ``AWVALID``, ``WVALID``, ``ARVALID``, ``RREADY``, ``BREADY``
     - 0 on all four masters
   * - ``s_apb_pready_o``, ``s_apb_pslverr_o``, ``s_apb_prdata_o``
     - 0
   * - ``fault_o``
     - 01
   * - ``undo_pwr_o``
     - 0 in every slot (off)

Data fields of outputs whose valid is low are zero during reset and undefined
otherwise. Every register returns to its reset value, the first-error log and
counters are cleared, and an escalation is cleared.

The four AXI masters have no reset of their own. AXI resets the master and
the slave of an interface together, so the interconnect and the slaves on
the four masters must be reset with the block. No AXI transaction is then
outstanding when the reset ends.

A transfer can start in the first cycle after reset ends. The APB slave accepts
a setup phase in that cycle. Every ready output toward the cores and every AXI
ready output is still low in that first cycle and can rise from the second, so
a request presented in the first cycle after reset is held by its valid and
accepted no earlier than the second cycle. Both cores are still halted then
(section 4.2), so the core request ports carry no requests until CTRL.START
has released the cores. Once the cores run in split mode, ``core<N>_dreq_ready_o`` and
``core<N>_freq_ready_o`` depend only on the capacity of the core's own AXI set,
and a request can be accepted in the first cycle after ``halt_req`` falls.

2.1 Undo Bank Power
-------------------

Each checkpoint slot has an undo bank, and the supply level of every bank is
given on one output, listed in the table below, for the SoC's power switches
and the retention control of the RAMs.

.. list-table:: Undo bank power
   :header-rows: 1
   :widths: 15 10 10 65

   * - Signal
     - Dir
     - Width
     - Description
   * - ``undo_pwr_o``
     - out
     - 16
     - ``kun_pwr_e`` of the bank of slot *s* at [2\ *s*\ +1:2\ *s*\ ]: the
       supply the bank needs, 0 off, 1 retention, 2 active. Driven by a
       register of each bank without logic.

An active bank is powered and can be read and written. A bank in retention
must keep its contents and is not accessed. An off bank may have its power
removed and loses its contents. The block raises a bank's supply one level at
a time, at the start of the bank's wake (section 5.9), and lowers it in the
cycle the bank leaves the higher level. A supply raised from off is shown 7
cycles before the bank relies on retention, and a supply raised to active 4
cycles before the bank's first access, so the power switch and the RAM's
retention control have those cycles to settle. The block accesses a bank only
while it is active. BANK_STATE (section 7.7) gives the state the bank has
reached, which lags the supply by those cycles.

3 Core Ports
============

Both cores have the same ports, with prefix ``core0_`` or ``core1_``. All
struct types are packed and defined in the package ``kun_pkg``. In every
layout below the first field of a struct is in the most significant bits, and
in a packed array element [1] is in the upper half.

3.1 Signals
-----------

The table lists the signals of one core, ``core<N>_``.

.. list-table:: Core port signals
   :header-rows: 1
   :widths: 26 6 22 46

   * - Signal
     - Dir
     - Type (bits)
     - Description
   * - ``retire_i``
     - in
     - ``kun_retire_lanes_t`` (496)
     - Two retirement records per cycle. No backpressure.
   * - ``dreq_valid_i``
     - in
     - 1
     - Data request valid
   * - ``dreq_ready_o``
     - out
     - 1
     - Data request ready. A request transfers in a cycle with valid and
       ready both high.
   * - ``dreq_i``
     - in
     - ``kun_dreq_t`` (190)
     - Data request
   * - ``drsp_o``
     - out
     - ``kun_drsp_t`` (69)
     - Data response, valid for one cycle, no ready
   * - ``freq_valid_i``
     - in
     - 1
     - Fetch request valid
   * - ``freq_ready_o``
     - out
     - 1
     - Fetch request ready
   * - ``freq_i``
     - in
     - ``kun_freq_t`` (42)
     - Fetch request
   * - ``frsp_o``
     - out
     - ``kun_frsp_t`` (69)
     - Fetch response beat, no ready
   * - ``restore_o``
     - out
     - ``kun_restore_t`` (226)
     - Halt, register writes, PC load and invalidate
   * - ``halt_ack_i``
     - in
     - 1
     - Level, high while the core is halted
   * - ``inv_ack_i``
     - in
     - 1
     - One-cycle pulse when an invalidate has completed
   * - ``irq_o``
     - out
     - 4
     - Interrupt lines to the core (section 3.7)

3.2 Retirement Records
----------------------

``retire_i`` is a packed array of two ``kun_retire_t`` records. Lane 1 is bits
[495:248] and lane 0 is bits [247:0]. The layout of one record is given in the
table.

.. list-table:: ``kun_retire_t`` (248 bits)
   :header-rows: 1
   :widths: 16 14 70

   * - Field
     - Bits
     - Content
   * - ``valid``
     - [247]
     - The record is present
   * - ``last``
     - [246]
     - Final record of the instruction
   * - ``store``
     - [245]
     - The instruction is a store (integer or FP). Set only on the record of
       a store that made its access, never on a record with ``trap`` set,
       and not for AMO, LR or SC. The policy counts stores on these records,
       and an epoch waits for every counted store before it verifies.
   * - ``pc``
     - [244:181]
     - PC of the instruction
   * - ``next_pc``
     - [180:117]
     - PC of the next instruction in program order, or the trap target
   * - ``insn``
     - [116:85]
     - Instruction word, compressed instructions zero-extended
   * - ``dest``
     - [84:83]
     - ``kun_dest_e``: 0 none, 1 integer, 2 FP, 3 CSR
   * - ``dest_idx``
     - [82:71]
     - Integer register 1 to 31, FP register 0 to 31, or CSR address
   * - ``wdata``
     - [70:7]
     - Value written. For a store, the physical address of the access,
       zero-extended. Zero when ``dest`` is none and ``store`` is clear.
   * - ``trap``
     - [6]
     - The instruction traps, or an interrupt is taken before it
   * - ``cause.intr``
     - [5]
     - The trap is an interrupt
   * - ``cause.code``
     - [4:0]
     - Exception or interrupt code. Zero when ``trap`` is clear.

The core must follow the rules below.

* A record is given in the cycle its instruction retires. There is no
  backpressure, and the block accepts two records in every cycle.
* An instruction that writes more than one destination produces one record per
  destination, all with the same ``pc``, ``insn``, ``next_pc``, ``trap`` and
  ``cause``. Examples are a CSR read-write (integer and CSR records), an FP
  operation that sets flags (FP and fcsr records), a trap (mepc, mcause, mtval,
  mstatus and privilege records) and a privilege change.
* The records of one instruction are contiguous, in program order, and lane 0
  comes before lane 1 in a cycle. Only the final record has ``last`` set. An
  instruction that writes nothing produces one record with ``dest`` none.
* Writes to x0 are reported with ``dest`` none.
* A store writes no register. Its record has ``store`` set, ``dest`` none and
  the physical address of the access in ``wdata``.
* The privilege level is reported as a write to the pseudo-CSR 0xFFF
  (``CSR_PRIV``) with the level in ``wdata`` (3 machine, 1 supervisor,
  0 user), whenever the level changes.
* Writes to fflags (0x001) and frm (0x002), and FP operations that set flags,
  are reported as a write to fcsr (0x003) carrying the whole fcsr value.
* A CSR write is reported with its full new value as the CSR reads after the
  write.
* Lane 1 is valid only when lane 0 is valid in the same cycle.

The retirement count of a core is the number of records with ``last`` set. It
is absolute: lockstep entry sets it to zero, and a rollback sets it to the
start count of the target checkpoint, so counts before and after a rollback are
in one frame.

3.3 Build-Time CSR List
-----------------------

The shadow state holds the 31 integer registers, the 32 FP registers and the
32 CSRs of the build-time list below, with the reset values used at lockstep
entry. Index is the position in ``CSR_LIST`` and ``CSR_RESET``.

.. list-table:: CSR list and entry values
   :header-rows: 1
   :widths: 8 12 22 58

   * - Index
     - Address
     - Name
     - Entry value
   * - 31
     - 0x003
     - fcsr
     - 0
   * - 30
     - 0x105
     - stvec
     - 0
   * - 29
     - 0x106
     - scounteren
     - 0
   * - 28
     - 0x10A
     - senvcfg
     - 0
   * - 27
     - 0x140
     - sscratch
     - 0
   * - 26
     - 0x141
     - sepc
     - 0
   * - 25
     - 0x142
     - scause
     - 0
   * - 24
     - 0x143
     - stval
     - 0
   * - 23
     - 0x180
     - satp
     - 0
   * - 22
     - 0x300
     - mstatus
     - 0x0000_000A_0000_0000 (UXL and SXL of RV64)
   * - 21
     - 0x301
     - misa
     - 0x8000_0000_0014_112D (RV64IMAFDCSU)
   * - 20
     - 0x302
     - medeleg
     - 0
   * - 19
     - 0x303
     - mideleg
     - 0
   * - 18
     - 0x304
     - mie
     - 0
   * - 17
     - 0x305
     - mtvec
     - 0
   * - 16
     - 0x306
     - mcounteren
     - 0
   * - 15
     - 0x30A
     - menvcfg
     - 0
   * - 14
     - 0x320
     - mcountinhibit
     - 0
   * - 13
     - 0x340
     - mscratch
     - 0
   * - 12
     - 0x341
     - mepc
     - 0
   * - 11
     - 0x342
     - mcause
     - 0
   * - 10
     - 0x343
     - mtval
     - 0
   * - 9
     - 0x344
     - mip
     - 0
   * - 8
     - 0x3A0
     - pmpcfg0
     - 0
   * - 7
     - 0x3B0
     - pmpaddr0
     - 0
   * - 6
     - 0x3B1
     - pmpaddr1
     - 0
   * - 5
     - 0x3B2
     - pmpaddr2
     - 0
   * - 4
     - 0x3B3
     - pmpaddr3
     - 0
   * - 3
     - 0x747
     - mseccfg
     - 0
   * - 2
     - 0xB00
     - mcycle
     - 0
   * - 1
     - 0xB02
     - minstret
     - 0
   * - 0
     - 0xFFF
     - privilege (pseudo-CSR)
     - 3 (machine)

A CSR write to an address not on the list is folded into the signature like
any other record but is not kept in the shadow, so a rollback does not restore
it. Software state that must survive a rollback must therefore live in listed
CSRs. The shadow index of integer register x\ *n* is *n* - 1, of FP register
f\ *n* is 31 + *n*, and of list entry *k* is 63 + *k*.

3.4 Data Port
-------------

The data port carries one request per cycle with valid and ready. The request
layout is given in the table.

.. list-table:: ``kun_dreq_t`` (190 bits)
   :header-rows: 1
   :widths: 16 14 70

   * - Field
     - Bits
     - Content
   * - ``op``
     - [189:187]
     - ``kun_dop_e``: 0 load, 1 store, 2 AMO, 3 LR, 4 SC, 5 FENCE, 6 FENCE.I
   * - ``id``
     - [186:184]
     - Identifier returned with the response
   * - ``addr``
     - [183:144]
     - Physical byte address, naturally aligned to ``size``
   * - ``size``
     - [143:142]
     - ``kun_size_e``: log2 of the byte count, 0 to 3
   * - ``data``
     - [141:78]
     - Store, AMO or SC operand, right-justified
   * - ``amo``
     - [77:74]
     - ``kun_amo_e``: 0 swap, 1 add, 2 xor, 3 and, 4 or, 5 min, 6 max,
       7 minu, 8 maxu
   * - ``aq``
     - [73]
     - Acquire bit of an AMO, LR or SC
   * - ``rl``
     - [72]
     - Release bit of an AMO, LR or SC
   * - ``pred``
     - [71:68]
     - FENCE predecessor set, bits i, o, r, w from [71] down
   * - ``succ``
     - [67:64]
     - FENCE successor set, bits i, o, r, w from [67] down
   * - ``pc``
     - [63:0]
     - PC of the instruction

Fields that an operation does not use must be zero, because the lockstep
comparison covers every field. A store's ``id`` is zero. FENCE.I carries zero
address, size and fence sets. An AMO, LR or SC has size 2 or 3.

The response layout is given in the table.

.. list-table:: ``kun_drsp_t`` (69 bits)
   :header-rows: 1
   :widths: 16 14 70

   * - Field
     - Bits
     - Content
   * - ``valid``
     - [68]
     - Response present in this cycle
   * - ``id``
     - [67:65]
     - Identifier of the request
   * - ``data``
     - [64:1]
     - Result, right-justified and zero-extended
   * - ``err``
     - [0]
     - Access fault

The data port follows the rules below.

* At most 8 requests that receive a response (load, AMO, LR, SC, FENCE,
  FENCE.I) are outstanding per core, each with an ``id`` different from every
  other outstanding one. The block accepts them without ordering constraints
  on the responses, which can return in any order.
* Every response-bearing request receives exactly one response, unless the core
  abandons it at a halt (section 3.6). Responses have no ready.
* A load response returns the loaded bytes right-justified and zero-extended.
  The core performs sign extension.
* An AMO or LR response returns the old memory value, right-justified and
  zero-extended. An SC response returns 0 on success and 1 on failure.
* A FENCE or FENCE.I is answered with data 0 when the fence is complete
  (section 9).
* ``err`` set means an access fault. The core takes a load access fault
  (cause 5) for a load or LR, and a store/AMO access fault (cause 7) for an
  AMO or SC, precisely on that instruction. ``data`` is zero with ``err``.
* A store receives no response. Stores are presented in program order, and a
  store is presented no earlier than the cycle in which its instruction's last
  record is on the retirement port.
* At most 14 stores are retired and not yet transferred (valid and ready both
  high) at any time. A core that holds 14 such stores retires no further store
  until one of them has transferred. The store gate relies on this bound
  (section 5.4).
* A device load (a load whose address is in an enabled device range), an AMO,
  LR, SC, FENCE or FENCE.I is presented only when every older instruction has
  completed, and no younger instruction completes before its response. A
  store counts as completed once it has transferred on the data port, so
  every older store is presented before such a request. Loads to device
  ranges are never speculative.
* Normal loads may be speculative and may be presented ahead of older stores.
* Only a normal load may be withdrawn (valid falling before ready). Every
  other request stays valid and unchanged until it is taken.

3.5 Fetch Port
--------------

The fetch port requests 64-byte lines with valid and ready. The request and
response layouts are given in the two tables.

.. list-table:: ``kun_freq_t`` (42 bits)
   :header-rows: 1
   :widths: 16 14 70

   * - Field
     - Bits
     - Content
   * - ``id``
     - [41:40]
     - Identifier returned with every beat
   * - ``addr``
     - [39:0]
     - Physical line address, bits [5:0] zero

.. list-table:: ``kun_frsp_t`` (69 bits)
   :header-rows: 1
   :widths: 16 14 70

   * - Field
     - Bits
     - Content
   * - ``valid``
     - [68]
     - Beat present in this cycle
   * - ``id``
     - [67:66]
     - Identifier of the request
   * - ``data``
     - [65:2]
     - Eight bytes of the line
   * - ``last``
     - [1]
     - Final beat of the line
   * - ``err``
     - [0]
     - Access fault on this beat

At most 4 fetches are outstanding per core, each with a different ``id``. Each
fetch is answered with 8 beats in ascending address order, the first beat
holding bytes 0 to 7 of the line and the eighth having ``last`` set. Beats of
different identifiers may interleave. A beat with ``err`` set carries zero data,
and the core takes an instruction access fault (cause 1) if it executes from
that beat.

3.6 Restore Port
----------------

The restore port is driven by the block and acknowledged by the core. The
layouts of ``kun_restore_t`` and its register-write lanes are given in the two
tables.

.. list-table:: ``kun_restore_t`` (226 bits)
   :header-rows: 1
   :widths: 16 14 70

   * - Field
     - Bits
     - Content
   * - ``halt_req``
     - [225]
     - Level. The core halts while it is high. Its deassertion is the resume.
   * - ``halt_drain``
     - [224]
     - Qualifies ``halt_req``. Constant while ``halt_req`` is high, except
       that it falls when a mismatch or escalation is latched during a
       draining halt (see the rules below).
   * - ``wr[1]``
     - [223:145]
     - Register write, lane 1 (``kun_rwr_t``)
   * - ``wr[0]``
     - [144:66]
     - Register write, lane 0 (``kun_rwr_t``)
   * - ``pc_load``
     - [65]
     - One-cycle pulse, load ``pc`` as the next PC
   * - ``pc``
     - [64:1]
     - PC to load, valid with ``pc_load``
   * - ``inv_req``
     - [0]
     - One-cycle pulse, invalidate timing-relevant state

.. list-table:: ``kun_rwr_t`` (79 bits), at [223:145] and [144:66]
   :header-rows: 1
   :widths: 16 14 14 56

   * - Field
     - Bits
     - In ``wr[1]`` / ``wr[0]``
     - Content
   * - ``valid``
     - [78]
     - [223] / [144]
     - Write present in this cycle
   * - ``dest``
     - [77:76]
     - [222:221] / [143:142]
     - ``kun_dest_e``: 1 integer, 2 FP, 3 CSR
   * - ``idx``
     - [75:64]
     - [220:209] / [141:130]
     - Integer register 1 to 31, FP register 0 to 31, or CSR address
   * - ``data``
     - [63:0]
     - [208:145] / [129:66]
     - Value to write

The restore port follows the rules below.

* ``halt_req`` is high from reset. A core leaves its own reset halted while
  ``halt_req`` is high and raises ``halt_ack_i``.
* With ``halt_drain`` clear, the core stops fetching, issuing and completing
  instructions, abandons its outstanding requests and then raises
  ``halt_ack_i``. From the cycle after ``halt_req`` rises, the block delivers
  no further data or fetch response to that core until it resumes. This halt
  is used for rollback and escalation.
* With ``halt_drain`` set, the core stops fetching and issuing new
  instructions, lets each issued device load, AMO, LR, SC and fence complete,
  presents every store of a retired instruction on the data port, abandons the
  rest, and only then raises ``halt_ack_i``. A drain-point access that the
  core has presented is completed before the acknowledge. Responses are
  delivered until ``halt_ack_i`` rises and dropped after it. Its next PC is
  the PC after its last completed instruction. This halt is used for mode
  changes. In lockstep the trailing core stops at the retirement count at
  which the leading core acknowledged.
* A mismatch or escalation latched while a draining halt is in progress
  clears ``halt_drain`` on both cores (on the trailing core SKEW cycles
  later), so a core that is still draining stops at once instead of waiting
  for an access that will no longer be issued.
* From the cycle a core acknowledges a halt until it is resumed, no data or
  fetch response is delivered to it. The gate is the acknowledge and not the
  core's halted state, because the trailing core resumes SKEW cycles after the
  leading core and must still receive what the leading core received after
  its own resume.
* In the lockstep modes the trailing core's delay line is cleared when the
  trailing core's ``halt_ack_i`` rises. Its readies and responses are low in
  the SKEW cycles after the cycle of the rise, and otherwise follow the
  leading core's of SKEW cycles earlier. An acknowledge left high from a
  previous halt clears nothing.
* ``halt_ack_i`` is a level, high while the core is halted, and falls within
  one cycle after ``halt_req`` falls. The block takes it as the acknowledge
  of a halt only from the second cycle of that core's ``halt_req``, so an
  acknowledge left high from a previous halt does not count for a halt that
  rises again just after the release (a mode change written during a
  rollback or the lockstep entry).
* Register writes, ``pc_load`` and ``inv_req`` are given only while
  ``halt_req`` and ``halt_ack_i`` are both high. Up to two register writes are
  given per cycle. Both lanes never write the same register in one cycle.
* ``inv_req`` is a one-cycle pulse. The core then resets every piece of
  timing-relevant state (caches, TLBs, branch predictors, prefetch and fill
  buffers) and answers with a one-cycle pulse on ``inv_ack_i``. The block can
  give register writes while an invalidate is in progress.
* ``halt_req`` falls (the resume) no earlier than the cycle after the last
  register write, the ``pc_load`` pulse and the ``inv_ack_i`` pulse of the
  sequence.
* The core's mcycle and minstret do not count while the core is halted.
* In the lockstep modes the trailing core's ``halt_req`` and ``halt_drain``
  are always the leading core's delayed by SKEW cycles, in every state of the
  block and for the escalation halt too, so both cores stop at the same
  instruction and resume SKEW cycles apart. In split mode both cores are
  driven in the same cycle. Register writes, ``pc_load`` and ``inv_req`` are
  given to both cores in the same cycles in every mode.

The block waits at most ACK_TIMEOUT cycles for each core's ``halt_ack_i`` after
that core's own ``halt_req`` rises, and for its ``inv_ack_i`` after ``inv_req``.
In lockstep the trailing core's time therefore starts SKEW cycles after the
leading core's, also for a halt that rises within SKEW cycles of a release,
while the trailing core's previous halt is still high. Cycles in which the bus
unit holds any access are not counted, and neither are cycles of a draining
halt in which that core's data request is held by ``dreq_ready_o`` low. The
bus unit holds an access from a request's handshake at the core port, or a
store's entry into the write path, to its answer, including an atomic's
cycles between its read and its write and after its B response. During a
halt with ``halt_drain`` clear the held cycles are counted, because that halt
itself holds the request until the acknowledge (section 10). ACK_TIMEOUT must
be set above the acknowledge time of a healthy core without bus waits, so
that only a core that never answers reaches it. A new value applies to a wait
in progress, and a value at or below the cycles that wait has already counted
expires it at once. Expiry escalates (section 8), and the escalation neither
restores nor resumes the cores.

3.7 Interrupt Outputs
---------------------

Each core receives four interrupt lines. The bits of ``core<N>_irq_o`` are
given in the table.

.. list-table:: ``core<N>_irq_o``
   :header-rows: 1
   :widths: 10 30 60

   * - Bit
     - Interrupt
     - Source
   * - [0]
     - Machine software
     - ``irq<N>_i[0]`` through a two-flop synchronizer
   * - [1]
     - Machine timer
     - ``irq<N>_i[1]`` through a two-flop synchronizer
   * - [2]
     - Machine external
     - ``irq<N>_i[2]`` through a two-flop synchronizer
   * - [3]
     - Bus error of the block
     - STATUS.BUS_ERR and IRQ_EN[0]

The interrupt inputs ``irq0_i`` and ``irq1_i`` (3 bits each) are asynchronous
levels. In split mode core *N* sees ``irq<N>_i``, and bits [2:0] of its
``irq_o`` follow the input after two cycles. In the lockstep modes both cores
see ``irq0_i`` and the bus-error bit, and ``irq1_i`` is ignored. Bits [2:0] of
the leading core's ``irq_o`` then follow ``irq0_i`` after three cycles, and
the trailing core's follow SKEW cycles later. Bit 3 is the same signal for
both cores in split mode.

4 Modes
=======

4.1 Mode Summary
----------------

The mode in force is shown in STATUS[1:0]. The table gives what runs in each
mode.

.. list-table:: What runs in each mode
   :header-rows: 1
   :widths: 22 26 18 34

   * - Mode
     - Checking logic
     - Undo banks
     - AXI
   * - Split
     - Clock-gated
     - Off
     - Set 0 for core 0, set 1 for core 1
   * - Lockstep, detection only
     - Running
     - Off
     - Set 0 for the leading core, set 1 idle
   * - Lockstep with rollback
     - Running
     - Per checkpoint state
     - Set 0 for the leading core, set 1 idle

In split mode each core's requests go straight to its own AXI set. There is no
store buffer, no comparison and no checkpoint. The ordering rules of split mode
are in section 9.

4.2 Start-Up
------------

After reset both cores are held halted. Software programs the registers and
then writes CTRL.START. STATUS.MODE_BUSY is set from the START write until the
cores are released, and STATUS.RUNNING is clear during that time. STATUS.RUNNING
is set once MODE_BUSY has fallen at the end of the start, and it stays set
through every later mode change until the next reset clears it.
CTRL.START is acted on once after reset and later writes of it are ignored.

If MODE is 0 at START, the block gives core 0 a ``pc_load`` with SPLIT_PC0 and
core 1 a ``pc_load`` with SPLIT_PC1, and then deasserts both ``halt_req`` in
the same cycle. No register write and no invalidate is given. If MODE is 1 or
2 at START, the lockstep entry sequence of section 4.4 runs instead, with SKEW
as written at START. The cores are then already halted from reset, so step 1
of that sequence only waits for both ``halt_ack_i`` and ``halt_drain`` stays
clear.

Before START, writes to MODE and SKEW only store the value.

An escalation (section 8) ends a start or a mode change in progress. MODE_BUSY
then falls, and RUNNING is set only if the cores were released before the
escalation. After an escalation CTRL.START is ignored, and writes to MODE and
SKEW only store the value.

4.3 Mode Changes
----------------

A write to MODE after START requests a change, which takes effect at the next
drained boundary. A drained boundary is one where every epoch has verified,
the store buffer is empty and no AXI transaction is outstanding. STATUS.MODE_BUSY
is set from the MODE write until the new mode is in force, and a write to MODE
or SKEW while it is set is refused with PSLVERR. Every halt for a mode change
uses the draining halt (``halt_drain`` set), so a store that has retired but
not yet been presented is never lost. A mode change does not start its
draining halt while a replay entry waits for its access to be executed again
after a rollback, so no replay entry is left behind at a switch.

4.4 Lockstep Entry
------------------

Lockstep entry runs at START with MODE 1 or 2, and on a change from split to
either lockstep mode. It proceeds in the order below.

1. Halt both cores with ``halt_drain`` set and wait for both ``halt_ack_i``.
2. Wait until every AXI transaction of both sets has completed.
3. Load the shadow state with the entry state: every integer and FP register
   zero, every listed CSR at its CSR_RESET value, and the PC from LOCK_PC.
4. Write every shadow entry to both cores through the restore ports, two per
   cycle, give ``pc_load`` with LOCK_PC to both, and give ``inv_req`` to both.
5. Set both retirement counts to zero, then resume the leading core (core 0)
   and, SKEW cycles later, the trailing core (core 1).

The entry values of mcycle and minstret are zero.

4.5 Lockstep Exit
-----------------

A change from either lockstep mode to split mode proceeds in the order below.

1. Halt both cores with ``halt_drain`` set, the trailing core SKEW cycles after
   the leading core, and wait for both ``halt_ack_i``.
2. Close the open epoch at the retirement count where the cores stopped, so
   that it holds every instruction they completed.
3. Wait until the last epoch has verified, every store has been written and
   acknowledged, and no AXI transaction is outstanding.
4. Give core 0 a ``pc_load`` with the shadow PC, which is the next PC of core
   0's last completed instruction, so core 0 continues where it stopped. Give
   core 1 a ``pc_load`` with SPLIT_PC1. No register write and no invalidate is
   given.
5. Resume both cores in the same cycle.

Boundaries are placed as in lockstep operation until both cores have
acknowledged in step 1. A drain point that the leading core presented before
its halt therefore has its epoch closed and completes, and store-threshold
boundaries keep the epochs of the stores presented during the halt within St.

4.6 Switch Between the Lockstep Modes
-------------------------------------

A change between modes 1 and 2 needs no halt and takes effect at a boundary
that the policy places, so it does not complete while the leading core
retires nothing.
A change from mode 1 to mode 2 takes effect at the first boundary whose new
checkpoint slot's undo bank has reached retention. While the change is
pending, the bank of every free slot is raised from off to retention, which
takes 8 cycles. A change from mode 2 to mode 1 takes effect at the next
boundary. The new mode holds for the epoch that the boundary opens. Until then STATUS[1:0] shows the old mode and STATUS.MODE_BUSY stays
set. SKEW changes take effect only at lockstep entry.

An epoch opened in mode 1 keeps no undo log. A mismatch rolls back only when
the oldest unverified epoch and every younger one were opened in mode 2.
Otherwise it escalates as in mode 1, with its own cause in ERR_INFO. From the
boundary at which mode 1 takes effect every mismatch therefore escalates,
including one found in an epoch that was opened in mode 2 and one detected in
the cycle in which that boundary is placed, and after a change
to mode 2 a mismatch escalates until every epoch opened in mode 1 has
verified.

5 Lockstep Behaviour at the Ports
=================================

5.1 Leading and Trailing Core
-----------------------------

Core 0 leads and core 1 trails by SKEW cycles (1 to 4). Only the leading
core's fetch and data requests reach AXI set 0. Every input that the leading
core receives in cycle *t* is given to the trailing core in cycle *t* + SKEW.
This covers ``dreq_ready_o``, ``freq_ready_o``, ``drsp_o``, ``frsp_o``,
``irq_o``, and ``halt_req`` with ``halt_drain``, so the resume too. The one
exception is the clear of the trailing core's delay line when its
``halt_ack_i`` rises, after which its readies and responses are low in the
SKEW cycles after the cycle of the rise (section 3.6). Register writes, ``pc_load`` and ``inv_req`` are given to both
cores in the same cycles (section 3.6). The trailing core's requests are
accepted but not issued.

5.2 Request Comparison
----------------------

Every cycle the trailing core's data and fetch requests (valid and every field)
are compared with the leading core's requests of SKEW cycles earlier. A
difference in any field, or a valid on one side only, is a mismatch. The
differing field is logged in ERR_INFO (``kun_field_e``).

A write of CTRL.SELFTEST starts the comparator self-test, which presents known
equal and unequal request pairs to the comparator and checks every verdict.
STATUS.SELFTEST_BUSY is set while it runs. A wrong verdict sets
STATUS.SELFTEST_FAIL and escalates. The self-test can be started in any mode
after START, runs with the checking clock enabled and does not disturb the
comparison of live requests. A rollback or an escalation drops no self-test
verdict, so a self-test started after an escalation checks every step and
sets STATUS.SELFTEST_FAIL on a wrong verdict as at any other time.

5.3 Epochs and Signatures
-------------------------

An epoch is the run of instructions between two boundaries, and a boundary is a
retirement count. Boundaries are placed on the leading core's stream, always
after an instruction's last record. Each core's valid records of an epoch are
folded into a CRC-64, and the two CRCs are compared when both cores have
reached the boundary. A difference is a mismatch. So is a CRC whose partner
arrives more than CRC_WATCHDOG cycles after it, the trailing core's after the
leading core's or the leading core's after the trailing core's. The trailing
core runs SKEW cycles behind, so in an error-free run the leading CRC of an
epoch is always the first. A trailing CRC left waiting shows a leading core
whose retirement count has fallen behind. For the same reason the trailing
core's retirement count never exceeds the leading core's in lockstep, and a
trailing count above the leading count is a signature mismatch, logged as
ERR_CRC with the leading core's open epoch once until the next count load. It
catches a leading core that stalls on a drain point of an epoch whose
boundary is never placed.
Up to eight epochs are live at a time, one per checkpoint slot.

An epoch verifies when both CRCs are present and equal, every store that
retired in it has been presented by both cores, compared equal and taken into
the store buffer, and every older epoch has verified. Verification is
therefore in order.

The last epoch of a program stays open until a trigger closes it: the store
age limit, the distance, or a drain point. Its stores drain only then, so a
testbench that ends a program must wait at least STORE_AGE cycles after the
last store before it checks memory.

5.4 Store Gating
----------------

Each store of the leading core enters the store buffer (64 entries). A full
store buffer holds ``dreq_ready_o`` low, and the trailing core sees that low
SKEW cycles later. The store threshold St (at most 48) keeps every epoch within
the buffer depth, as given below, so the oldest unverified epoch can always be
taken whole and a full buffer always drains.

Once the store buffer has taken St stores of the open epoch, the next store
request is held until a boundary opens a new epoch. The held store waits at
the head of the leading core's two-entry request queue, ``dreq_ready_o`` falls
once the queue is full, and the trailing core sees the same ready SKEW cycles
later. Stores in the request queue are not buffer entries, so the port can
have taken up to 66 stores that have no B response. The hold is lifted while boundaries are stopped (in split mode, during
a mode change and after an escalation), because a draining halt must see
every retired store presented.

A store is presented no earlier than it retires, so the hold bounds an epoch's
stores only through the core. A store-threshold boundary is placed in the
cycle it becomes due whenever a checkpoint slot is ready for it, which is
when a slot is free and, in rollback mode, that slot's undo bank is out of
the off state (section 5.9). The epoch then holds at most St stores.

A boundary that finds no slot ready is placed at the first instruction end
at which one is, and the stores that the core retires meanwhile join the open
epoch. This happens when all eight slots are occupied, and in rollback mode
in the first 8 cycles after a change from mode 1 (section 5.9).
While the hold is on, the store buffer has taken St stores of the epoch, the
request queue holds two more and the core holds at most 14 retired stores that
have not transferred (section 3.4), so no further store can retire. An epoch
whose threshold boundary waits therefore holds at most St + 16 stores, which
is 64 at the largest St.

The following hold in both lockstep modes:

* No store reaches AXI before its epoch has verified.
* Every verified store is written exactly once, in program order, across any
  number of rollbacks, unless it has an uncorrectable error (section 5.5).

Stores drain from the head of the buffer with AWID 0. The burst rules are in
section 6.

5.5 Loads and Forwarding
------------------------

A normal load of the leading core is issued to AXI at once, beside the
store-buffer lookup. For each of its bytes it takes the youngest byte held in
the store buffer, including stores already written to AXI but not yet
acknowledged, and the remaining bytes from the AXI read.

The lookup sees every store that was in the store buffer in the cycle in which
the buffer took the load, even when that store's B response arrives before the
lookup compares it. AXI does not order a read after a write, so a read issued
before the B response can return the data from before the write, and the
lookup must still forward that store. An entry freed by its B response is
therefore not reused while a lookup that saw it is in flight.

Every normal load is read on AXI, including a load whose bytes are all held in
the store buffer. Such a load keeps its identifier until its read data returns
and then takes every byte from the store buffer. It is not answered earlier,
because the core would reuse the identifier while the read is still in flight.
A read error (SLVERR or DECERR) gives a response with ``err`` set and zero
data, whether or not the load's bytes were forwarded. The response goes to the
leading core at the later of the read data's arrival and the end of the
lookup, and to the trailing core SKEW cycles later.

The store buffer keeps each byte's strobe in triplicate with a majority voter
ahead of the youngest-byte select, and each data byte with its own (13,8)
SEC-DED code decoded after the select. A single upset in a strobe or a data
byte is therefore corrected and never changes which store a load sees. The
store address is a (44,37) SEC-DED code word. A single upset neither gains nor
loses a forward, and a double upset escalates.

A draining store whose address or one of whose written bytes has an
uncorrectable error is never written, because its address or data can no
longer be trusted. It is reported with cause ERR_SB_ECC, which escalates. A
store with an uncorrectable address leaves the buffer without an AXI
transaction (no AW and no W) once every older write has been acknowledged,
and so does a device store with an uncorrectable written byte. A normal
store with an uncorrectable written byte keeps its place in its burst and is
sent as a beat with every strobe low (section 6.2). A device store is never
sent that way, because a device register can act on a write access whatever
its strobes. The stores before and after the failing store drain as usual.

5.6 Drain Points
----------------

Device loads, AMO, LR, SC, FENCE and FENCE.I are drain points. Each one
proceeds as below.

1. The open epoch is closed at the current retirement count.
2. The access waits until every older epoch has verified and the older stores
   that it must follow have been written and acknowledged (section 9).
3. The access waits until the trailing core's copy of the request has compared
   equal.
4. The access is issued, or answered from the replay buffer if the same access
   completed before a rollback (section 9.2).
5. The result is given to the leading core and, SKEW cycles later, to the
   trailing core.
6. The epoch is closed again after the access's instruction completes.

Every data request whose address lies in an enabled device range is handled as
a device access, whatever its operation, so a corrupted address never reaches a
device before comparison. Device stores are gated stores, bracketed by
boundaries placed before and after the store's record.

5.7 Detection and Escalation
----------------------------

A mismatch is a request compare failure, a CRC compare failure, a CRC watchdog
expiry, or a re-executed drain-point access that differs from its replay entry.
In mode 1 every mismatch escalates. On escalation the fault pair goes to 10,
both cores are halted (without drain) and held halted, unverified stores are
dropped, and verified stores still drain to AXI. The unverified stores are
dropped only in a cycle with no verification in flight toward the store
buffer, so a store whose epoch verified in the cycles just before the
escalation is still written.

Detection is the cycle in which the escalating event is registered, as in
section 10. Epochs verify in order, at most one per cycle, and none verifies
after the cycle that follows detection. A store is still written after an
escalation when its epoch verified no later than that cycle. The stores of
every other epoch are dropped. An epoch can verify only when its CRC pair and
its last store were compared equal, and that store had been taken into the
store buffer, so no store of an epoch that failed the compare is ever
written. When three or more epochs had met that condition by the detection
cycle and were still waiting behind an older one, the youngest of them do not
verify and their stores are dropped.

From the cycle after detection until reset no drain-point access is issued and
none is answered, from the replay buffer either, because a device read can act
on the device (a FIFO pop or a clear-on-read register). A drain point that is
still waiting for older epochs, older stores or its compare is dropped. A
device load behind a device store that the drain dropped for an uncorrectable
address or written byte therefore never reaches the device. No device load or
atomic read starts on AXI after the detection cycle. An atomic whose read was
on AXI before detection runs to its end, its exclusive write and any repeated
read included, and its result goes to no core.

5.8 Rollback
------------

In mode 2 a mismatch starts a rollback. Verification and commit stop with the
timing of an escalation (section 5.7), so an epoch that verifies no later than
the cycle after detection stays verified and its stores are written. The
target is the oldest epoch not verified once verification has stopped, and it
is taken two cycles after detection. Every younger epoch is rolled back with
it. No device load or atomic read starts on AXI after the detection cycle, and
no fetch or normal load is presented on AR for the first time after it
(section 9.2). An atomic whose read was on AXI before detection runs to its
end, its exclusive write and any repeated read included. Verified stores keep
draining. The sequence seen at the ports is given in section 10. A rollback
is in progress from its detection cycle until ``halt_req`` falls for the
leading core. A mismatch reported in that time
joins the rollback, and no second rollback is started for it. A mismatch
found after the leading core's resume starts a new rollback. A mismatch
during a lockstep exit in mode 2 also starts a rollback, and the exit starts
again from its draining halt after the resume.

Each rollback increments a retry counter. The counter is cleared when an epoch
that was opened after the forced post-rollback epoch verifies, which is the
second epoch verified after the resume and the first sign of progress past the
restore point. Such a verify in the detection cycle or the cycle after it
still clears the count of the earlier rollbacks, and the counter then stands
at 1 for the new rollback. Lockstep entry also clears it. A mismatch found
while the counter equals or exceeds RETRY_LIMIT escalates instead of starting
a rollback, so at most RETRY_LIMIT rollbacks are made without progress. The
counter is compared as it stands in the detection cycle, before a clear by a
verify in that cycle. Such
a mismatch is logged with cause 12 and source unit 7 (sequencer) in place
of its own cause and unit, with its own field, epoch and address. The
sequencer reports the escalation once more with cause 12 three cycles after
detection, in the cycle after the target is taken, and this report carries the
target's epoch. ERR_COUNT therefore counts two errors for it.
A mismatch whose target was opened in mode 1 escalates as well (section 4.6).
This is decided when the target is taken, two cycles after detection, so the
cores are then already halted without drain and the escalation follows in
the next cycle.

During a rollback the acknowledge limit of section 3.6 applies to both halt
acknowledges and both invalidate acknowledges. An error that escalates
(section 8) ends the rollback, and the cores then get no further register
write, ``pc_load`` or resume. A reset during a rollback returns the block to
its reset state.

A rollback can start while a device load or atomic is on the bus, because the
fetch compare can find a fault at any time. The quiesce waits for that access
to finish (section 9.2).

From detection to the first fetch request of the leading core at the restored
PC takes at most 200 cycles, not counting cycles spent waiting for outstanding
AXI responses. The planned sequence is given in section 10.

CNT_ROLLBACK counts one per rollback, in the cycle in which its halt rises.
When the oldest unverified epoch at detection was opened in mode 1, the count
waits for the target and is made three cycles after detection if the target
was opened in mode 2. A mismatch that escalates or joins a rollback is not
counted there.

5.9 Boundary Placement
----------------------

The policy places boundaries on the leading core's records, always after an
instruction's last record, for the triggers of the Architecture document,
section 9. Split mode places no boundary. The rules below hold for the policy
as built.

* At most one boundary is placed per cycle. When several triggers are due in
  one cycle, the earliest position in the cycle wins and the others are
  carried to the next cycle.
* A boundary is placed only when the checkpoint unit shows a slot ready. The
  readiness counts a boundary still on the policy's output, so a boundary can
  follow another in the next cycle in both lockstep modes while a further slot
  is free.
* In rollback mode a slot is ready only when its undo bank is out of the off
  state. The bank of every free slot is held in retention, so boundaries
  follow in consecutive cycles while slots are free, as in detection-only
  mode. A bank takes 8 cycles to leave the off state, so in the first 8
  cycles after a change from mode 1 a boundary can wait for the bank of a
  slot that was opened in mode 1.
* No boundary is placed in the first two cycles after reset or in a cycle in
  which the retirement count is loaded.
* Configuration is sampled one cycle before a decision. The distance D and the
  store threshold St are fixed when an epoch opens, and the store age limit
  when the epoch's first store arrives.
* Stores are counted on store records with ``last`` set.
* A device store is bracketed by a boundary before its record and one after
  it. A "before" boundary that cannot be placed in its cycle is placed at the
  next instruction end.
* The store threshold counts retired stores for the boundary and taken stores
  for the hold of section 5.4. The hold is computed one cycle ahead and ends
  two cycles after the decision that places the boundary.
* An interrupt boundary is skipped if another boundary is placed earlier in
  the same cycle.
* A close request for an empty epoch is acknowledged without a boundary.
* A drain point's close request is served only after the request has been
  held for 4 cycles, so every record older than the drain point has reached
  the policy.

Register values that the policy cannot use are treated as given in the table.

.. list-table:: Policy values out of range
   :header-rows: 1
   :widths: 40 60

   * - Value
     - Treated as
   * - D of 0, St of 0, STORE_AGE of 0
     - 1
   * - DIST_MAX below DIST_MIN
     - DIST_MIN
   * - MARK2 below MARK1
     - MARK1

6 AXI4 Masters
==============

6.1 Signals
-----------

The block has four AXI4 masters, named by prefix. AXI set 0 is used in every
mode and set 1 only in split mode.

.. list-table:: AXI masters
   :header-rows: 1
   :widths: 16 14 70

   * - Prefix
     - Channels
     - Use
   * - ``m0f_axi_``
     - AR, R
     - Set 0 fetch: core 0 in split mode, leading core in lockstep
   * - ``m0d_axi_``
     - AW, W, B, AR, R
     - Set 0 data: core 0 in split mode, store buffer, loads and atomics in
       lockstep
   * - ``m1f_axi_``
     - AR, R
     - Set 1 fetch: core 1 in split mode
   * - ``m1d_axi_``
     - AW, W, B, AR, R
     - Set 1 data: core 1 in split mode

Each master has 40-bit addresses, 64-bit data and 4-bit identifiers. The
signals are listed in the table, with ``<p>`` standing for the prefix. The
fetch masters have only the AR and R channels.

.. list-table:: AXI signals per master
   :header-rows: 1
   :widths: 30 8 10 52

   * - Signal
     - Dir
     - Width
     - Value
   * - ``<p>awid_o``, ``<p>arid_o``
     - out
     - 4
     - Section 6.2
   * - ``<p>awaddr_o``, ``<p>araddr_o``
     - out
     - 40
     - Byte address
   * - ``<p>awlen_o``, ``<p>arlen_o``
     - out
     - 8
     - Beats minus one
   * - ``<p>awsize_o``, ``<p>arsize_o``
     - out
     - 3
     - Bytes per beat, log2
   * - ``<p>awburst_o``, ``<p>arburst_o``
     - out
     - 2
     - 01 (INCR) always
   * - ``<p>awlock_o``, ``<p>arlock_o``
     - out
     - 1
     - 1 for exclusive accesses of atomics, else 0
   * - ``<p>awcache_o``, ``<p>arcache_o``
     - out
     - 4
     - 0011 normal memory and every fetch, 0000 data access to a device
       range
   * - ``<p>awprot_o``, ``<p>arprot_o``
     - out
     - 3
     - 000 data, 100 fetch
   * - ``<p>awqos_o``, ``<p>arqos_o``
     - out
     - 4
     - 0000
   * - ``<p>awvalid_o``, ``<p>arvalid_o``
     - out
     - 1
     - Address valid
   * - ``<p>awready_i``, ``<p>arready_i``
     - in
     - 1
     - Address ready
   * - ``<p>wdata_o``
     - out
     - 64
     - Write data on its byte lanes
   * - ``<p>wstrb_o``
     - out
     - 8
     - Byte strobes of the access
   * - ``<p>wlast_o``
     - out
     - 1
     - Last beat
   * - ``<p>wvalid_o``, ``<p>wready_i``
     - out, in
     - 1
     - Write handshake
   * - ``<p>bid_i``, ``<p>bresp_i``
     - in
     - 4, 2
     - Write response
   * - ``<p>bvalid_i``, ``<p>bready_o``
     - in, out
     - 1
     - ``bready_o`` is high from the second cycle after reset
   * - ``<p>rid_i``, ``<p>rdata_i``, ``<p>rresp_i``, ``<p>rlast_i``
     - in
     - 4, 64, 2, 1
     - Read data
   * - ``<p>rvalid_i``, ``<p>rready_o``
     - in, out
     - 1
     - ``rready_o`` is high from the second cycle after reset

Each master keeps at most 16 transactions outstanding per direction. A read
error (RRESP SLVERR or DECERR) never stalls the master.

6.2 Transactions
----------------

The table gives every kind of transaction the masters issue.

.. list-table:: Transactions
   :header-rows: 1
   :widths: 18 10 16 10 10 36

   * - Access
     - ID
     - LEN, SIZE
     - LOCK
     - PROT
     - Notes
   * - Fetch
     - {00, fetch id}
     - 7, 3
     - 0
     - 100
     - ARADDR is the line address. ARCACHE 0011.
   * - Load
     - {0, load id} or {0, read slot}
     - 0, request size
     - 0
     - 000
     - ARADDR is the request address. The data is taken from its byte lanes.
   * - Store, split mode
     - 0
     - 0, request size
     - 0
     - 000
     - One beat per store. WSTRB covers the store's bytes.
   * - Store, lockstep
     - 0
     - Lone store: 0, request size. Burst: 1 to 7, 3
     - 0
     - 000
     - See below
   * - AMO, LR, SC
     - 1000
     - 0, request size
     - 1 or 0
     - 000
     - Section 6.3, on AR and AW
   * - Device load, lockstep
     - 1000
     - 0, request size
     - 0
     - 000
     - Issued by the drain-point logic after comparison. ARCACHE 0000.

A split-mode load carries its own ID. In lockstep a normal load is read
under one of eight read slots of the store buffer, the lowest one free when
the buffer takes the load, and a slot stays taken until its read has ended.
A core can reuse a load ID after a rollback or a lockstep exit while the
abandoned load's read is still in flight, so the two reads never share an
ARID. Lockstep normal loads reach AR in the order the buffer takes them.

In lockstep a store that stands alone is written as one beat with the store's
own address and size. Stores at the head of the store buffer that fall on
consecutive ascending 8-byte words within one 64-byte block of normal memory
are combined into one INCR burst of up to 8 beats. Its AWADDR is the first
store's address rounded down to 8 bytes, AWSIZE is 3, and each beat carries one
store's data and strobes. Device stores are never combined. A burst ends only
at a store that does not join it or that has not verified when the drain
reaches it, so the ready signals of AW and W never change how stores are
combined.

A burst of normal memory has its address sent before the data codes of its
stores are decoded, so a normal store with an uncorrectable written byte keeps
its beat, which is sent with every strobe low, and the error escalates as
section 5.5 gives. A device store's address waits until the store's own beat
has been decoded and every older burst has sent its data. A device store with
an uncorrectable written byte then leaves without a transaction, as a store
with an uncorrectable address does, and neither is ever combined.

In split mode a data access to a device range uses AxCACHE 0000 as in
lockstep, and each set issues only its own core's accesses. A fetch to a
device range in split mode is issued like any other fetch, with ARCACHE 0011.
Only lockstep refuses it (section 9.1).

6.3 Atomics
-----------

Atomics are issued on the data master with ID 1000, one at a time.

* An AMO is an exclusive read (ARLOCK 1), the ALU operation, and an exclusive
  write (AWLOCK 1) of the result. If the write is answered OKAY, the sequence
  repeats from the read. It ends when the write is answered EXOKAY. If the
  exclusive read is answered OKAY, the slave has no exclusive monitor, and a
  plain write (AWLOCK 0) follows without repetition. The response is the value
  read by the last read.
* An LR is an exclusive read and sets a local reservation on its address and
  size. The response is the value read. An LR answered with an error sets no
  reservation. An LR answered from the replay buffer (section 9.2) sets no
  reservation, so the SC after it fails without an AXI access.
* An SC with no matching local reservation fails without an AXI access. With
  a matching reservation it is an exclusive write, or a plain write if the LR's
  read was answered OKAY. It succeeds when the exclusive write is answered
  EXOKAY or the plain write OKAY, and fails when the exclusive write is
  answered OKAY, in which case memory is unchanged. Every SC clears the
  reservation, and so do a write of the same AXI set to the reserved 8-byte
  word, a rollback and every mode change.
* A read or write error on an atomic becomes the response's ``err`` flag. It
  is not a bus-error interrupt and is not logged in ERR_INFO or ERR_COUNT.

6.4 Error Responses
-------------------

A read error (SLVERR or DECERR) on a fetch or load becomes the ``err`` flag of
the response, so the core traps precisely (instruction access fault for a
fetch, load access fault for a load). In lockstep the trailing core receives
the same flag SKEW cycles later, so both cores trap on the same instruction.

A write error on a store cannot be made precise, because younger stores are
already on AXI when its B response returns. It is logged in BUS_ERR_ADDR with
the AWADDR of the transaction and, in lockstep, the store's epoch. It sets
STATUS.BUS_ERR, which raises bit 3 of both cores' interrupt lines while
IRQ_EN[0] is set. In the lockstep modes a write error also escalates (fault
pair 10, cause ERR_BUS_WRITE), because the store cannot be repeated and memory
would otherwise differ silently from the program. ERR_ADDR then holds the
AWADDR and the epoch field of ERR_INFO the store's epoch. The error is
registered, which is its detection, three cycles after its B handshake. In
split mode a write error is logged and interrupts only. There ERR_ADDR holds
the AWADDR, the epoch and field of ERR_INFO are 0, and ERR_COUNT counts the
error like any other.

6.5 Request Latency
-------------------

A request that finds nothing ahead of it reaches AR a fixed number of cycles
after its handshake at the core port, as given in the table. The count runs
from the cycle in which valid and ready are both high at the port to the AR
handshake, with ARREADY high. A drain point counts from an idle io unit, with
the open epoch empty and every older epoch verified. Closing and verifying an
open epoch that holds retired instructions adds to its figure. A full queue,
an older access, another wait of section 5.6 or a low ARREADY adds to every
figure. The figures are the same for every skew, because the trailing copy's
comparison ends before the other waits of a drain point. The leading core's
requests enter the request queue as presented and take their device-range
check in the queue, so no cycle of the table is spent on the check.

.. list-table:: Port to AR handshake, leading core or split mode
   :header-rows: 1
   :widths: 52 16 32

   * - Path
     - Cycles
     - Through
   * - Split mode, load (normal or device range)
     - 3
     - Bus request queue and issue stage
   * - Split mode, AMO or LR
     - 5
     - Bus request queue, issue stage, atomic engine
   * - Split mode, fetch
     - 1
     - AR register slice
   * - Lockstep, normal load
     - 3
     - Ingress queue, store-buffer read register, AR slice
   * - Lockstep, device load
     - 15
     - Ingress queue, io drain point, atomic engine
   * - Lockstep, AMO or LR
     - 17
     - Ingress queue, io drain point, atomic engine
   * - Lockstep, fetch
     - 2
     - Request register with its device-range check, AR slice (2 measured by
       the latency runs of ``make test-top-landing``)

A verified store drains a fixed number of cycles after its epoch verifies
when the drain is idle and no older write owes data. The count runs from the
cycle in which the verification reaches the store buffer to the first cycle in
which the store buffer offers the burst address to the bus unit. The bus
unit's write path to ``AWVALID`` is not part of the count. The figures were
measured by the drain latency unit test of ``make test-unit``, the earlier
device-store figure on the design before the address waited for the beat.

.. list-table:: Verification to burst address, store buffer
   :header-rows: 1
   :widths: 30 22 48

   * - Store
     - Cycles
     - Through
   * - Lockstep, normal store with no store after it
     - 5
     - Drain read, address decode, open burst closed in the next cycle
       without a verified store, header queue
   * - Lockstep, device store
     - 5 (4 before the address waited for the beat)
     - Drain read, beat read, byte-lane decode, beat queue, with the header
       held at the head of the header queue

7 APB4 Registers
================

7.1 APB Port
------------

The register slave is an APB4 completer with 32-bit registers and a 12-bit byte
address. Its signals are listed in the table.

.. list-table:: APB4 signals
   :header-rows: 1
   :widths: 24 8 10 58

   * - Signal
     - Dir
     - Width
     - Description
   * - ``s_apb_psel_i``
     - in
     - 1
     - Select
   * - ``s_apb_penable_i``
     - in
     - 1
     - Access phase
   * - ``s_apb_pwrite_i``
     - in
     - 1
     - Write
   * - ``s_apb_paddr_i``
     - in
     - 12
     - Byte address, word aligned
   * - ``s_apb_pwdata_i``
     - in
     - 32
     - Write data
   * - ``s_apb_pstrb_i``
     - in
     - 4
     - Write byte strobes, honoured byte by byte
   * - ``s_apb_pprot_i``
     - in
     - 3
     - Ignored
   * - ``s_apb_prdata_o``
     - out
     - 32
     - Read data, valid with PREADY on a read
   * - ``s_apb_pready_o``
     - out
     - 1
     - Low in the first access cycle, high in the second
   * - ``s_apb_pslverr_o``
     - out
     - 1
     - Error, valid with PREADY

Every transfer takes the setup cycle and two access cycles, with one wait
state. PADDR, PWRITE, PWDATA and PSTRB are sampled in the setup cycle, the
transfer is decoded from the sampled values in the first access cycle, and
PRDATA and PSLVERR are registered for the second. A write takes effect at the
end of the first access cycle. PREADY is low in reset and no transfer is
accepted then.

PSLVERR is asserted, and a write then has no effect, for an unmapped address, a
write to a read-only register, a write of an illegal value (listed per
register) and a write to MODE or SKEW while STATUS.MODE_BUSY is set. Legality
is judged on the value after the byte strobes are applied. Reads of write-only
bits return 0. Reserved bits read 0 and ignore writes. All offsets not listed
below are unmapped.

7.2 Control and Status
----------------------

The control and status registers are listed in the table.

.. list-table:: Control and status registers
   :header-rows: 1
   :widths: 9 13 10 14 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and side effects
   * - 0x000
     - ID
     - RO
     - 0x4B55_0100
     - [31:16] 0x4B55 ("KU"), [15:8] major 1, [7:0] minor 0
   * - 0x004
     - CTRL
     - WO, pulses
     - 0
     - [0] START: from the reset halt, load the entry PCs and release the
       cores in the mode in MODE. Acted on once after reset, later writes
       ignored. [1] SELFTEST: start the comparator self-test. [2] ERR_CLR:
       clear the first-error log and ERR_COUNT. [3] CNT_CLR: clear every
       event, stall and bank counter. [4] BUSERR_CLR: clear STATUS.BUS_ERR
       and the bus-error interrupt.
   * - 0x008
     - MODE
     - RW
     - 0
     - [1:0] requested mode: 0 split, 1 lockstep detection only, 2 lockstep
       with rollback. 3 is illegal. A change takes effect at the next drained
       boundary.
   * - 0x00C
     - STATUS
     - RO
     - 0
     - [1:0] current mode. During a lockstep entry it shows the new mode
       from the end of step 2 of section 4.4 (both acknowledges in and no
       AXI transaction outstanding), and during an exit the old mode until
       the cores are released. An escalation leaves it as it stands.
       [2] MODE_BUSY, a mode change or start in progress.
       [3] RUNNING, cores released. [4] ESCALATED, fault pair is 10.
       [5] SELFTEST_BUSY. [6] SELFTEST_FAIL, sticky until reset. [7] BUS_ERR,
       a write error response was received, cleared by CTRL.BUSERR_CLR.
   * - 0x010
     - SKEW
     - RW
     - 2
     - [2:0] lockstep skew in cycles, 1 to 4. 0, 5, 6 and 7 are illegal.
       Takes effect at lockstep entry.
   * - 0x014
     - IRQ_EN
     - RW
     - 1
     - [0] bus-error interrupt enable

7.3 Entry PCs
-------------

The entry PC registers are listed in the table. Every value is accepted, with
no alignment check in the block, and the core takes the bits that its own PC
rules allow.

.. list-table:: Entry PC registers
   :header-rows: 1
   :widths: 9 17 8 14 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x018
     - LOCK_PC_LO
     - RW
     - 0x8000_0000
     - Lockstep entry PC [31:0]
   * - 0x01C
     - LOCK_PC_HI
     - RW
     - 0
     - Lockstep entry PC [63:32]
   * - 0x020
     - SPLIT_PC0_LO
     - RW
     - 0x8000_0000
     - Core 0 split entry PC [31:0]
   * - 0x024
     - SPLIT_PC0_HI
     - RW
     - 0
     - Core 0 split entry PC [63:32]
   * - 0x028
     - SPLIT_PC1_LO
     - RW
     - 0x8000_0000
     - Core 1 split entry PC [31:0]
   * - 0x02C
     - SPLIT_PC1_HI
     - RW
     - 0
     - Core 1 split entry PC [63:32]

7.4 Policy and Recovery Limits
------------------------------

The policy thresholds and recovery limits are listed in the table. When a new
policy threshold takes effect is given in section 5.9.

.. list-table:: Policy and limit registers
   :header-rows: 1
   :widths: 9 15 8 12 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x030
     - DIST_MIN
     - RW
     - 128
     - [31:0] minimum checkpoint distance Dmin in instructions, 1 or more.
       0 is illegal. It is judged alone, so a value above DIST_MAX is
       accepted (section 5.9).
   * - 0x034
     - DIST_MAX
     - RW
     - 1024
     - [31:0] distance Max in instructions, not below DIST_MIN. A smaller
       value is illegal.
   * - 0x038
     - MARK1
     - RW
     - 8
     - [31:0] checkpoints since the last rollback for D = Max/2
   * - 0x03C
     - MARK2
     - RW
     - 32
     - [31:0] checkpoints since the last rollback for D = Max
   * - 0x040
     - UTIL_MARKS
     - RW
     - 0x0030_0006
     - [3:0] checkpoint-buffer utilization mark, slots, 1 to 8.
       [22:16] store-buffer utilization mark, entries, 1 to 64.
       Values outside these ranges are illegal.
   * - 0x044
     - STORE_THRESH
     - RW
     - 16
     - [5:0] store threshold St, 1 to 48. 0 and values above 48 are illegal.
   * - 0x048
     - STORE_AGE
     - RW
     - 256
     - [15:0] cycles the open epoch's oldest store may wait before a boundary
       is forced
   * - 0x04C
     - RETRY_LIMIT
     - RW
     - 3
     - [7:0] rollbacks at one checkpoint before escalation, 1 to 255.
       0 is illegal.
   * - 0x050
     - CRC_WATCHDOG
     - RW
     - 512
     - [15:0] cycles by which either core's signature may lag the other's.
       A new value applies to signatures closed after the write.
   * - 0x054
     - ACK_TIMEOUT
     - RW
     - 1024
     - [15:0] cycles allowed for a halt or invalidate acknowledge, bus waits
       excluded. A new value applies to a wait in progress.

7.5 Device Ranges
-----------------

Eight device ranges are programmed at offset 0x080 + 16 *n* for *n* = 0 to 7.
An address is in range *n* when ENABLE is set and BASE <= address <= LIMIT,
both bounds inclusive and 40 bits wide. A change takes effect at once, so
software must change a range only while no access to it is in flight. A
lockstep fetch is checked on its line address, so the BASE of a range that
lockstep fetches can reach must be a multiple of 64. The registers of range
*n* are listed in the table.

.. list-table:: Device range registers
   :header-rows: 1
   :widths: 14 18 8 8 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x080 + 16 *n*
     - DEV\ *n*\ _BASE_LO
     - RW
     - 0
     - Base address [31:0]
   * - 0x084 + 16 *n*
     - DEV\ *n*\ _BASE_HI
     - RW
     - 0
     - [7:0] base address [39:32], [31] ENABLE
   * - 0x088 + 16 *n*
     - DEV\ *n*\ _LIMIT_LO
     - RW
     - 0
     - Limit address [31:0], inclusive
   * - 0x08C + 16 *n*
     - DEV\ *n*\ _LIMIT_HI
     - RW
     - 0
     - [7:0] limit address [39:32]

7.6 Error Logs
--------------

The error log registers are listed in the table. ERR_INFO, ERR_ADDR and the
epoch fields hold the first error reported after reset or ERR_CLR, and later
errors only increment ERR_COUNT. BUS_ERR_ADDR and its epoch keep the latest
write error until reset, and neither ERR_CLR nor BUSERR_CLR changes them.
ROLLBACK_LOG is written when each rollback takes its target, two cycles after
detection, and is cleared by reset and ERR_CLR. A detection that escalates
does not write it.

.. list-table:: Error log registers
   :header-rows: 1
   :widths: 9 17 8 8 58

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x100
     - ERR_INFO
     - RO
     - 0
     - [31] VALID. [3:0] cause (``kun_err_cause_e``). [7:4] field
       (``kun_field_e``). [11:8] epoch, wrap bit in [11] and slot in [10:8].
       [15:12] source unit index.
   * - 0x104
     - ERR_ADDR_LO
     - RO
     - 0
     - First error address [31:0]
   * - 0x108
     - ERR_ADDR_HI
     - RO
     - 0
     - [7:0] first error address [39:32]
   * - 0x10C
     - ERR_COUNT
     - RO
     - 0
     - Errors reported since ERR_CLR, saturating
   * - 0x110
     - BUS_ERR_ADDR_LO
     - RO
     - 0
     - Address of the latest write error response [31:0]
   * - 0x114
     - BUS_ERR_ADDR_HI
     - RO
     - 0
     - [7:0] address [39:32], [11:8] epoch (lockstep only, 0 in split)
   * - 0x118
     - ROLLBACK_LOG
     - RO
     - 0
     - Latest rollback. [31] VALID. [3:0] target epoch, wrap bit in [3] and
       slot in [2:0]. [7:4] open epoch, the epoch open in the policy when
       the target is taken and the youngest epoch restored. Records still in
       the policy's stages then open no epoch. [11:8] EPOCHS, the number of
       epochs restored, from the target to the open epoch, 1 to 8.

The cause codes of ERR_INFO[3:0] are given in the table.

.. list-table:: ``kun_err_cause_e``
   :header-rows: 1
   :widths: 8 24 68

   * - Code
     - Name
     - Meaning
   * - 0
     - ERR_NONE
     - No error
   * - 1
     - ERR_REQ_FETCH
     - Fetch request mismatch
   * - 2
     - ERR_REQ_DATA
     - Data request mismatch
   * - 3
     - ERR_CRC
     - Signature mismatch, or a trailing retirement count above the leading
       count
   * - 4
     - ERR_WATCHDOG
     - Signature partner later than CRC_WATCHDOG
   * - 5
     - ERR_REPLAY
     - Re-executed drain-point access differs from its replay entry
   * - 6
     - ERR_SELFTEST
     - Comparator self-test failure
   * - 7
     - ERR_SB_ECC
     - Uncorrectable error in the store buffer
   * - 8
     - ERR_UNDO_ECC
     - Uncorrectable error in an undo bank
   * - 9
     - ERR_SHADOW_ECC
     - Uncorrectable error in the shadow state
   * - 10
     - ERR_BUS_WRITE
     - Write error response
   * - 11
     - ERR_ACK_TIMEOUT
     - Halt or invalidate acknowledge not given within ACK_TIMEOUT
   * - 12
     - ERR_RETRY_LIMIT
     - Mismatch with the retry counter at RETRY_LIMIT
   * - 13
     - ERR_FETCH_DEVICE
     - Fetch to a device range in lockstep, answered with the fetch error
       flag

For causes 1 and 2 ERR_ADDR holds the address of the request that differed,
the fetch address for cause 1 and the data address for cause 2. It is the
leading core's address, or the trailing core's when only the trailing
request is valid. For cause 13 ERR_ADDR holds the fetch's line address.

The field codes of ERR_INFO[7:4] are given in the table. For causes 1 and 2
they name the request field that differed. FLD_SIGNATURE is used for ERR_CRC
only, and every other cause, ERR_WATCHDOG and ERR_FETCH_DEVICE included, logs
FLD_NONE.

.. list-table:: ``kun_field_e``
   :header-rows: 1
   :widths: 8 22 8 22 8 32

   * - Code
     - Name
     - Code
     - Name
     - Code
     - Name
   * - 0
     - FLD_NONE
     - 5
     - FLD_SIZE
     - 10
     - FLD_FETCH_VLD
   * - 1
     - FLD_VALID
     - 6
     - FLD_DATA
     - 11
     - FLD_FETCH_ID
   * - 2
     - FLD_OP
     - 7
     - FLD_AMO
     - 12
     - FLD_FETCH_ADR
   * - 3
     - FLD_ID
     - 8
     - FLD_ORDER (aq, rl, pred, succ)
     - 13
     - FLD_SIGNATURE
   * - 4
     - FLD_ADDR
     - 9
     - FLD_PC
     -
     -

The source unit index of ERR_INFO[15:12] is given in the table.

.. list-table:: Error source index
   :header-rows: 1
   :widths: 10 40 10 40

   * - Index
     - Unit
     - Index
     - Unit
   * - 0
     - compare
     - 4
     - store buffer
   * - 1
     - signature
     - 5
     - io
   * - 2
     - shadow
     - 6
     - bus
   * - 3
     - checkpoint
     - 7
     - rollback sequencer

The source unit is 6 (bus) for a write error in split mode and for cause 13,
4 (store buffer) for a write error in lockstep, and 7 (rollback sequencer)
for cause 11.

7.7 Counters
------------

The counters are listed in the table. All are 32 bits, wrap, and are cleared
by CTRL.CNT_CLR. An event counter counts one per cycle in which its event is
signalled, except CNT_ESCALATE, which counts escalations.

.. list-table:: Counter registers
   :header-rows: 1
   :widths: 14 18 8 8 52

   * - Offset
     - Name
     - Access
     - Reset
     - Counts
   * - 0x120
     - CNT_EPOCHS
     - RO
     - 0
     - Epochs verified
   * - 0x124
     - CNT_MISMATCH
     - RO
     - 0
     - Mismatches detected
   * - 0x128
     - CNT_ROLLBACK
     - RO
     - 0
     - Rollbacks started
   * - 0x12C
     - CNT_ESCALATE
     - RO
     - 0
     - Escalations, one per rising edge of the escalation, not per cycle
   * - 0x130
     - CNT_ECC
     - RO
     - 0
     - Cycles in which the store buffer (forward or drain), the shadow scrub
       or the restore walk corrected a single-bit error
   * - 0x134
     - CNT_REPLAY
     - RO
     - 0
     - Drain-point accesses answered from the replay buffer
   * - 0x138
     - CNT_CYCLES
     - RO
     - 0
     - Clock cycles since reset or CNT_CLR
   * - 0x13C
     - CNT_GATED
     - RO
     - 0
     - Cycles with the checking clock gated. None are counted while
       ``test_mode_i`` holds the gate open.
   * - 0x140 + 4 *k*
     - CNT_STALL\ *k*
     - RO
     - 0
     - Leading-core stall cycles by cause *k* (``kun_stall_e``), *k* = 0 to 6,
       counted as given below
   * - 0x160 + 4 *s*
     - CNT_BANK\ *s*
     - RO
     - 0
     - Cycles undo bank *s* (0 to 7) spent active
   * - 0x180
     - BANK_STATE
     - RO
     - 0
     - 2 bits per slot *s* at [2\ *s*\ +1:2\ *s*\ ], ``kun_pwr_e`` of undo
       bank *s*

A stall cycle is a cycle in which the leading core holds a data request that
is not taken (``dreq_valid_i`` high, ``dreq_ready_o`` low). Each such cycle is
counted in exactly one CNT_STALL\ *k*, chosen as given in the table by the
request at the head of the leading core's two-entry request queue (section
5.4). This is the oldest request the port has taken, not the one the core
holds, which waits behind it. A cycle in which the head leaves the queue is
counted under cause 6. The cause is chosen from the state of the stall cycle
itself and is registered before it is counted.

A stall in cycle *t* is in the count from cycle *t* + 4. An APB transfer is
placed at the first cycle of its ACCESS phase, in which ``PENABLE`` is high and
``PREADY`` is still low. A read of CNT_STALL\ *k* whose ACCESS phase starts in
cycle *r* returns the stall cycles up to *r* - 4. A CTRL.CNT_CLR write whose
ACCESS phase starts in cycle *c* clears the stall cycles up to *c* - 2, and
every stall from cycle *c* - 1 on is counted after it. Reset clears the
counters and every registered cause, so no cycle before the release of
``rst_ni`` is counted. The first cycle after the release is not counted
either, although ``dreq_ready_o`` is low in it (section 2).

.. list-table:: ``kun_stall_e``
   :header-rows: 1
   :widths: 8 22 70

   * - *k*
     - Name
     - Counted when
   * - 0
     - STALL_SB_FULL
     - The head is a store, the store buffer is full, and the drain is not
       held by the SoC
   * - 1
     - STALL_DRAIN
     - The head is a drain point waiting for the io unit, and neither cause 2
       nor cause 3 applies
   * - 2
     - STALL_NO_SLOT
     - The head is a store held because the open epoch has reached St stores
       in the store buffer (section 5.4), the store buffer is not full, and
       cause 3 does not apply. Also a drain point at the head waiting for the
       io unit while io waits for an epoch close and no checkpoint slot is
       free.
   * - 3
     - STALL_BANK_WAKE
     - The head is a held store, or a drain point waiting for the io unit
       while io waits for an epoch close, and a checkpoint slot is free but
       the next slot cannot be opened, because its undo bank is still off
   * - 4
     - STALL_ROLLBACK
     - A rollback is in progress, from the cycle after detection to the
       leading core's resume, whatever holds the request. Cause 4 takes
       precedence over cause 5.
   * - 5
     - STALL_MODE
     - A mode change or start is in progress, whatever holds the request
   * - 6
     - STALL_BUS
     - The head is a store, the store buffer is full and the drain is held
       by the SoC, and every other stall cycle, counted as AXI backpressure.
       In split mode every stall cycle of core 0 outside a mode change is
       counted here.

A cycle with a store at the head and the store buffer full is split between
causes 0 and 6 by what holds the drain in that cycle. The drain is held by the
SoC when the data master of set 0 has a verified store to write and the SoC
does not take it in that cycle: ``AWVALID`` is high with ``AWREADY`` low,
``WVALID`` is high with ``WREADY`` low, or the next verified store waits
because AXI_OUTSTANDING writes are outstanding. Such a cycle is cause 6. It is
cause 0 when the oldest entry not yet written waits for its epoch to verify,
when every entry has been written and waits for its write response, or when
the drain is idle or held for any other reason of the subsystem. The sum of
every cause but 6 over CNT_CYCLES is the stall that the subsystem causes.

Cause 2 counts the store-threshold hold whatever delays its boundary (a full
checkpoint buffer, the gap between boundaries or a close still being held),
except the wake of the next slot's undo bank, which is cause 3. Outside
mode 2 every bank is off and the next slot never waits for one, so cause 3
is counted in mode 2 only.

The undo bank power states of BANK_STATE are 0 off, 1 retention and 2 active
(``kun_pwr_e``), as on ``undo_pwr_o`` (section 2.1).

8 Fault Pair
============

The fault pair is two complementary outputs to the safety manager, listed in
the table.

.. list-table:: Fault pair
   :header-rows: 1
   :widths: 15 10 10 65

   * - Signal
     - Dir
     - Width
     - Description
   * - ``fault_o``
     - out
     - 2
     - 01 healthy, including during reset. 10 after escalation, sticky until
       reset. 00 and 11 never occur.

Escalation sets the pair to 10 and STATUS.ESCALATED, counts in CNT_ESCALATE,
halts both cores without drain and holds them halted, drops every unverified
store and lets verified stores drain. The events that escalate are given in the
table, with the cause logged in ERR_INFO.

.. list-table:: Escalation causes
   :header-rows: 1
   :widths: 45 20 35

   * - Event
     - Modes
     - Cause in ERR_INFO
   * - Any mismatch
     - 1
     - 1 to 5, by mismatch
   * - Mismatch with the retry counter at RETRY_LIMIT
     - 2
     - 12
   * - Uncorrectable ECC error in the store buffer
     - 1, 2
     - 7
   * - Uncorrectable ECC error in an undo bank or shadow entry
     - 2 (undo), 1 and 2 (shadow)
     - 8, 9
   * - Comparator self-test failure
     - any
     - 6
   * - Halt or invalidate acknowledge not given within ACK_TIMEOUT
     - any
     - 11
   * - Write error response
     - 1, 2
     - 10

In split mode a write error response is logged in ERR_INFO and BUS_ERR_ADDR
(section 6.4) and does not escalate. A fetch to a device range in lockstep is logged with
cause 13 and does not escalate. Corrected single-bit errors are counted in
CNT_ECC and are not logged in ERR_INFO.

9 Ordering and Conflicts
========================

This section gives the outcome wherever two requests or events meet on one
address or resource. Where no rule is given, the order is free.

9.1 Memory Accesses
-------------------

The outcomes for accesses that meet on one address are given in the table.

.. list-table:: Accesses to one address
   :header-rows: 1
   :widths: 32 14 54

   * - Meeting
     - Mode
     - Outcome
   * - Load and an older buffered store to the same bytes
     - Lockstep
     - For each byte the youngest buffered store wins, including stores
       already written to AXI but not yet acknowledged. Bytes held by no
       buffered store come from the AXI read. The choice is made per byte.
       The load is read on AXI even when every byte is forwarded.
   * - Load and the B response of an older store to the same bytes
     - Lockstep
     - The store is forwarded when it was in the store buffer in the cycle in
       which the buffer took the load, even when its B response arrives
       before the load's AR or the lookup's compare (section 5.5).
   * - Load and an older store to the same 8-byte word
     - Split
     - The load is issued only after the store's B response.
   * - Load and an older store to a different word
     - Split
     - Order free
   * - Load and a younger store
     - Any
     - The load never sees the younger store, because a store is presented
       only after its instruction retires.
   * - Two stores to overlapping bytes
     - Any
     - Written in program order with AWID 0. The younger store's bytes are in
       memory at the end.
   * - Device load and an older device store
     - Any
     - The load is issued only after the store's B response. A store dropped
       for an uncorrectable address or written byte gets none, and its
       escalation keeps the load from being issued (section 5.7).
   * - Device load and an older normal store
     - Any
     - Order free
   * - AMO, LR or SC and an older store
     - Any
     - Issued only after every older store to its 8-byte word has been
       written and acknowledged, or every older store when ``rl`` is set.
   * - FENCE with ``pred.w`` set, and FENCE.I
     - Any
     - Answered only after every older store has been written and
       acknowledged.
   * - FENCE without ``pred.w``
     - Any
     - Answered once every older epoch has verified (lockstep), or at once
       (split).
   * - Normal load presented while an older atomic to the same word is
       outstanding
     - Any
     - Order free. The core must not let the load complete with data read
       before the atomic's response, as section 3.4 requires.
   * - Two atomics
     - Any
     - One at a time per AXI set, in the order presented.
   * - Fetch and an older store to the same line
     - Any
     - Order free. Software orders them with FENCE.I.
   * - Fetch whose line address is in a device range (section 7.5)
     - Lockstep
     - Answered with 8 beats with ``err`` set and zero data, and no AXI read,
       because a fetch is not compared before it is issued. Logged with cause
       13.
   * - Fetch to a device range
     - Split
     - Issued like any other fetch
   * - Requests of core 0 and core 1
     - Split
     - Independent. There is no ordering between the two AXI sets.

9.2 Rollback and Escalation
---------------------------

The outcomes for accesses in flight when a rollback or escalation starts are
given in the table.

.. list-table:: Accesses during a rollback
   :header-rows: 1
   :widths: 38 62

   * - Meeting
     - Outcome
   * - Verified stores draining when a rollback starts
     - They keep draining. Each is written exactly once and in order.
   * - Unverified stores when a rollback starts
     - Dropped from the tail of the store buffer before either core is
       resumed. They are presented again by the re-executed instructions.
   * - Leading-core request taken but not yet passed on at detection
     - Held in the request queue and dropped with the squash. It is
       presented again by the re-executed instruction.
   * - Request a core still presents while it acknowledges the rollback halt
     - Taken and discarded, and not compared, so a request the core did not
       withdraw at the halt is never handed over at the resume.
   * - Normal load or fetch outstanding at the halt
     - The AXI read completes and its response is dropped.
   * - Normal load or fetch taken before detection and not yet presented on
       AR
     - Dropped from the detection cycle without an AXI read, and never
       answered to a core. No AR of the leading core's fetch or normal
       load is presented for the first time after the detection cycle.
   * - Normal load or fetch presented on AR but not accepted in the
       detection cycle
     - ARVALID stays high until the AR is accepted, as AXI requires. The
       read counts as issued before detection, completes, and its response
       is dropped.
   * - Response already in the delay line toward the trailing core at
       detection
     - Dropped. Neither core receives a response from the cycle after
       detection until its resume.
   * - Response to the leading core between its resume and the trailing
       core's resume
     - Delivered to the leading core and passed into the delay line, so the
       trailing core receives it SKEW cycles later, after its own resume.
   * - Trailing-core request between the two halts
     - Not compared. Request comparison pauses from the cycle after
       detection to the leading core's resume, because the trailing core no
       longer receives the responses the leading core had.
   * - Device load issued before detection
     - The block waits for its response, keeps the result in the replay
       buffer and returns it when the load is re-executed, without a second
       AXI access. CNT_REPLAY counts the reuse.
   * - AMO or SC whose write completed (EXOKAY, or OKAY on a plain write)
       before the rollback
     - Kept in the replay buffer and returned on re-execution without a
       second AXI access.
   * - LR whose read completed before the rollback
     - Kept in the replay buffer and returned on re-execution without a
       second AXI read. It sets no reservation (section 6.3).
   * - AMO or SC whose write never issued or was refused
     - Memory is unchanged. The access is abandoned and issued again when it
       is re-executed.
   * - Re-executed drain-point access that differs from its replay entry
     - Mismatch, cause 5
   * - Write error response while a mismatch is being handled
     - Logged. In the lockstep modes it escalates, and the escalation ends
       the rollback.
   * - Mismatch reported while a rollback is in progress
     - Joins that rollback
   * - Mismatch during a lockstep exit in mode 2
     - Rollback. ``halt_drain`` falls, and the exit starts again from its
       draining halt after the resume.
   * - MODE write during a rollback
     - Accepted when no mode change is pending. The change starts after the
       resume.
   * - Halt or invalidate acknowledge missing during a rollback
     - Escalation with cause 11 after ACK_TIMEOUT counted cycles
       (section 3.6)
   * - Uncorrectable ECC error in an undo word or shadow entry during the
       restore
     - Escalation. The word is written to neither core.
   * - Mismatch while undo banks are waking from retention
     - The restore waits for the wake, which is overlapped with the source
       selection. No undo word is lost.

9.3 Interrupts
--------------

An interrupt is delivered to both cores at the same retirement count. The
rules below make this hold.

* A boundary is placed before an interrupt's trap record when a checkpoint
  slot is free.
* An interrupt line that changes in the cycle a boundary is placed reaches the
  trailing core SKEW cycles after the leading core, like every other input, so
  both cores take it on the same instruction.
* After a resume, while the replay buffer holds an entry for an access not yet
  re-executed, bits [3:0] of both cores' ``irq_o`` are held at 0. The hold
  ends six cycles after the leading core's last record of that access's
  instruction, and SKEW cycles later for the trailing core. A handler's own
  device accesses therefore never come before the replayed one.

9.4 Registers and Mode Changes
------------------------------

The outcomes for register writes that meet a mode change or traffic are given
in the table.

.. list-table:: Register writes
   :header-rows: 1
   :widths: 38 62

   * - Meeting
     - Outcome
   * - MODE or SKEW write while STATUS.MODE_BUSY is set
     - Refused with PSLVERR, no effect
   * - Policy threshold write
     - Sampled one cycle before the next decision. D and St apply from the
       next epoch opened, the store age limit from the next epoch's first
       store (section 5.9).
   * - Device range write while accesses run
     - Takes effect at once. Software must change a range only while no
       access to it is in flight.
   * - Mode change with stores retired but not yet presented
     - The draining halt makes both cores present them, and the last epoch is
       closed, verified and drained before the switch.
   * - Lockstep exit with the trailing core's stores not yet presented
     - The trailing core's halt is delayed by SKEW, so it presents the same
       stores and they are compared before the switch.
   * - CTRL.START written again
     - Ignored
   * - CTRL.ERR_CLR while an error is reported
     - The clear takes effect in the first access cycle of the write. An error
       reported in either access cycle is logged and counted as the first
       error after the clear. One reported in the setup cycle is cleared.
   * - CTRL.BUSERR_CLR while a write error arrives
     - STATUS.BUS_ERR is cleared in the first access cycle of the write. A
       write error whose B handshake is no more than two cycles before that
       cycle, or later, leaves it set.

10 Rollback Sequence at the Ports
=================================

A rollback in mode 2 appears at the ports in the order below. Times are from
detection, the cycle in which the mismatch is registered.

1. In the cycle after detection ``halt_req`` rises to the leading core with
   ``halt_drain`` clear, and SKEW cycles later to the trailing core. From that
   cycle no leading-core request is passed on, a request taken earlier but
   still queued included, and no response is delivered to either core.
   ``dreq_ready_o`` and ``freq_ready_o`` of the leading core are low until
   its ``halt_ack_i``, and from then on a request it still presents is
   taken and discarded. From the detection cycle a fetch or normal load
   whose AR has not been presented is dropped. No device load or atomic read
   starts on AXI after the detection cycle, and an atomic whose read was on
   AXI before detection runs to its end, its exclusive write and any
   repeated read included. An AR already presented completes (section 9.2).
2. The block waits for both ``halt_ack_i``, for every outstanding AXI read of
   set 0 and for an issued device load or atomic. Verified stores keep
   draining. The wait also lasts at least 10 cycles and ends no earlier than
   7 cycles after the leading core's last retirement record, so that every
   record taken before the halt is accounted for. In the next cycle the
   unverified stores are dropped from the tail of the store buffer and the
   restore starts, at least 12 cycles after detection and 8 cycles after the
   last retirement record. The restore target is taken two cycles after
   detection, once verification has stopped (section 5.8).
3. Every shadow entry is written to both cores in parallel, two per cycle,
   with ``dest`` and ``idx`` as in section 3.6: 31 integer, 32 FP and 32 CSR
   writes, each with its value at the target boundary. A pair whose saved
   values sit in one undo RAM takes two cycles. The order of the writes is
   free. minstret and mcycle are written from the block's counter mirrors
   below, the same values to both cores.
4. ``inv_req`` is given to both cores in the second cycle of writes, and
   ``pc_load`` with the target slot's start PC in the cycle after the last
   write.
5. After the last write, the ``pc_load`` pulse and both ``inv_ack_i`` pulses,
   ``halt_req`` falls for the leading core, and SKEW cycles later for the
   trailing core.

Both retirement counts are set to the target slot's start count. The policy
places a boundary after the first instruction completed after the resume.

The retirement count cannot stand for minstret, because a record with
``trap`` set also carries ``last`` and an instruction that traps does not
retire. The block therefore keeps, on the leading core's stream, two counter
mirrors that follow the privileged architecture's rules.

.. list-table:: Counter mirrors
   :header-rows: 1
   :widths: 14 86

   * - Mirror
     - Behaviour
   * - instret
     - Zero at lockstep entry. Loaded with ``wdata`` by a record that writes
       CSR 0xB02, without the writing instruction's own increment. Otherwise
       incremented by each record with ``last`` set and ``trap`` clear. Saved
       in the slot at every boundary, and written to minstret on a restore
       from the target slot.
   * - mcycle
     - Zero at lockstep entry. Incremented in every cycle in which the
       leading core is not halted. A record that writes CSR 0xB00 loads it
       with ``wdata`` four cycles after the record's cycle. At every
       boundary the slot keeps the mirror's offset against a free-running
       cycle count, and a restore writes that offset plus the free-running
       count of at most four cycles before the write, so time moves on
       across a rollback and a write in a discarded epoch is undone. The
       mirror takes the value written. The free-running count is zero, like
       the mirror, in the cycle in which the leading core is released at the
       end of the lockstep entry, so a restore to the first epoch gives the
       cycles since that release.

The shadow entries of minstret and mcycle (indices 1 and 2) are not sent on a
restore. The mirrors take their place.

The recovery time is measured from detection to the cycle in which the leading
core's first fetch request after the resume is presented, less the cycles
spent in step 2 waiting for AXI responses. It must not exceed 200 cycles. The
plan for a core that acknowledges a halt 8 cycles after its ``halt_req``,
stops retiring at the halt and fetches in the cycle after its resume is given
in the table.

.. list-table:: Recovery budget
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Cycles
   * - Detection to ``halt_req``
     - 1
   * - Both halt acknowledges, the trailing one SKEW cycles after the
       leading one, and at least the 10-cycle wait of step 2
     - 8 + SKEW, at least 10
   * - Drop of unverified stores and restore start
     - 1
   * - Restore source selection
     - 2
   * - Restore reads and decode
     - 3
   * - Restore writes, bank wake overlapped
     - 95 at most, 48 when no pair shares an undo RAM
   * - Invalidate
     - Overlapped with the writes
   * - PC load, resume and first fetch
     - 3
   * - Total
     - 115 at most for SKEW 1 and 2, 113 + SKEW for SKEW 3 and 4
