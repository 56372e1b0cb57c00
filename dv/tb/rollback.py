# =============================================================================
# rollback.py
# Rollback monitor, store invariants and one-shot faults
# =============================================================================
"""Checks of lockstep with rollback (mode 2) at the top-level ports.

API
---
``RollbackMonitor(dut, skew)`` and ``monitor.start()``
    Samples both restore ports, the leading core's fetch port and AXI set 0
    every cycle. ``monitor.rollbacks`` holds one ``Rollback`` per halt
    without drain of the leading core, ``monitor.errors`` what broke the
    sequence of the specification's Rollback Sequence at the Ports, and
    ``monitor.latencies()`` the recovery time of each rollback that
    resumed and fetched.

``monitor.errors_after()``
    Every sequence, traffic and recovery-time failure, after the run.

``store_errors(stores, monitor, models, observed, complete)``
    The store invariants across any number of rollbacks, from the AXI
    writes, the times of their AW handshakes and the store logs of the core
    models.

``invariant_errors(trace, monitor, models, write_log, complete)``
    Both of the above for one program on AXI set 0, for any mode 2 run
    with a ``RollbackMonitor`` and the two core models.

``target_errors(rollback_restores, fault_step, drains)``
    Restore targets against the fault and the drain points that completed.

``OneShot(model, now)``
    A fault on what one core model drives, fired once, so the instruction is
    healthy when it is executed again after the rollback.
"""

from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from . import kun_types as kt
from .lockstep import (RESTORE_DRAIN, RESTORE_EVENTS, RESTORE_HALT, _fmt, axi_store_beats,
                       compare_stream, plain_stores)

# -----------------------------------------------------------------------------
# Specification values
# -----------------------------------------------------------------------------

ERR_REPLAY = 5
SRC_IO = 5

RECOVERY_LIMIT = 200
HALT_AFTER_DETECTION = 1
ATOMIC_ID = 0b1000
RSP_VALID = 68

# Bits of kun_restore_t other than halt_req and halt_drain
RESTORE_TRAFFIC = (1 << 224) - 1


# -----------------------------------------------------------------------------
# Rollback sequence at the ports
# -----------------------------------------------------------------------------


@dataclass
class Rollback:
    """One halt without drain of the leading core, in monitor cycles."""
    halt_cycle: int
    halt_time: int
    trail_halt_cycle: int = None
    writes: int = 0
    pc: int = None
    first_event_cycle: int = None
    last_event_cycle: int = None
    inv_ack_cycles: list = field(default_factory=lambda: [[], []])
    resume_cycles: list = field(default_factory=lambda: [None, None])
    resume_time: int = None
    first_fetch_cycle: int = None
    first_fetch_addr: int = None
    axi_wait: int = 0
    atomic_open: bool = False
    write_cycles: list = field(default_factory=list)
    pc_load_cycles: list = field(default_factory=list)
    inv_req_cycles: list = field(default_factory=list)
    breaches: list = field(default_factory=list)
    acknowledged: bool = False

    @property
    def detection_bound(self):
        """Detection cycle: halt_req rises HALT_AFTER_DETECTION cycles after
        it."""
        return self.halt_cycle - HALT_AFTER_DETECTION

    @property
    def latency(self):
        if self.first_fetch_cycle is None:
            return None
        return self.first_fetch_cycle - self.detection_bound - self.axi_wait


class RollbackMonitor:
    """Follows every halt without drain of the leading core.

    For each it records the restore traffic of both cores, the acknowledges,
    the resumes, the leading core's first fetch request after the resume,
    and the cycles before the first restore event in which AXI set 0 owes a
    read or an atomic's write response. It checks the sequence as it goes:
    the trailing core halted and resumed SKEW cycles after the leading one,
    identical restore traffic on both cores in the same cycles, from the
    leading core's halt no response to either core until its own resume, the
    leading core's ready outputs low until its acknowledge, no new AXI read
    other than a normal load's until the resume, one inv_req during the writes, pc_load in the
    cycle after the last write, the resume after both inv_ack pulses, and a
    first fetch at the restored PC's line.
    """

    def __init__(self, dut, skew):
        self.dut = dut
        self.skew = skew
        self.cycle = 0
        self.rollbacks: list[Rollback] = []
        self.errors: list[str] = []
        self.traffic = ([], [])
        self.aw_stores: list[tuple[int, int]] = []
        self.reads_open = 0
        self.atomic_reads_open = 0
        self.atomic_writes_open = 0
        self.time = lambda: get_sim_time("ps")
        self.origin = None
        self.latest = None
        self._previous_halt = [1, 1]
        self._arvalid = {"m0f": 0, "m0d": 0}
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())

    def _error(self, text):
        if len(self.errors) < 24:
            self.errors.append(f"cycle {self.cycle}: {text}")

    def _handles(self):
        dut = self.dut
        self.ports = []
        for core in range(2):
            prefix = f"core{core}_"
            self.ports.append({name: getattr(dut, prefix + name) for name in (
                "restore_o", "halt_ack_i", "inv_ack_i", "freq_valid_i", "freq_i", "drsp_o",
                "frsp_o", "dreq_ready_o", "freq_ready_o")})
        self.axi = {name: getattr(dut, name) for name in (
            "m0f_axi_arvalid_o", "m0f_axi_arready_i", "m0f_axi_rvalid_i", "m0f_axi_rready_o",
            "m0f_axi_rlast_i", "m0d_axi_arvalid_o", "m0d_axi_arready_i", "m0d_axi_arid_o",
            "m0d_axi_rvalid_i", "m0d_axi_rready_o", "m0d_axi_rlast_i", "m0d_axi_rid_i",
            "m0d_axi_awvalid_o",
            "m0d_axi_awready_i", "m0d_axi_awid_o", "m0d_axi_awlen_o", "m0d_axi_bvalid_i",
            "m0d_axi_bready_o", "m0d_axi_bid_i")}

    def _value(self, name):
        return int(self.axi[name].value)

    @property
    def open(self):
        """The rollback whose leading core has not resumed yet."""
        if self.rollbacks and self.rollbacks[-1].resume_cycles[0] is None:
            return self.rollbacks[-1]
        return None

    async def _run(self):
        self._handles()
        while True:
            await RisingEdge(self.dut.clk_i)
            if not int(self.dut.rst_ni.value):
                self._previous_halt = [1, 1]
                self.reads_open = self.atomic_reads_open = self.atomic_writes_open = 0
                continue
            self.sample()

    def sample(self):
        """One cycle, sampled at its rising edge."""
        self.cycle += 1
        self.latest = (self.cycle, self.time())
        if self.origin is None:
            self.origin = self.latest
        self._axi()
        restores = [int(self.ports[core]["restore_o"].value) for core in range(2)]
        for core in range(2):
            self._core(core, restores[core])
        self._fetch()

    # AXI set 0: owed responses and new reads
    def _axi(self):
        current = self.open
        if current is not None and current.first_event_cycle is None \
                and (self.reads_open or self.atomic_writes_open):
            current.axi_wait += 1

        for master in ("m0f", "m0d"):
            valid = self._value(f"{master}_axi_arvalid_o")
            ready = self._value(f"{master}_axi_arready_i")
            ident = self._value("m0d_axi_arid_o") if master == "m0d" else 0
            # No read may reach AR after detection, normal loads included
            # (Lockstep, Rollback). An atomic already on the bus at the halt
            # may still issue its next read.
            if valid and not self._arvalid[master] and current is not None \
                    and self.cycle > current.halt_cycle:
                if not (ident == ATOMIC_ID and current.atomic_open):
                    current.breaches.append(f"cycle {self.cycle}: new {master} read (ARID "
                                            f"{ident:#06b}) while the cores are halted for a "
                                            f"rollback (halt_req rose at cycle {current.halt_cycle})")
            if valid and ready:
                self.reads_open += 1
                self.atomic_reads_open += ident == ATOMIC_ID
            self._arvalid[master] = valid and not ready
            if self._value(f"{master}_axi_rvalid_i") and self._value(f"{master}_axi_rready_o") \
                    and self._value(f"{master}_axi_rlast_i"):
                self.reads_open = max(0, self.reads_open - 1)
                if master == "m0d" and self._value("m0d_axi_rid_i") == ATOMIC_ID:
                    self.atomic_reads_open = max(0, self.atomic_reads_open - 1)

        if self._value("m0d_axi_awvalid_o") and self._value("m0d_axi_awready_i"):
            ident = self._value("m0d_axi_awid_o")
            if ident == ATOMIC_ID:
                self.atomic_writes_open += 1
            elif ident == 0:
                time = self.time()
                self.aw_stores += [(self.cycle, time)] * (self._value("m0d_axi_awlen_o") + 1)
        if self._value("m0d_axi_bvalid_i") and self._value("m0d_axi_bready_o") \
                and self._value("m0d_axi_bid_i") == ATOMIC_ID:
            self.atomic_writes_open = max(0, self.atomic_writes_open - 1)

    # Halts, restore traffic and resumes
    def _core(self, core, restore):
        halt = restore >> RESTORE_HALT & 1
        drain = restore >> RESTORE_DRAIN & 1
        was_halt = self._previous_halt[core]
        self._previous_halt[core] = halt
        traffic = restore & RESTORE_TRAFFIC
        if restore & RESTORE_EVENTS:
            self.traffic[core].append((self.cycle, traffic))

        if core == 0 and halt and not was_halt and not drain:
            atomic = self.atomic_reads_open or self.atomic_writes_open
            self.rollbacks.append(Rollback(self.cycle, self.time(), atomic_open=bool(atomic)))
        current = self.rollbacks[-1] if self.rollbacks else None
        if current is None or current.resume_cycles[core] is not None:
            return
        self._halted_ports(core, current, halt)

        if core == 1 and halt and not was_halt:
            current.trail_halt_cycle = self.cycle
            if self.cycle != current.halt_cycle + self.skew:
                self._error(f"core1 halt_req rose {self.cycle - current.halt_cycle} cycles after "
                            f"core0's, SKEW is {self.skew}")
        if int(self.ports[core]["inv_ack_i"].value):
            current.inv_ack_cycles[core].append(self.cycle)
        if core == 0 and restore & RESTORE_EVENTS:
            fields = kt.RESTORE.unpack(restore)
            lanes = sum(lane["valid"] for lane in fields["wr"])
            current.writes += lanes
            if lanes:
                current.write_cycles.append(self.cycle)
            if fields["pc_load"]:
                current.pc = fields["pc"]
                current.pc_load_cycles.append(self.cycle)
            if fields["inv_req"]:
                current.inv_req_cycles.append(self.cycle)
            if current.first_event_cycle is None:
                current.first_event_cycle = self.cycle
            current.last_event_cycle = self.cycle
        if was_halt and not halt:
            current.resume_cycles[core] = self.cycle
            if core == 0:
                current.resume_time = self.time()
                self._resume_checks(current)
            elif current.resume_cycles[0] is not None \
                    and self.cycle != current.resume_cycles[0] + self.skew:
                self._error(f"core1 resumed {self.cycle - current.resume_cycles[0]} cycles after "
                            f"core0, SKEW is {self.skew}")

    def _halted_ports(self, core, rollback, halt):
        """No response to either core from the leading core's halt until
        its own resume, and the leading core's ready outputs low from its
        halt until its acknowledge."""
        if self.cycle < rollback.halt_cycle or (not halt and core == 0):
            return
        if core == 1 and not halt and rollback.trail_halt_cycle is not None:
            return
        port = self.ports[core]
        for name in ("drsp_o", "frsp_o"):
            if int(port[name].value) >> RSP_VALID & 1 and len(rollback.breaches) < 8:
                rollback.breaches.append(f"cycle {self.cycle}: {name} valid to core{core}, "
                                         f"{self.cycle - rollback.halt_cycle} cycles after core0's "
                                         f"halt_req rose, before its resume")
        if core == 0 and int(port["halt_ack_i"].value):
            rollback.acknowledged = True
        if core == 0 and not rollback.acknowledged:
            for name in ("dreq_ready_o", "freq_ready_o"):
                if int(port[name].value) and len(rollback.breaches) < 8:
                    rollback.breaches.append(f"cycle {self.cycle}: core0 {name} high "
                                             f"{self.cycle - rollback.halt_cycle} cycles after its "
                                             f"halt_req rose, before its halt_ack")

    def _resume_checks(self, rollback):
        if rollback.first_event_cycle is None:
            self._error("core0 resumed after a halt without drain with no restore traffic")
            return
        writes = rollback.write_cycles
        if len(rollback.pc_load_cycles) != 1 or len(rollback.inv_req_cycles) != 1:
            self._error(f"{len(rollback.pc_load_cycles)} pc_load and {len(rollback.inv_req_cycles)} "
                        f"inv_req pulses in the restore, expected one each")
        elif writes:
            if rollback.pc_load_cycles[0] != writes[-1] + 1:
                self._error(f"pc_load at cycle {rollback.pc_load_cycles[0]}, the last write was at "
                            f"cycle {writes[-1]}")
            if not writes[0] < rollback.inv_req_cycles[0] <= writes[-1]:
                self._error(f"inv_req at cycle {rollback.inv_req_cycles[0]}, the writes ran from "
                            f"cycle {writes[0]} to {writes[-1]}")
        if rollback.last_event_cycle >= self.cycle:
            self._error("halt_req fell in the cycle of a restore write or pc_load")
        for core in range(2):
            acks = rollback.inv_ack_cycles[core]
            if not acks:
                self._error(f"core{core} resumed with no inv_ack pulse since the halt")
            elif acks[-1] >= self.cycle:
                self._error(f"core0 halt_req fell in the cycle of core{core}'s inv_ack pulse")

    def _fetch(self):
        if not self.rollbacks:
            return
        current = self.rollbacks[-1]
        if current.resume_cycles[0] is None or current.first_fetch_cycle is not None:
            return
        port = self.ports[0]
        if int(port["freq_valid_i"].value):
            addr = kt.FREQ.unpack(int(port["freq_i"].value))["addr"]
            current.first_fetch_cycle = self.cycle
            current.first_fetch_addr = addr
            if current.pc is not None and addr != current.pc & ~(kt.LINE_BYTES - 1) \
                    & ((1 << kt.PADDR_W) - 1):
                self._error(f"first fetch after the resume is line {addr:#x}, the restored PC is "
                            f"{current.pc:#x}")

    # -------------------------------------------------------------------------
    # After the run
    # -------------------------------------------------------------------------

    def traffic_errors(self):
        """Register writes, pc_load and inv_req go to both cores in the same
        cycles with the same values (Core Ports, Restore Port)."""
        lead, trail = self.traffic
        for number, (first, second) in enumerate(zip(lead, trail)):
            if first != second:
                fields = [kt.RESTORE.unpack(word) for _, word in (first, second)]
                return [f"restore traffic event {number}: core0 at cycle {first[0]} "
                        f"{_traffic(fields[0])}, core1 at cycle {second[0]} {_traffic(fields[1])}"]
        if len(lead) != len(trail):
            return [f"restore traffic: {len(lead)} events to core0, {len(trail)} to core1"]
        return []

    def cycle_at(self, time):
        """Monitor cycle of a simulation time."""
        if self.origin is None or self.latest[0] == self.origin[0]:
            return None
        period = (self.latest[1] - self.origin[1]) / (self.latest[0] - self.origin[0])
        return self.origin[0] + round((time - self.origin[1]) / period)

    def latencies(self):
        return [rollback.latency for rollback in self.rollbacks if rollback.latency is not None]

    def latency_errors(self):
        errors = []
        for number, rollback in enumerate(self.rollbacks):
            if rollback.resume_cycles[0] is None:
                continue
            if rollback.latency is None:
                errors.append(f"rollback {number}: no fetch request after the resume at cycle "
                              f"{rollback.resume_cycles[0]}")
            elif rollback.latency > RECOVERY_LIMIT:
                errors.append(f"rollback {number}: recovery took {rollback.latency} cycles, more "
                              f"than {RECOVERY_LIMIT} ({summary(rollback)})")
        return errors

    def halt_errors(self):
        """Responses, taken requests and new reads while halted for a
        rollback. An escalation halt, which never resumes, is not held to
        these rules."""
        errors = []
        for rollback in self.rollbacks:
            if rollback.resume_cycles[0] is not None:
                errors += rollback.breaches[:6]
        return errors

    def errors_after(self):
        return self.errors + self.halt_errors() + self.traffic_errors() + self.latency_errors()


def summary(rollback):
    return (f"halt_req at cycle {rollback.halt_cycle}, detection no earlier than "
            f"{rollback.detection_bound}, restore events {rollback.first_event_cycle} to "
            f"{rollback.last_event_cycle} with {rollback.writes} writes, resume "
            f"{rollback.resume_cycles}, first fetch {rollback.first_fetch_cycle} "
            f"(line {_hex(rollback.first_fetch_addr)}, pc {_hex(rollback.pc)}), AXI wait "
            f"{rollback.axi_wait}, latency {rollback.latency}")


def _hex(value):
    return "none" if value is None else f"{value:#x}"


def _traffic(fields):
    lanes = [f"{lane['dest']}:{lane['idx']:#x}={lane['data']:#x}" for lane in fields["wr"]
             if lane["valid"]]
    return (f"writes [{', '.join(lanes)}] pc_load {fields['pc_load']} pc {fields['pc']:#x} "
            f"inv_req {fields['inv_req']}")


# -----------------------------------------------------------------------------
# Store invariants
# -----------------------------------------------------------------------------


def store_errors(stores, monitor, models, observed, complete):
    """Store invariants of the lockstep modes across rollbacks.

    stores lists the program's stores as (step, addr, bytes, value) and
    observed the AWID 0 beats written on AXI as (addr, bytes, value), both
    in order. The writes must be a prefix of the program's stores, so no
    store is written twice or out of order, and with complete set all of
    them. Each write's AW handshake must follow the trailing core's
    presentation of that store, and no core may present the store again
    after it, which would mean the instruction was executed again after
    its store reached AXI.
    """
    errors, length = compare_stream([store[1:] for store in stores], observed, "set 0 stores")
    if complete and length != len(stores) and not errors:
        errors.append(f"set 0 stores: {length} of {len(stores)} stores written")
    aw = monitor.aw_stores
    if len(aw) < length:
        errors.append(f"{length} store beats written but {len(aw)} AW beats seen")
        return errors
    presented = []
    for model in models:
        times = {}
        for time, step in model.store_log:
            times.setdefault(step, []).append(time)
        presented.append(times)
    good = next((number for number, (want, got) in enumerate(zip(stores, observed))
                 if want[1:] != got), min(length, len(stores)))
    if good < length:
        errors += _stray_write(stores, monitor, presented, observed, good)
    for number in range(good):
        step = stores[number][0]
        cycle, time = aw[number]
        trail = presented[1].get(step, [])
        where = f"store {number} (step {step} {_fmt(stores[number][1:])}) on AXI at cycle {cycle}"
        if not any(moment < time for moment in trail):
            errors.append(f"{where} before the trailing core presented it")
            break
        again = [(core, moment) for core, times in enumerate(presented)
                 for moment in times.get(step, []) if moment > time]
        if again:
            errors.append(f"{where}, then presented again by core{again[0][0]} after a rollback")
            break
    return errors


def _stray_write(stores, monitor, presented, observed, number):
    """Where the first write that breaks the program order came from."""
    cycle = monitor.aw_stores[number][0] if number < len(monitor.aw_stores) else None
    same = [index for index, store in enumerate(stores) if store[1:] == observed[number]]
    if not same:
        return [f"write {number} at AW cycle {cycle} is no store of the program"]
    index = min(same, key=lambda candidate: abs(candidate - number))
    step = stores[index][0]
    when = [[monitor.cycle_at(time) for time in times.get(step, [])] for times in presented]
    return [f"write {number} at AW cycle {cycle} is store {index} of step {step}, presented by "
            f"core0 at cycles {when[0]} and core1 at cycles {when[1]}"]


def invariant_errors(trace, monitor, models, write_log, complete):
    """The rollback sequence checks of the monitor and the store
    invariants of one program whose stores go to write_log."""
    stores = plain_stores(trace)
    return monitor.errors_after() + store_errors(stores, monitor, models, axi_store_beats(write_log),
                                                 complete)


def target_errors(restores, fault_step, drains):
    """A rollback must restore a step no later than the faulty one, and no
    earlier than a drain point that completed before the halt, because a
    drain point waits for every older epoch to verify."""
    errors = []
    for restore in restores:
        if restore["kind"] != "rollback":
            continue
        position = restore["position"]
        if fault_step is not None and position > fault_step:
            errors.append(f"rollback at step {restore['halt_position']} restored step {position}, "
                          f"after the faulty step {fault_step}")
        done = [step for step in drains if step < restore["halt_position"]]
        if done and position < done[-1]:
            errors.append(f"rollback restored step {position}, before the drain point of step "
                          f"{done[-1]} that completed before the halt")
    return errors


# -----------------------------------------------------------------------------
# One-shot faults
# -----------------------------------------------------------------------------


class OneShot:
    """One fault on what a core model drives.

    A request fault stays on for one presentation of the request, until it
    is taken, and a record fault on one record. The model keeps its own
    healthy copy, so it behaves as a healthy core and executes the
    instruction correctly again after the rollback. ``presentation``
    chooses which execution of the step is hit (1 for the first).
    """

    def __init__(self, model, now):
        self.model = model
        self.now = now
        self.fired_cycle = None
        self.fired_step = None
        self.description = None
        self._drive = model._drive
        self._record = model._record

    def _mark(self, step, text):
        if self.fired_cycle is None:
            self.fired_cycle = self.now()
            self.fired_step = step
            self.description = text

    def _request_step(self):
        model = self.model
        return None if model.dreq_step is None else model.base + model.dreq_step

    def dreq_field(self, step, name, change, presentation=1):
        model = self.model
        state = {"seen": 0, "request": None, "last": None}

        def hook(fields, cycle):
            request = model.dreq
            if request is not state["last"] and self._request_step() == step:
                state["seen"] += 1
                if state["seen"] == presentation and self.fired_cycle is None:
                    state["request"] = request
            state["last"] = request
            if request is not None and request is state["request"]:
                old = fields[name]
                fields[name] = change(old)
                self._mark(step, f"data request of step {step}: {name} {old:#x} -> {fields[name]:#x}")
            return fields
        model.dreq_hook = hook

    def dreq_valid_drop(self, step):
        model = self.model

        def drive(lanes):
            self._drive(lanes)
            if self.fired_cycle is None and model.dreq is not None and self._request_step() == step:
                model.dreq_valid_i.value = 0
                self._mark(step, f"data request valid of step {step} dropped for one cycle")
        model._drive = drive

    def freq_field(self, after_step, name, change):
        model = self.model
        state = {"fetch": None}

        def hook(fields, cycle):
            if self.fired_cycle is None and model.position >= after_step:
                state["fetch"] = model.fetch_req
            if state["fetch"] is not None and model.fetch_req is state["fetch"]:
                old = fields[name]
                fields[name] = change(old)
                self._mark(model.position, f"fetch {name} {old:#x} -> {fields[name]:#x}")
            return fields
        model.freq_hook = hook

    def freq_valid_drop(self, after_step, beside_data=False):
        """With beside_data set, only in a cycle in which the core also
        presents a data request."""
        model = self.model

        def drive(lanes):
            self._drive(lanes)
            if beside_data and model.dreq is None:
                return
            if self.fired_cycle is None and model.fetch_req is not None and model.position >= after_step:
                model.freq_valid_i.value = 0
                beside = "beside a data request" if model.dreq is not None else "with no data request"
                self._mark(model.position, f"fetch request valid dropped for one cycle {beside}")
        model._drive = drive

    def record_flip(self, step, name="wdata", change=1):
        def record(step_object, rec):
            fields = self._record(step_object, rec)
            if step_object.index == step and rec.last and self.fired_cycle is None:
                old = fields[name]
                fields[name] = old ^ change
                self._mark(step, f"record of step {step}: {name} {old:#x} -> {fields[name]:#x}")
            return fields
        self.model._record = record

    def records_stop(self, step):
        """Withholds every record from step on until the core is halted."""
        model = self.model
        state = {"on": False, "done": False, "halt": None}

        def record(step_object, rec):
            fields = self._record(step_object, rec)
            if state["done"]:
                return fields
            if not state["on"] and step_object.index >= step:
                state["on"], state["halt"] = True, model.halt_time
                self._mark(step, f"records from step {step} on withheld until the halt")
            if state["on"] and model.halt_time != state["halt"]:
                state["on"], state["done"] = False, True
            return {} if state["on"] else fields
        model._record = record
