# =============================================================================
# core_model.py
# Trace-replaying RV64GC core model for the core ports
# =============================================================================
"""Cocotb model of one RV64GC core that replays a Spike trace.

API
---
``CoreModel(dut, core, trace, clk=None, device_ranges=(), name=None)``
    ``core`` is 0 or 1 (or the prefix ``"core0"``/``"core1"``). ``trace``
    comes from ``spike_trace.build_program``. ``clk`` defaults to
    ``dut.clk_i``, and the reset is ``dut.rst_ni``. ``device_ranges`` is a
    list of ``(base, limit)`` pairs, both inclusive, as programmed in the
    device range registers.

``model.start()``
    Starts the cycle loop (``cocotb.start_soon``). The model resets itself
    whenever ``rst_ni`` is low.

``model.done`` (bool) and ``await model.wait_done()``
    The last step of the trace (the store to ``tohost``) has retired and
    every store has been presented.

``model.errors``
    List of messages: load value, restore value, fetch or trap
    disagreements with the trace. A test passes only with it empty.
    ``model.check()`` raises ``AssertionError`` listing them.

``model.set_resume_count(count)``
    The retirement count the next resume restarts at (a rollback's target
    slot start count). Without it a rollback restarts at the latest step
    at or before the halt whose PC is the loaded PC and whose state and
    instret mirror are the ones restored, and another resume at the loaded
    PC searched back from the current position.

``model.set_trace(trace, index=0)``
    Switches to another program's trace, used when core 1 leaves lockstep
    for its own split-mode program.

``model.device_ranges``
    May be changed between runs, like the device range registers.

``model.loads_past_drain`` (bool, default False)
    Presents normal loads behind a device load, atomic or fence whose
    request has been taken and not yet answered, as the data port allows.
    Only loads that do not overlap the drain point's address, with no
    trap, store or unpresented drain point between, go ahead.

``model.read_errors`` (set of trace step indices)
    Loads that the testbench's memory answers with a read error although
    Spike completes them. Such a load must get ``err`` with zero data, and
    the model then retires it as Spike did, with the value derived from the
    response, so the trace stays in step. ``read_errors_seen`` lists the
    steps answered so.

``model.hold_at_halt`` (bool, default False)
    Keeps presenting a data request that was not taken when a halt without
    drain rises, and withdraws it only with ``halt_ack``. ``held_at_halt``
    counts the halts at which a request was held so.

``model.fetch_through_halt`` and ``model.data_through_halt`` (bool, default
False)
    Keep presenting a fetch or data request that was not taken when a halt
    without drain rises, through the acknowledge, until it is taken or the
    core resumes. The block takes such a request from the acknowledge on and
    discards it, so the model expects no response to it and keeps nothing
    of it. ``fetches_held`` and ``data_held`` count the halts at which a
    request was kept so, ``fetches_discarded`` and ``data_discarded`` those
    taken while halted, and ``fetches_withdrawn`` and ``data_withdrawn``
    those still presented when the core saw the resume.

``model.expected_results`` (dict of trace step index to value, default empty)
    Response data that the step's data request must get in place of
    Spike's value, for an access whose outcome the block decides
    differently from Spike, such as an SC that fails after a rollback has
    cleared its reservation. The record carries the value of the response,
    as for every load.

``model.ack_from_register`` (bool, default False)
    Drives ``halt_ack`` from a register, so that it falls one cycle after
    the core sees ``halt_req`` low, as the restore port allows. The core
    runs from that first cycle and may already present a fetch or data
    request in it with ``halt_ack`` still high.

``model.prefetch_cycles`` (set of cycle numbers)
    At each of these values of ``cycles`` the model decides, when its fetch
    port is idle and an id is free, a fetch of the first line after the
    head step's line that is neither cached nor in flight, as a next-line
    prefetcher would. The request is presented in the next cycle. Tests use
    it to have a fetch pending in a chosen cycle.

Counters: ``count`` (retirement count, records with last set, absolute as
the block sees it), ``records`` (valid records), ``cycles``, and
``stalls``: cycles per cause, keys ``dreq_ready`` (request held by ready
low), ``freq_ready``, ``wait_data`` (retirement waits for a data
response), ``wait_fetch`` (retirement waits for a line), ``store_queue``
(a store waits for one of ``STORE_QUEUE`` retired stores to transfer) and
``halted``.
``irq_log`` lists ``(cycle, value)`` changes of ``irq_o``.
``mcycle`` is the core's cycle counter: it counts every cycle in which the
core is not halted and takes the value of a record or restore write of
CSR 0xB00.
``restores`` lists one dict per resume with restore writes: ``time`` (ps),
``cycle``, ``kind`` (``"entry"`` or ``"rollback"``), ``position`` (trace
step resumed at), ``count`` (retirement count resumed at),
``halt_position`` (step the core had reached), ``halt_time``,
``minstret`` and ``mcycle`` (values written) and ``pc``.
``store_log`` lists ``(time, step)`` for every store the data port took,
with the simulation time in ps.

Fault injection hooks, called with plain field dicts before packing and
returning the dict to drive: ``record_hook(lane, fields, cycle)``,
``dreq_hook(fields, cycle)``, ``freq_hook(fields, cycle)``.

Behaviour
---------
Inputs are sampled at the rising edge and outputs are driven right after
it, so every output depends only on inputs of earlier cycles. Two models
fed the same inputs skew cycles apart produce the same outputs skew cycles
apart.

Fetch uses a 4 KiB direct-mapped I-cache of 64-byte lines. It prefetches
lines of the next ``FETCH_WINDOW`` steps, stops at a line that would evict
a line an older step still needs and at an incomplete FENCE.I, and keeps
up to 4 fetches outstanding (lowest free id first). An instruction retires
only once its bytes are present and match the trace.

Retirement gives up to two records per cycle, in order. Loads, LR, AMO,
SC and fences retire when their response has arrived. A store's request is
presented no earlier than the cycle of its last record, and a store retires
only while fewer than ``STORE_QUEUE`` retired stores wait to be transferred
on the data port. Requests go out in
program order, one per cycle, so a load waits for every older store to be
presented. Device loads and the drain-point operations are presented only
when every older step has retired, and nothing younger is presented until
they retire, unless ``loads_past_drain`` lets normal loads follow them. A trapping step also holds back younger requests. Up to 8 response-bearing requests are
outstanding (lowest free id first). Response data is checked against the
register value Spike logged, and the record carries the value derived from
the response. A response with ``err`` set must match a load or store/AMO
access fault in the trace.

A halt without drain stops at an instruction boundary, abandons every
outstanding request and raises ``halt_ack`` ``HALT_ACK_DELAY`` cycles
later. A data or fetch response from the cycle after ``halt_req`` rose
until the resume is an error and is dropped. With drain, issued
drain-point requests complete and every retired store is presented first,
responses count until the cycle after ``halt_ack`` rose, and a
``halt_drain`` that falls before the acknowledge turns the halt into one
without drain. While halted, register writes are collected and, at the
resume, checked: 95 writes, each register once, never both lanes on one
register, one ``pc_load`` and one ``inv_req`` answered before the resume.
Every value is compared with the trace state at the resume position,
minstret with the instret mirror (zero at lockstep entry, then the
counter-mirror rule of the specification), and mcycle with zero at entry.
At a rollback, mcycle must not be below the core's own mcycle at the halt
(or at the restored step when the discarded steps write mcycle).
``inv_req`` clears the I-cache and pulses ``inv_ack`` ``INV_ACK_DELAY``
cycles later.
"""

from __future__ import annotations

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotb.utils import get_sim_time

from . import kun_types as kt
from .ref_model import RESTORE_WRITES, instret_mirror, mcycle_written

HALT_ACK_DELAY = 8
INV_ACK_DELAY = 4
STORE_QUEUE = 14
FETCH_WINDOW = 24
ISSUE_WINDOW = 32
ICACHE_LINES = 64
LINE = kt.LINE_BYTES

MASK64 = (1 << 64) - 1

RUNNING = 0
HALTING = 1
HALTED = 2


def _mask(size: int) -> int:
    return (1 << (8 << size)) - 1


def _sign_extend(value: int, bits: int) -> int:
    value &= (1 << bits) - 1
    if value >> (bits - 1):
        value |= MASK64 ^ ((1 << bits) - 1)
    return value


class CoreModel:
    def __init__(self, dut, core, trace, clk=None, device_ranges=(), name: str | None = None):
        prefix = core if isinstance(core, str) else f"core{core}"
        self.dut = dut
        self.prefix = prefix
        self.name = name or prefix
        self.log = dut._log
        self.clk = clk if clk is not None else dut.clk_i
        self.rst_n = dut.rst_ni
        self.trace = trace
        self.device_ranges = list(device_ranges)

        def sig(suffix):
            return getattr(dut, f"{prefix}_{suffix}")

        self.retire_i = sig("retire_i")
        self.dreq_valid_i = sig("dreq_valid_i")
        self.dreq_ready_o = sig("dreq_ready_o")
        self.dreq_i = sig("dreq_i")
        self.drsp_o = sig("drsp_o")
        self.freq_valid_i = sig("freq_valid_i")
        self.freq_ready_o = sig("freq_ready_o")
        self.freq_i = sig("freq_i")
        self.frsp_o = sig("frsp_o")
        self.restore_o = sig("restore_o")
        self.halt_ack_i = sig("halt_ack_i")
        self.inv_ack_i = sig("inv_ack_i")
        self.irq_o = sig("irq_o")

        self.record_hook = None
        self.dreq_hook = None
        self.freq_hook = None
        self.loads_past_drain = False
        self.loads_passed = 0
        self.hold_at_halt = False
        self.read_errors: set[int] = set()
        self.read_errors_seen: list[int] = []
        self.held_at_halt = 0
        self.fetch_through_halt = False
        self.data_through_halt = False
        self.fetches_held = 0
        self.fetches_discarded = 0
        self.fetches_withdrawn = 0
        self.data_held = 0
        self.data_discarded = 0
        self.data_withdrawn = 0
        self.prefetch_cycles: set[int] = set()
        self.expected_results: dict[int, int] = {}
        self.ack_from_register = False

        self.errors: list[str] = []
        self.cycles = 0
        self.records = 0
        self.stalls = {key: 0 for key in ("dreq_ready", "freq_ready", "wait_data", "wait_fetch", "store_queue",
                                          "halted")}
        self.irq_log: list[tuple[int, int]] = []
        self.restores: list[dict] = []
        self.store_log: list[tuple[int, int]] = []
        self._done_event = Event()
        self._resume_count = None
        self._resume_index = None
        self._task = None
        self._reset_state()

    # -------------------------------------------------------------------------
    # Public controls
    # -------------------------------------------------------------------------

    def start(self):
        self._drive_idle()
        self._task = cocotb.start_soon(self._run())
        return self._task

    def set_resume_count(self, count: int) -> None:
        self._resume_count = count

    def set_trace(self, trace, index: int = 0) -> None:
        self.trace = trace
        self._resume_index = index

    async def wait_done(self) -> None:
        await self._done_event.wait()

    def check(self) -> None:
        if self.errors:
            raise AssertionError(f"{self.name}: " + "; ".join(self.errors[:20]))

    @property
    def position(self) -> int:
        return self.base + self.count

    # -------------------------------------------------------------------------
    # State
    # -------------------------------------------------------------------------

    def _reset_state(self) -> None:
        self.count = 0
        self.base = 0
        self.rec_ptr = 0
        self.issue_ptr = 0
        self.done = False
        self.state = HALTING
        self.halt_drain = False
        self.ack_timer = HALT_ACK_DELAY
        self.halt_ack = 0
        self.ack_release = 0
        self.inv_timer = 0
        self.inv_ack = 0
        self.restore_writes: list[tuple[int, int, int]] = []
        self.loaded_pc = None
        self.pc_loads = 0
        self.inv_reqs = 0
        self.halt_kind = "reset"
        self.halt_position = 0
        self.halt_time = None
        self.halt_cycle = 0
        self.ack_cycle = None
        self.mcycle = 0
        self.mcycle_at_halt = 0
        self.mcycle_at_count = [0]
        self.response_gate = True
        self._mirror = None
        self._resume_index = None
        self._reported: set = set()
        self.blocked = None

        self.icache_tag = [None] * ICACHE_LINES
        self.icache_data = [b""] * ICACHE_LINES
        self.icache_err = [0] * ICACHE_LINES
        self.fetch_gen = 0
        self.fetch_out: dict[int, dict] = {}
        self.fetch_req = None
        self.fetch_kept = False

        self.data_out: dict[int, int] = {}
        self.results: dict[int, tuple[int, int]] = {}
        self.dreq = None
        self.dreq_step = None
        self.dreq_kept = False
        self.last_irq = 0

    def _drive_idle(self) -> None:
        self.retire_i.value = 0
        self.dreq_valid_i.value = 0
        self.dreq_i.value = 0
        self.freq_valid_i.value = 0
        self.freq_i.value = 0
        self.halt_ack_i.value = 0
        self.inv_ack_i.value = 0

    def _error(self, text: str) -> None:
        message = f"{self.name} cycle {self.cycles}: {text}"
        self.errors.append(message)
        self.log.error(message)

    def _step(self, count: int | None = None):
        index = self.base + (self.count if count is None else count)
        if 0 <= index < len(self.trace.steps):
            return self.trace.steps[index]
        return None

    def _is_device(self, addr: int) -> bool:
        return any(base <= addr <= limit for base, limit in self.device_ranges)

    # -------------------------------------------------------------------------
    # Cycle loop
    # -------------------------------------------------------------------------

    async def _run(self) -> None:
        while True:
            await RisingEdge(self.clk)
            if not int(self.rst_n.value):
                self._reset_state()
                self._drive_idle()
                continue
            self.cycles += 1
            self._sample()
            self._advance()

    def _sample(self) -> None:
        dreq_ready = int(self.dreq_ready_o.value)
        freq_ready = int(self.freq_ready_o.value)
        drsp = kt.DRSP.unpack(int(self.drsp_o.value))
        frsp = kt.FRSP.unpack(int(self.frsp_o.value))
        restore = kt.RESTORE.unpack(int(self.restore_o.value))
        irq = int(self.irq_o.value)

        if irq != self.last_irq:
            self.irq_log.append((self.cycles, irq))
            self.last_irq = irq

        # Handshakes of the requests driven in the last cycle
        if self.dreq is not None:
            if dreq_ready and self.dreq_kept:
                self._kept_taken("data")
            elif dreq_ready:
                self._dreq_accepted()
            else:
                self.stalls["dreq_ready"] += 1
        if self.fetch_req is not None:
            if freq_ready and self.fetch_kept:
                self._kept_taken("fetch")
            elif freq_ready:
                fid, addr = self.fetch_req
                self.fetch_out[fid] = {"addr": addr, "beats": [], "gen": self.fetch_gen}
                self.fetch_req = None
            else:
                self.stalls["freq_ready"] += 1

        # Responses
        accepting = self.state == RUNNING or (self.state == HALTING and self.halt_drain and not self.halt_ack)
        if self.response_gate and (drsp["valid"] or frsp["valid"]):
            self._late_response(drsp, frsp)
        else:
            if drsp["valid"]:
                self._data_response(drsp, accepting)
            if frsp["valid"]:
                self._fetch_beat(frsp, accepting)

        self._restore_port(restore)

    # -------------------------------------------------------------------------
    # Responses
    # -------------------------------------------------------------------------

    def _late_response(self, drsp: dict, frsp: dict) -> None:
        where = "while halted from reset" if self.halt_time is None else \
            f"{self.cycles - self.halt_cycle} cycles after halt_req rose"
        for name, rsp in (("data response", drsp), ("fetch beat", frsp)):
            key = ("late", name, self.halt_time)
            if rsp["valid"] and key not in self._reported:
                self._reported.add(key)
                self._error(f"{name} id {rsp['id']} delivered {where} "
                            f"({'with' if self.halt_drain else 'without'} drain, halt_ack {self.halt_ack})")

    def _data_response(self, drsp: dict, accepting: bool) -> None:
        rid = drsp["id"]
        if rid not in self.data_out:
            if accepting:
                self._error(f"data response with id {rid} that is not outstanding")
            return
        index = self.data_out.pop(rid)
        self.results[index] = (drsp["data"], drsp["err"])

    def _fetch_beat(self, frsp: dict, accepting: bool) -> None:
        fid = frsp["id"]
        entry = self.fetch_out.get(fid)
        if entry is None:
            if accepting:
                self._error(f"fetch beat with id {fid} that is not outstanding")
            return
        entry["beats"].append((frsp["data"], frsp["err"]))
        if len(entry["beats"]) == kt.FETCH_BEATS or frsp["last"]:
            if len(entry["beats"]) != kt.FETCH_BEATS or not frsp["last"]:
                self._error(f"fetch id {fid} line 0x{entry['addr']:x}: last on beat {len(entry['beats'])}")
            del self.fetch_out[fid]
            if entry["gen"] != self.fetch_gen:
                return
            data = b"".join(beat.to_bytes(8, "little") for beat, _ in entry["beats"][:8])
            errs = 0
            for number, (_, err) in enumerate(entry["beats"][:8]):
                errs |= err << number
            slot = (entry["addr"] // LINE) % ICACHE_LINES
            self.icache_tag[slot] = entry["addr"]
            self.icache_data[slot] = data.ljust(LINE, b"\0")
            self.icache_err[slot] = errs

    # -------------------------------------------------------------------------
    # Restore port
    # -------------------------------------------------------------------------

    def _restore_port(self, restore: dict) -> None:
        halt_req = restore["halt_req"]
        lanes = [lane for lane in restore["wr"] if lane["valid"]]
        events = restore["pc_load"] or restore["inv_req"] or lanes

        if halt_req and self.state == RUNNING:
            self.state = HALTING
            self.halt_drain = bool(restore["halt_drain"])
            self.halt_kind = "drain" if self.halt_drain else "halt"
            self.halt_position = self.position
            self.halt_time = get_sim_time("ps")
            self.halt_cycle = self.cycles
            self.mcycle_at_halt = self.mcycle
            self.ack_timer = None
            if not self.halt_drain:
                self._keep_through_halt()
            if self.dreq is not None and not self._holds_request() \
                    and (not self.halt_drain or self.dreq["op"] != kt.DOP_STORE):
                self.dreq = None
                self.dreq_step = None
                self.issue_ptr = min(self.issue_ptr, self.count)
            if not self.halt_drain:
                self._abandon()
                self.response_gate = True
        elif halt_req and self.state == HALTING and self.halt_drain and not restore["halt_drain"] \
                and not self.halt_ack:
            # A mismatch during a draining halt: stop at once
            self.halt_drain = False
            self.halt_kind = "halt"
            if self.dreq is not None:
                self.dreq = None
                self.dreq_step = None
            self._abandon()

        if events and not halt_req:
            self._error("restore write, pc_load or inv_req in a cycle with halt_req low")
        elif self.state == HALTED and self.halt_ack:
            if len(lanes) == 2 and (lanes[0]["dest"], lanes[0]["idx"]) == (lanes[1]["dest"], lanes[1]["idx"]):
                self._error(f"both restore lanes write dest {lanes[0]['dest']} index 0x{lanes[0]['idx']:x} "
                            f"in one cycle")
            for lane in lanes:
                self.restore_writes.append((lane["dest"], lane["idx"], lane["data"]))
            if restore["pc_load"]:
                self.loaded_pc = restore["pc"]
                self.pc_loads += 1
            if restore["inv_req"]:
                self._invalidate()
                self.inv_timer = INV_ACK_DELAY
                self.inv_reqs += 1
        elif events:
            self._error("restore write, pc_load or inv_req while the core is not halted and acknowledged")

        if not halt_req and self.state == HALTED:
            self._resume()
        elif not halt_req and self.state == HALTING:
            self._error("halt_req fell before halt_ack")
            self._resume()


    def _abandon(self) -> None:
        # The step whose records are part way out keeps its result, so it
        # can finish at the instruction boundary.
        kept = {self.count: self.results[self.count]} if self.rec_ptr and self.count in self.results else {}
        self.data_out.clear()
        self.results = kept
        self.fetch_out.clear()
        if not self.fetch_kept:
            self.fetch_req = None
        if self.dreq is not None and self.dreq["op"] != kt.DOP_STORE and not self._holds_request():
            self.dreq = None
            self.dreq_step = None
        self.issue_ptr = min(self.issue_ptr, self.count)

    def _holds_request(self) -> bool:
        if self.dreq_kept:
            return True
        return self.hold_at_halt and self.state == HALTING and not self.halt_drain

    def _keep_through_halt(self) -> None:
        """Marks the requests that stay presented through a halt without
        drain until they are taken or the core resumes."""
        if self.fetch_through_halt and self.fetch_req is not None:
            self.fetch_kept = True
            self.fetches_held += 1
        if self.data_through_halt and self.dreq is not None:
            self.dreq_kept = True
            self.data_held += 1

    def _kept_taken(self, kind: str) -> None:
        """A request kept through a halt was taken. The block discards it, so
        it is neither outstanding nor a transferred store."""
        where = f"halted, in cycle {self.cycles - self.ack_cycle} of halt_ack high" \
            if self.state == HALTED else "halting, before halt_ack"
        if kind == "fetch":
            fid, addr = self.fetch_req
            self.fetches_discarded += 1
            self.log.info(f"{self.name} cycle {self.cycles}: kept fetch id {fid} line 0x{addr:x} "
                          f"taken while {where}")
            self.fetch_req = None
            self.fetch_kept = False
        else:
            self.data_discarded += 1
            self.log.info(f"{self.name} cycle {self.cycles}: kept data request of count "
                          f"{self.dreq_step} (op {self.dreq['op']}) taken while {where}")
            self.dreq = None
            self.dreq_step = None
            self.dreq_kept = False

    def _invalidate(self) -> None:
        self.icache_tag = [None] * ICACHE_LINES
        self.icache_err = [0] * ICACHE_LINES
        self.fetch_gen += 1

    def _resume(self) -> None:
        rollback = self.halt_kind == "halt"
        entry = bool(self.restore_writes) and not rollback
        if rollback and not self.restore_writes:
            self._error("resumed after a halt without drain with no restore writes")
        if self.inv_timer:
            self._error("halt_req fell before the inv_ack pulse")
        self.state = RUNNING
        self.halt_ack = int(self.ack_from_register)
        self.ack_release = 2 if self.ack_from_register else 0
        self.ack_timer = None
        self.response_gate = False

        if self._resume_index is not None:
            position = self._resume_index
        elif self._resume_count is not None:
            position = self.base + self._resume_count
        elif rollback:
            position = self._rollback_position()
        elif self.loaded_pc is not None and self.trace.pc_at(self.position) != self.loaded_pc:
            position = self.trace.find_index(self.loaded_pc, self.position)
            if position is None:
                self._error(f"resume PC 0x{self.loaded_pc:x} is not in the trace")
                position = self.position
        else:
            position = self.position
        if self._resume_count is not None:
            count = self._resume_count
        elif rollback:
            count = position - self.base
        elif entry:
            count = 0
        else:
            count = self.count
        self.count = count
        self.base = position - count

        if self.loaded_pc is not None and self.trace.pc_at(position) != self.loaded_pc:
            self._error(
                f"resume PC 0x{self.loaded_pc:x} but trace step {position} is at 0x{self.trace.pc_at(position):x}"
            )
        if self.restore_writes:
            self._check_restore(position, rollback)
        if rollback and self.count < len(self.mcycle_at_count):
            self.mcycle_at_count[self.count:] = [self.mcycle]
        else:
            self.mcycle_at_count = [None] * self.count + [self.mcycle]

        self._resume_count = None
        self._resume_index = None
        self.loaded_pc = None
        self.restore_writes = []
        self.pc_loads = 0
        self.inv_reqs = 0
        self.halt_kind = None
        self.rec_ptr = 0
        self.issue_ptr = self.count
        self.data_out.clear()
        self.results.clear()
        self.fetch_out.clear()
        if self.fetch_kept:
            self.fetches_withdrawn += 1
        if self.dreq_kept:
            self.data_withdrawn += 1
        self.fetch_kept = False
        self.dreq_kept = False
        self.fetch_req = None
        self.dreq = None
        self.dreq_step = None
        self.done = self.position >= len(self.trace.steps)

    def _instret(self) -> list:
        if self._mirror is None or self._mirror[0] != self.base:
            self._mirror = (self.base, instret_mirror(self.trace, max(self.base, 0)))
        return self._mirror[1]

    def _state_differences(self, position: int, written: dict) -> int:
        differences = 0
        for (dest, idx), data in written.items():
            if dest == kt.DEST_CSR and idx in (kt.CSR_MCYCLE, kt.CSR_MINSTRET):
                continue
            if self.trace.value_at(position, dest, idx) != data:
                differences += 1
        return differences

    def _rollback_position(self) -> int:
        """Latest step at or before the halt with the loaded PC, the
        restored instret mirror and the restored state. Failing that, the
        one with the fewest differing registers, which the check reports."""
        written = {(dest, idx): data for dest, idx, data in self.restore_writes}
        minstret = written.get((kt.DEST_CSR, kt.CSR_MINSTRET))
        mirror = self._instret()
        first = max(self.base, 0)
        last = min(self.position, len(self.trace.steps))
        if self.loaded_pc is None:
            self._error("rollback resume without pc_load")
            return last
        candidates = [position for position in range(last, first - 1, -1)
                      if self.trace.pc_at(position) == self.loaded_pc]
        if not candidates:
            self._error(f"rollback to PC 0x{self.loaded_pc:x}, which steps {first} to {last} never reach")
            return last
        best, fewest = candidates[0], None
        preferred = [p for p in candidates if mirror[p] == minstret] or candidates
        for position in preferred[:64]:
            differences = self._state_differences(position, written)
            if differences == 0:
                return position
            if fewest is None or differences < fewest:
                best, fewest = position, differences
        return best

    def _check_restore(self, position: int, rollback: bool) -> None:
        kind = "rollback" if rollback else "entry"
        where = f"{kind} restore at step {position}"
        seen: dict[tuple[int, int], int] = {}
        written = {}
        for dest, idx, data in self.restore_writes:
            seen[(dest, idx)] = seen.get((dest, idx), 0) + 1
            written[(dest, idx)] = data
        if len(self.restore_writes) != RESTORE_WRITES:
            self._error(f"{where}: {len(self.restore_writes)} register writes, expected {RESTORE_WRITES}")
        twice = [f"{d}:0x{i:x} x{n}" for (d, i), n in seen.items() if n > 1]
        if twice:
            self._error(f"{where}: registers written more than once ({', '.join(twice[:8])})")
        if self.pc_loads != 1 or self.inv_reqs != 1:
            self._error(f"{where}: {self.pc_loads} pc_load and {self.inv_reqs} inv_req pulses, expected one each")

        mirror = self._instret()
        for (dest, idx), data in written.items():
            if dest == kt.DEST_CSR and idx == kt.CSR_MCYCLE:
                continue
            if dest == kt.DEST_CSR and idx == kt.CSR_MINSTRET:
                expected = mirror[position] if rollback and 0 <= position < len(mirror) else 0
                if expected != data:
                    self._error(f"{where}: minstret written 0x{data:x}, the instret mirror has 0x{expected:x}")
                continue
            expected = self.trace.value_at(position, dest, idx)
            if expected is None:
                self._error(f"restore write to dest {dest} index 0x{idx:x}, which the shadow does not hold")
            elif expected != data:
                self._error(f"{where}: dest {dest} index 0x{idx:x} written 0x{data:x}, Spike has 0x{expected:x}")
        missing = [key for key in self.trace.initial if key not in seen]
        if missing:
            shown = ", ".join(f"{d}:0x{i:x}" for d, i in missing[:8])
            self._error(f"{where} left {len(missing)} entries unwritten ({shown})")

        mcycle = written.get((kt.DEST_CSR, kt.CSR_MCYCLE))
        if mcycle is not None:
            self._check_mcycle(where, position, mcycle, rollback)
            self.mcycle = mcycle
        self.restores.append({
            "time": get_sim_time("ps"),
            "cycle": self.cycles,
            "kind": kind,
            "position": position,
            "count": self.count,
            "halt_position": self.halt_position,
            "halt_time": self.halt_time,
            "minstret": written.get((kt.DEST_CSR, kt.CSR_MINSTRET)),
            "mcycle": mcycle,
            "pc": self.loaded_pc,
        })

    def _check_mcycle(self, where: str, position: int, value: int, rollback: bool) -> None:
        if not rollback:
            if value:
                self._error(f"{where}: mcycle written 0x{value:x}, the entry value is 0")
            return
        discarded = mcycle_written(self.trace, position, self.halt_position)
        if not discarded:
            floor, text = self.mcycle_at_halt, "at the halt"
        elif self.count < len(self.mcycle_at_count) and self.mcycle_at_count[self.count] is not None:
            floor, text = self.mcycle_at_count[self.count], f"at step {position}"
        else:
            return
        if value < floor:
            self._error(f"{where}: mcycle written {value}, below the core's mcycle {floor} {text}, "
                        f"so it moves backwards")

    # -------------------------------------------------------------------------
    # Next cycle
    # -------------------------------------------------------------------------

    def _advance(self) -> None:
        lanes = self._retire()
        self._halt_progress()
        self._next_dreq()
        self._next_fetch()
        self._drive(lanes)

    def _halt_progress(self) -> None:
        # Registered acknowledge: still high in the first running cycle
        if self.ack_release:
            self.ack_release -= 1
            if not self.ack_release:
                self.halt_ack = 0
        if self.state != HALTED:
            self.mcycle = (self.mcycle + 1) & MASK64
        elif self.halt_ack and self.halt_drain:
            self.response_gate = True
        if self.state == HALTED:
            self.stalls["halted"] += 1
            if self.inv_timer:
                self.inv_timer -= 1
                self.inv_ack = int(self.inv_timer == 0)
            else:
                self.inv_ack = 0
            return
        self.inv_ack = 0
        if self.state != HALTING:
            return
        self.stalls["halted"] += 1
        if self.ack_timer is None:
            quiet = self.rec_ptr == 0 and (self.dreq is None or self._holds_request())
            if self.halt_drain:
                quiet = quiet and not self._store_waiting() and not self._drain_pending()
            if quiet:
                self.ack_timer = HALT_ACK_DELAY
                self._abandon()
            return
        self.ack_timer -= 1
        if self.ack_timer <= 0:
            if self.dreq is not None and self._holds_request() and not self.dreq_kept:
                self.held_at_halt += 1
                self.dreq = None
                self.dreq_step = None
                self.issue_ptr = min(self.issue_ptr, self.count)
            self.state = HALTED
            self.halt_ack = 1
            self.ack_cycle = self.cycles

    def _store_waiting(self) -> bool:
        """A retired store has not been presented yet."""
        return self._stores_waiting(1) > 0

    def _stores_waiting(self, limit: int) -> int:
        """Retired stores not yet transferred on the data port, counted up
        to limit."""
        waiting = 0
        for count in range(self.issue_ptr, self.count):
            step = self._step(count)
            if step is not None and step.access is not None and step.access.op == kt.DOP_STORE and step.trap is None:
                waiting += 1
                if waiting == limit:
                    break
        return waiting

    def _drain_pending(self) -> bool:
        """The head step's device load, atomic or fence has been issued."""
        step = self._step()
        if step is None or step.access is None:
            return False
        if not (step.access.is_drain or self._is_device(step.access.addr)):
            return False
        return self.count in self.data_out.values() or self.count in self.results

    # -------------------------------------------------------------------------
    # Retirement
    # -------------------------------------------------------------------------

    def _retire(self) -> list:
        lanes = []
        self.blocked = None
        while len(lanes) < kt.NUM_LANES:
            step = self._step()
            if step is None:
                break
            if self.rec_ptr == 0:
                if self.state == HALTED:
                    break
                if self.state == HALTING and not (self.halt_drain and self._drain_pending()):
                    break
                if not self._ready_to_retire(step):
                    break
            record = self._record(step, step.records[self.rec_ptr])
            lanes.append(record)
            self.rec_ptr += 1
            if self.rec_ptr == len(step.records):
                self._complete(step)
        self.records += len(lanes)
        if not lanes and self.state == RUNNING and self.blocked:
            self.stalls[self.blocked] += 1
        return lanes

    def _ready_to_retire(self, step) -> bool:
        if not self._fetched(step):
            self.blocked = "wait_fetch"
            return False
        access = step.access
        if access is not None and access.op != kt.DOP_STORE:
            if self.count not in self.results:
                self.blocked = "wait_data"
                return False
        elif access is not None and step.trap is None and self._stores_waiting(STORE_QUEUE) == STORE_QUEUE:
            self.blocked = "store_queue"
            return False
        return True

    def _fetched(self, step) -> bool:
        """Instruction bytes present, compared with the trace."""
        length = step.length if step.insn else 2
        data = bytearray()
        for offset in range(length):
            addr = step.pc + offset
            slot = (addr // LINE) % ICACHE_LINES
            line = addr - addr % LINE
            if self.icache_tag[slot] != line:
                return False
            beat = (addr % LINE) // 8
            if (self.icache_err[slot] >> beat) & 1:
                if not (step.trap and step.trap.code == 1 and not step.trap.intr):
                    self._fetch_fault_mismatch(step, "the fetch returned an error where Spike executes")
                return True
            data.append(self.icache_data[slot][addr % LINE])
        if step.trap and step.trap.code == 1 and not step.trap.intr:
            self._fetch_fault_mismatch(step, "Spike takes an instruction access fault but the fetch succeeded")
            return True
        fetched = int.from_bytes(bytes(data), "little")
        if step.insn and fetched != step.insn:
            self._fetch_fault_mismatch(step, f"fetched 0x{fetched:x}, Spike executed 0x{step.insn:x}")
        return True

    def _fetch_fault_mismatch(self, step, text: str) -> None:
        key = ("fetch", step.index)
        if key not in self._reported:
            self._reported.add(key)
            self._error(f"step {step.index} pc 0x{step.pc:x}: {text}")

    def _record(self, step, rec) -> dict:
        fields = rec.fields()
        access = step.access
        if access is None or access.op == kt.DOP_STORE or self.count not in self.results:
            return fields
        data, err = self.results[self.count]
        if err or rec.dest != access.dest or rec.dest_idx != access.rd or rec.dest == kt.DEST_NONE:
            return fields
        fields["wdata"] = self._extend(access, data)
        return fields

    def _extend(self, access, data: int) -> int:
        bits = 8 << access.size
        data &= _mask(access.size)
        if access.op == kt.DOP_SC:
            return data
        if access.fp:
            return data if bits == 64 else data | (MASK64 ^ ((1 << bits) - 1))
        if access.signed and bits < 64:
            return _sign_extend(data, bits)
        return data

    def _complete(self, step) -> None:
        access = step.access
        if access is not None and access.op != kt.DOP_STORE:
            data, err = self.results.pop(self.count)
            self._check_response(step, access, data, err)
            if access.op == kt.DOP_FENCE_I and not err:
                self._invalidate()
        for rec in step.records:
            if rec.dest == kt.DEST_CSR and rec.dest_idx == kt.CSR_MCYCLE:
                self.mcycle = rec.wdata
        self.count += 1
        del self.mcycle_at_count[self.count:]
        self.mcycle_at_count.append(self.mcycle)
        self.rec_ptr = 0
        if self.position >= len(self.trace.steps):
            self._check_done()

    def _check_response(self, step, access, data: int, err: int) -> None:
        where = f"step {step.index} pc 0x{step.pc:x}"
        if err and data:
            self._error(f"{where}: response err set with data 0x{data:x}, data must be zero")
        if step.index in self.read_errors:
            if not err:
                self._error(f"{where}: the memory answered the load at 0x{access.addr:x} with a "
                            f"read error, the response has no err")
            self.read_errors_seen.append(step.index)
            return
        if err:
            if not access.faults:
                self._error(f"{where}: response err set, Spike completes the access at 0x{access.addr:x}")
            return
        if access.faults:
            self._error(f"{where}: Spike takes an access fault at 0x{access.addr:x}, the response has no err")
            return
        if data >> (8 << access.size):
            self._error(f"{where}: response data 0x{data:x} is not zero-extended")
        if access.op in (kt.DOP_FENCE, kt.DOP_FENCE_I):
            if data:
                self._error(f"{where}: fence answered with data 0x{data:x}")
            return
        expected = self.expected_results.get(step.index, access.expected)
        if expected is None:
            return
        value = self._extend(access, data)
        if access.op != kt.DOP_SC:
            mask = _mask(access.size)
            value &= mask
            expected &= mask
        if value != expected:
            source = "expected" if step.index in self.expected_results else "Spike has"
            self._error(
                f"{where}: {('load', 'store', 'AMO', 'LR', 'SC')[min(access.op, 4)]} at 0x{access.addr:x} "
                f"returned 0x{value:x}, {source} 0x{expected:x}"
            )

    def _check_done(self) -> None:
        if not self.done and self.dreq is None and self.issue_ptr >= self.count:
            self.done = True
            self._done_event.set()

    # -------------------------------------------------------------------------
    # Data requests
    # -------------------------------------------------------------------------

    def _dreq_accepted(self) -> None:
        fields = self.dreq
        count = self.dreq_step
        if fields["op"] != kt.DOP_STORE:
            self.data_out[fields["id"]] = count
        else:
            self.store_log.append((get_sim_time("ps"), self.base + count))
        self.dreq = None
        self.dreq_step = None
        self.issue_ptr = count + 1
        if self.position >= len(self.trace.steps):
            self._check_done()

    def _next_dreq(self) -> None:
        if self.dreq is not None:
            return
        if self.state == HALTED:
            return
        while self.issue_ptr < self.count + ISSUE_WINDOW:
            step = self._step(self.issue_ptr)
            if step is None:
                return
            access = step.access
            if access is None:
                if self.issue_ptr < self.count:
                    self.issue_ptr += 1
                    continue
                if step.trap is not None or not self._line_present(step):
                    return
                self.issue_ptr += 1
                continue
            break
        else:
            return
        count = self.issue_ptr
        for older in range(self.count, count):
            older_step = self._step(older)
            if self._orders_younger(older_step) and not self._may_pass(older_step, older, access):
                return

        if self.state == HALTING:
            # Only a draining halt presents retired stores
            if not self.halt_drain or access.op != kt.DOP_STORE or count >= self.count:
                return
        if not self._line_present(step):
            return

        if access.op == kt.DOP_STORE:
            if count >= self.count:
                return
        else:
            drain = access.is_drain or self._is_device(access.addr)
            if drain and (count != self.count or self.rec_ptr):
                return
            if len(self.data_out) >= kt.MAX_LOADS:
                return
        self._present(step, access, count)

    def _orders_younger(self, step) -> bool:
        """Younger requests wait until this step retires.

        A trap redirects the stream, and a load issued under an incomplete
        atomic, fence or device load could read data from before it.
        """
        if step is None:
            return False
        if step.trap is not None:
            return True
        access = step.access
        return access is not None and (access.is_drain or (access.op == kt.DOP_LOAD and self._is_device(access.addr)))

    def _may_pass(self, older, older_count: int, access) -> bool:
        """A normal load may follow a drain point that is already on the
        port. It must not touch the drain point's bytes, because an atomic
        or SC would change them and the model cannot replay the load."""
        if not self.loads_past_drain or older.trap is not None or access.op != kt.DOP_LOAD:
            return False
        if self._is_device(access.addr):
            return False
        if older_count not in self.data_out.values() and older_count not in self.results:
            return False
        drain = older.access
        if drain.op in (kt.DOP_FENCE, kt.DOP_FENCE_I):
            return True
        first, last = drain.addr, drain.addr + (1 << drain.size)
        return access.addr + (1 << access.size) <= first or access.addr >= last

    def _line_present(self, step) -> bool:
        for addr in (step.pc, step.pc + max(step.length, 2) - 1):
            slot = (addr // LINE) % ICACHE_LINES
            if self.icache_tag[slot] != addr - addr % LINE:
                return False
        return True

    def _present(self, step, access, count: int) -> None:
        fields = {
            "op": access.op,
            "id": 0,
            "addr": 0,
            "size": 0,
            "data": 0,
            "amo": 0,
            "aq": 0,
            "rl": 0,
            "pred": 0,
            "succ": 0,
            "pc": step.pc,
        }
        if access.op in (kt.DOP_LOAD, kt.DOP_STORE, kt.DOP_AMO, kt.DOP_LR, kt.DOP_SC):
            fields["addr"] = access.addr & ((1 << kt.PADDR_W) - 1)
            fields["size"] = access.size
        if access.op in (kt.DOP_STORE, kt.DOP_AMO, kt.DOP_SC):
            fields["data"] = access.data & _mask(access.size)
        if access.op == kt.DOP_AMO:
            fields["amo"] = access.amo
        if access.op in (kt.DOP_AMO, kt.DOP_LR, kt.DOP_SC):
            fields["aq"] = access.aq
            fields["rl"] = access.rl
        if access.op == kt.DOP_FENCE:
            fields["pred"] = access.pred
            fields["succ"] = access.succ
        if access.op != kt.DOP_STORE:
            used = set(self.data_out)
            fields["id"] = next(i for i in range(kt.MAX_LOADS) if i not in used)
        if any(self._orders_younger(self._step(older)) for older in range(self.count, count)):
            self.loads_passed += 1
        self.dreq = fields
        self.dreq_step = count

    # -------------------------------------------------------------------------
    # Fetch
    # -------------------------------------------------------------------------

    def _next_fetch(self) -> None:
        if self.fetch_req is not None or self.state != RUNNING:
            return
        if len(self.fetch_out) >= kt.MAX_FETCHES:
            return
        self._demand_fetch()
        if self.fetch_req is None and self.cycles in self.prefetch_cycles:
            self._prefetch()

    def _prefetch(self) -> None:
        step = self._step()
        if step is None:
            return
        in_flight = {entry["addr"] for entry in self.fetch_out.values()}
        line = step.pc - step.pc % LINE
        for _ in range(FETCH_WINDOW):
            line += LINE
            slot = (line // LINE) % ICACHE_LINES
            if self.icache_tag[slot] == line or line in in_flight:
                continue
            used = set(self.fetch_out)
            fid = next(i for i in range(kt.MAX_FETCHES) if i not in used)
            self.fetch_req = (fid, line)
            return

    def _demand_fetch(self) -> None:
        in_flight = {entry["addr"] for entry in self.fetch_out.values() if entry["gen"] == self.fetch_gen}
        claimed: dict[int, int] = {}
        for offset in range(FETCH_WINDOW):
            step = self._step(self.count + offset)
            if step is None:
                return
            lines = []
            for addr in (step.pc, step.pc + max(step.length, 2) - 1):
                line = addr - addr % LINE
                if line not in lines:
                    lines.append(line)
            for line in lines:
                slot = (line // LINE) % ICACHE_LINES
                if claimed.setdefault(slot, line) != line:
                    return
                if self.icache_tag[slot] == line or line in in_flight:
                    continue
                used = set(self.fetch_out)
                fid = next(i for i in range(kt.MAX_FETCHES) if i not in used)
                self.fetch_req = (fid, line)
                return
            if step.trap is not None:
                return
            if step.access is not None and step.access.op == kt.DOP_FENCE_I:
                return

    # -------------------------------------------------------------------------
    # Outputs
    # -------------------------------------------------------------------------

    def _drive(self, lanes: list) -> None:
        lane_fields = []
        for number in range(kt.NUM_LANES):
            fields = lanes[number] if number < len(lanes) else {}
            if self.record_hook is not None:
                fields = self.record_hook(number, dict(fields), self.cycles)
            lane_fields.append(fields)
        self.retire_i.value = kt.RETIRE_LANES.pack(lane_fields)

        if self.dreq is not None:
            fields = self.dreq
            if self.dreq_hook is not None:
                fields = self.dreq_hook(dict(fields), self.cycles)
            self.dreq_valid_i.value = 1
            self.dreq_i.value = kt.DREQ.pack(fields)
        else:
            self.dreq_valid_i.value = 0
            self.dreq_i.value = 0

        if self.fetch_req is not None:
            fields = {"id": self.fetch_req[0], "addr": self.fetch_req[1] & ((1 << kt.PADDR_W) - 1)}
            if self.freq_hook is not None:
                fields = self.freq_hook(dict(fields), self.cycles)
            self.freq_valid_i.value = 1
            self.freq_i.value = kt.FREQ.pack(fields)
        else:
            self.freq_valid_i.value = 0
            self.freq_i.value = 0

        self.halt_ack_i.value = self.halt_ack
        self.inv_ack_i.value = self.inv_ack
