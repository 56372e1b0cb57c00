# =============================================================================
# lockstep.py
# Lockstep scoreboard, invariant checkers and fault injection
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge

from . import kun_types as kt
from .ref_model import (FAULT_ESCALATED, FAULT_HEALTHY, RESP_DECERR, RESP_EXOKAY, RESP_SLVERR,
                        LoadPathModel, LoadSample)

# -----------------------------------------------------------------------------
# Specification codes
# -----------------------------------------------------------------------------

ERR_REQ_FETCH = 1
ERR_REQ_DATA = 2
ERR_CRC = 3
ERR_WATCHDOG = 4

FLD_NONE = 0
FLD_VALID = 1
FLD_OP = 2
FLD_ID = 3
FLD_ADDR = 4
FLD_SIZE = 5
FLD_DATA = 6
FLD_AMO = 7
FLD_ORDER = 8
FLD_PC = 9
FLD_FETCH_VLD = 10
FLD_FETCH_ID = 11
FLD_FETCH_ADR = 12
FLD_SIGNATURE = 13

SRC_COMPARE = 0
SRC_SIGNATURE = 1

ATOMIC_ID = 0b1000

# Epoch verification follows the trailing core's last record of an epoch by
# the CRC pipeline and the compare. A store older than the fault is counted
# as surely verified only when the trailing core presented it this long before
# the fault pair rose.
VERIFY_SLACK = 32


# -----------------------------------------------------------------------------
# Expected streams from the Spike trace
# -----------------------------------------------------------------------------


def in_ranges(addr, ranges):
    return any(base <= addr <= limit for base, limit in ranges)


def plain_stores(trace):
    """Program-order stores that are not atomics, as (index, addr, bytes,
    value)."""
    stores = []
    for step in trace.steps:
        access = step.access
        if access is None or access.op != kt.DOP_STORE or step.trap is not None:
            continue
        for addr, data, size in step.mems:
            if data is not None:
                width = 1 << size
                stores.append((step.index, addr, width, data & ((1 << (8 * width)) - 1)))
    return stores


def axi_store_beats(write_log, since=0):
    """Performed AWID 0 beats of a write log, as (addr, bytes, value)."""
    beats = []
    for record in write_log[since:]:
        if record.awid != 0 or record.resp in (RESP_SLVERR, RESP_DECERR) or record.strb == 0:
            continue
        low = (record.strb & -record.strb).bit_length() - 1
        count = bin(record.strb).count("1")
        value = int.from_bytes(record.data, "little") >> (8 * low)
        beats.append(((record.addr & ~7) + low, count, value & ((1 << (8 * count)) - 1)))
    return beats


def drain_steps(trace, device_ranges):
    """Indices of drain points: atomics, fences and device loads."""
    result = []
    for step in trace.steps:
        access = step.access
        if access is None or step.trap is not None:
            continue
        if access.is_drain or (access.op == kt.DOP_LOAD and in_ranges(access.addr, device_ranges)):
            result.append(step.index)
    return result


def device_store_steps(trace, device_ranges):
    return [step.index for step in trace.steps
            if step.access is not None and step.access.op == kt.DOP_STORE and step.trap is None
            and in_ranges(step.access.addr, device_ranges)]


def compare_stream(expected, observed, label):
    """observed must be a prefix of expected. Returns (errors, length)."""
    errors = []
    for position, (want, got) in enumerate(zip(expected, observed)):
        if want != got:
            errors.append(f"{label}: write {position} expected {_fmt(want)} got {_fmt(got)}")
            break
    if len(observed) > len(expected):
        extra = observed[len(expected)]
        errors.append(f"{label}: {len(observed) - len(expected)} writes beyond the program's "
                      f"{len(expected)} stores, first {_fmt(extra)}")
    return errors, len(observed)


def _fmt(item):
    addr, count, value = item[-3:]
    return f"[{addr:#x} {count}B {value:#x}]"


# -----------------------------------------------------------------------------
# Port monitor
# -----------------------------------------------------------------------------

RESTORE_HALT = 225
RESTORE_DRAIN = 224
RESTORE_EVENTS = 1 << 223 | 1 << 144 | 1 << 65 | 1
DREQ_OP = 187
RSP_VALID = 68
LANE0_VALID = 247
LANE1_VALID = 495
SAMPLE_NAMES = ("dreq_ready", "freq_ready", "drsp", "frsp", "irq", "halt_req", "halt_drain")


@dataclass
class AwRecord:
    cycle: int
    awid: int
    addr: int
    beats: int
    size: int


@dataclass
class Escalation:
    cycle: int = None
    lead_halt_cycle: int = None
    trail_halt_cycle: int = None
    halt_drops: list = field(default_factory=list)


class LockstepMonitor:
    """Samples the top-level ports every cycle for the lockstep checks.

    It keeps the store handshakes of both cores, the AXI set 0 write
    addresses, restore-port events, the fault pair and the halt requests,
    and checks the skew rule between the two cores' inputs while armed.
    """

    def __init__(self, dut, skew):
        self.dut = dut
        self.skew = skew
        self.cycle = 0
        self.errors = []
        self.stores = ([], [])
        self.aw = []
        self.escalation = Escalation()
        self.fault_values = set()
        self.set1_active = []
        self.restore_events = ([], [])
        self.halt_falls = ([], [])
        self.halt_rises = ([], [])
        self.previous_halt = [1, 1]
        self.first_skew_error = None
        self.halt_cycle = None

        # Skew rule
        self.history = deque(maxlen=8)
        self.armed = False
        self.arm_state = None
        self.disarm_pending = False
        self.exit_request_cycle = None
        self.exit_cycle = None
        self.dependent_pairs = 0
        self.arm_cycle = None
        self.skew_errors = 0
        self.lockstep_window = False
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())

    # Arming follows the resume of the leading core after lockstep entry and
    # ends at the resume that leaves lockstep, where both cores resume
    # together.
    def expect_entry(self, skew=None):
        if skew is not None:
            self.skew = skew
        self.arm_state = "halt"

    def expect_exit(self):
        self.disarm_pending = True
        self.exit_request_cycle = self.cycle

    def _sig(self, name):
        return getattr(self.dut, name)

    def _handles(self):
        self.ports = []
        for core in range(2):
            prefix = f"core{core}_"
            self.ports.append({name: self._sig(prefix + name) for name in (
                "restore_o", "drsp_o", "frsp_o", "dreq_ready_o", "freq_ready_o", "irq_o",
                "dreq_valid_i", "dreq_i", "retire_i")})
        self.set1 = [self._sig(name) for name in ("m1f_axi_arvalid_o", "m1d_axi_arvalid_o",
                                                   "m1d_axi_awvalid_o", "m1d_axi_wvalid_o")]

    def _sample(self):
        """Per core: dreq_ready, freq_ready, drsp, frsp, irq, halt_req,
        halt_drain and the raw restore word."""
        values = []
        for ports in self.ports:
            restore = int(ports["restore_o"].value)
            values.append((int(ports["dreq_ready_o"].value), int(ports["freq_ready_o"].value),
                           int(ports["drsp_o"].value), int(ports["frsp_o"].value),
                           int(ports["irq_o"].value), restore >> RESTORE_HALT & 1,
                           restore >> RESTORE_DRAIN & 1, restore))
        return values

    async def _run(self):
        self._handles()
        while True:
            await RisingEdge(self.dut.clk_i)
            self.sample()

    def sample(self):
        """Checks and records one cycle of the ports."""
        dut = self.dut
        if not int(dut.rst_ni.value):
            return
        self.cycle += 1
        now = self._sample()
        previous_halt = self.previous_halt

        # Fault pair
        fault = dut.fault_o.value
        if not fault.is_resolvable or int(fault) not in (FAULT_HEALTHY, FAULT_ESCALATED):
            self.errors.append(f"cycle {self.cycle}: fault_o {fault}, only 01 and 10 are allowed")
        else:
            value = int(fault)
            self.fault_values.add(value)
            if value == FAULT_ESCALATED and self.escalation.cycle is None:
                self.escalation.cycle = self.cycle
            elif value == FAULT_HEALTHY and self.escalation.cycle is not None:
                self.errors.append(f"cycle {self.cycle}: fault_o fell back to 01 after escalation")

        # Restore port events and resumes
        for core in range(2):
            raw = now[core][7]
            if raw & RESTORE_EVENTS:
                restore = kt.RESTORE.unpack(raw)
                lanes = [lane for lane in restore["wr"] if lane["valid"]]
                self.restore_events[core].append((self.cycle, len(lanes), restore["pc_load"],
                                                  restore["pc"], restore["inv_req"]))
            halt = now[core][5]
            if previous_halt[core] and not halt:
                self.halt_falls[core].append(self.cycle)
            if halt and not previous_halt[core]:
                self.halt_rises[core].append(self.cycle)
            previous_halt[core] = halt

        # Store handshakes and lane cover
        for core in range(2):
            ports = self.ports[core]
            if now[core][0] and int(ports["dreq_valid_i"].value):
                raw = int(ports["dreq_i"].value)
                if raw >> DREQ_OP & 7 == kt.DOP_STORE:
                    fields = kt.DREQ.unpack(raw)
                    width = 1 << fields["size"]
                    self.stores[core].append((self.cycle, fields["addr"], width,
                                              fields["data"] & ((1 << (8 * width)) - 1)))
        lead = int(self.ports[0]["retire_i"].value)
        if lead >> LANE1_VALID & 1 and lead >> LANE0_VALID & 1:
            self._pair_cover(kt.RETIRE_LANES.unpack(lead))

        # Set 0 write addresses, set 1 activity
        if int(dut.m0d_axi_awvalid_o.value) and int(dut.m0d_axi_awready_i.value):
            self.aw.append(AwRecord(self.cycle, int(dut.m0d_axi_awid_o.value),
                                    int(dut.m0d_axi_awaddr_o.value),
                                    int(dut.m0d_axi_awlen_o.value) + 1,
                                    int(dut.m0d_axi_awsize_o.value)))
        if self.lockstep_window:
            busy = [handle._name for handle in self.set1 if int(handle.value)]
            if busy and len(self.set1_active) < 5:
                self.set1_active.append((self.cycle, busy))

        if self.escalation.cycle is not None:
            self._escalation_halt(now)
        self._skew_rule(now)

    def _escalation_halt(self, now):
        """From the cycle the fault pair rises, both cores are held halted
        without drain. The trailing core's halt lines are the leading
        core's delayed by SKEW (Interface, Restore Port), so where the
        escalation ends a draining halt its halt_drain falls SKEW cycles
        after the leading core's. It may therefore be set only in a cycle
        in which the leading core's was set SKEW cycles earlier. While the
        monitor is armed, the skew rule checks the exact cycle of the
        fall."""
        escalation = self.escalation
        earlier = self.history[-self.skew][0] if len(self.history) >= self.skew else None
        lead_draining = earlier is not None and earlier[5] and earlier[6]
        for core, attr in ((0, "lead_halt_cycle"), (1, "trail_halt_cycle")):
            halt, drain = now[core][5], now[core][6]
            message = None
            if halt:
                if getattr(escalation, attr) is None:
                    setattr(escalation, attr, self.cycle)
                if drain and not (core == 1 and lead_draining):
                    message = f"core{core} halt_drain set in the escalation halt"
                    if core == 1:
                        message += (f" {self.cycle - escalation.cycle} cycles after the fault pair "
                                    f"rose, with core0's clear {self.skew} cycles earlier")
            elif getattr(escalation, attr) is not None:
                message = f"core{core} halt_req fell after escalation"
            if message and len(escalation.halt_drops) < 5:
                escalation.halt_drops.append(f"cycle {self.cycle}: {message}")

    def _pair_cover(self, lanes):
        """Lane 0 ends an instruction that writes an integer register and
        lane 1 holds a 32-bit instruction that reads it."""
        first, second = lanes
        if not (first["valid"] and second["valid"] and first["last"]):
            return
        if first["dest"] != kt.DEST_INT or first["pc"] == second["pc"]:
            return
        insn = second["insn"]
        opcode = insn & 0x7F
        if opcode in (0x13, 0x1B, 0x03, 0x67):
            sources = {(insn >> 15) & 0x1F}
        elif opcode in (0x33, 0x3B, 0x23, 0x63):
            sources = {(insn >> 15) & 0x1F, (insn >> 20) & 0x1F}
        else:
            return
        if first["dest_idx"] in sources:
            self.dependent_pairs += 1

    def _skew_rule(self, now):
        lead_halt = now[0][5]
        if lead_halt and not now[0][6] and self.history and not self.history[-1][0][5]:
            self.halt_cycle = self.cycle
        if self.arm_state == "halt" and lead_halt:
            self.arm_state = "resume"
        elif self.arm_state == "resume" and not lead_halt:
            self.arm_state = None
            self.armed = True
            self.lockstep_window = True
            self.arm_cycle = self.cycle
        if self.disarm_pending and self.armed and not lead_halt and self.history and \
                self.history[-1][0][5]:
            self.armed = False
            self.disarm_pending = False
            self.lockstep_window = False
            self.exit_cycle = self.cycle
        self.history.append(now)
        if not self.armed or len(self.history) <= self.skew:
            return
        lead = self.history[-1 - self.skew][0]
        trail = now[1]
        differ = []
        if lead[5] != trail[5]:
            differ.append(5)
        if lead[5] and trail[5] and lead[6] != trail[6]:
            differ.append(6)

        # Ready, responses and interrupts count while the trailing core
        # runs, which is when it can see them.
        if self.cycle - self.arm_cycle >= self.skew and not lead[5] and not trail[5]:
            differ += [index for index in (0, 1, 4) if lead[index] != trail[index]]
            # Responses in the delay line toward the trailing core when the
            # leading core halts without drain are dropped (Ordering and
            # Conflicts, Rollback and Escalation)
            dropped = self.halt_cycle is not None and self.cycle - self.skew < self.halt_cycle <= self.cycle
            for index in () if dropped else (2, 3):
                if (lead[index] >> RSP_VALID & 1 or trail[index] >> RSP_VALID & 1) \
                        and lead[index] != trail[index]:
                    differ.append(index)
        if differ:
            self.skew_errors += 1
            if self.skew_errors == 1:
                self.first_skew_error = self.cycle
            if self.skew_errors <= 6:
                detail = ", ".join(f"{SAMPLE_NAMES[index]} lead {lead[index]:#x} trail "
                                   f"{trail[index]:#x}" for index in differ)
                self.errors.append(f"cycle {self.cycle}: core1 inputs differ from core0's "
                                   f"{self.skew} cycles earlier: {detail}")

    def skew_summary(self):
        if self.skew_errors > 6:
            text = f"{self.skew_errors} cycles in all broke the skew rule"
            if self.escalation.cycle is not None:
                text += (f" (fault pair rose at cycle {self.escalation.cycle}, halt_req rose at "
                         f"{self.halt_rises[0][-1:]} on core0 and {self.halt_rises[1][-1:]} on core1)")
            return [text]
        return []

    # -------------------------------------------------------------------------
    # Checks after the run
    # -------------------------------------------------------------------------

    def store_aw_cycles(self):
        """AW cycle of each AWID 0 beat in order."""
        cycles = []
        for record in self.aw:
            if record.awid == 0:
                cycles += [record.cycle] * record.beats
        return cycles

    def gate_errors(self, start=0, end=None, compare=True):
        """Each store's AW handshake must come after the trailing core
        presented the same store (Lockstep Behaviour at the Ports, Store
        Gating). Only stores and writes in cycles [start, end) count."""
        def inside(cycle):
            return cycle >= start and (end is None or cycle < end)

        errors = []
        aw_cycles = [cycle for cycle in self.store_aw_cycles() if inside(cycle)]
        lead = [entry for entry in self.stores[0] if inside(entry[0])]
        trail = [entry for entry in self.stores[1] if inside(entry[0])]
        for position, cycle in enumerate(aw_cycles):
            if position >= len(trail):
                errors.append(f"store {position} on AXI at cycle {cycle}, the trailing core "
                              f"presented only {len(trail)} stores")
                break
            if cycle <= trail[position][0]:
                errors.append(f"store {position} ({_fmt(trail[position])}) on AXI at cycle {cycle}, "
                              f"presented by the trailing core at cycle {trail[position][0]}")
                break
        for position, (first, second) in enumerate(zip(lead, trail) if compare else ()):
            if first[1:] != second[1:]:
                errors.append(f"store {position}: leading {_fmt(first)} trailing {_fmt(second)}")
                break
        return errors

    def set1_errors(self):
        return [f"cycle {cycle}: AXI set 1 active in lockstep ({', '.join(names)})"
                for cycle, names in self.set1_active]



class LoadMonitor:
    """Feeds the leading core's data port, its halt and the set 0 data
    master to a LoadPathModel every cycle. The model checks only while
    active is set, which the test sets for its lockstep stay."""

    def __init__(self, dut, in_device):
        self.dut = dut
        self.model = LoadPathModel(in_device)
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())

    @property
    def errors(self):
        return self.model.errors

    def _handshake(self, channel, names):
        """Fields of a handshake on one channel of the data master, or None.
        AR and AW are driven by the block, R and B by the slave."""
        outbound = channel in ("ar", "aw")
        valid = f"m0d_axi_{channel}valid_{'o' if outbound else 'i'}"
        ready = f"m0d_axi_{channel}ready_{'i' if outbound else 'o'}"
        if not (int(getattr(self.dut, valid).value) and int(getattr(self.dut, ready).value)):
            return None
        suffix = "o" if outbound else "i"
        return tuple(int(getattr(self.dut, f"m0d_axi_{name}_{suffix}").value) for name in names)

    async def _run(self):
        dut = self.dut
        model = self.model
        while True:
            await RisingEdge(dut.clk_i)
            sample = LoadSample(rst_n=int(dut.rst_ni.value))
            if sample.rst_n:
                restore = int(dut.core0_restore_o.value)
                sample.halt_req = restore >> RESTORE_HALT & 1
                sample.halt_drain = restore >> RESTORE_DRAIN & 1
                sample.dreq_valid = int(dut.core0_dreq_valid_i.value)
                sample.dreq_ready = int(dut.core0_dreq_ready_o.value)
                if sample.dreq_valid and sample.dreq_ready:
                    sample.dreq = kt.DREQ.unpack(int(dut.core0_dreq_i.value))
                raw = int(dut.core0_drsp_o.value)
                if raw >> RSP_VALID & 1:
                    sample.drsp = kt.DRSP.unpack(raw)
                sample.ar = self._handshake("ar", ("arid", "araddr", "arsize", "arlen"))
                sample.r = self._handshake("r", ("rid", "rdata", "rresp", "rlast"))
                aw = self._handshake("aw", ("awid", "awlen"))
                sample.aw = None if aw is None else (aw[0], aw[1] + 1)
                b = self._handshake("b", ("bid",))
                sample.b = None if b is None else b[0]
            model.sample(sample)


def verified_bounds(stores, drains, device_stores, fault_step, fault_cycle, trail_store_cycles):
    """Range of store counts that may reach AXI after an escalation.

    The lower end counts the leading core's stores, in order, that were
    surely in verified epochs: older than a drain point the leading core
    completed (a drain point waits for every older epoch), or a device store
    older than the fault whose bracketing epoch the trailing core finished
    VERIFY_SLACK cycles before the fault pair rose. The upper end counts
    the stores older than the faulty step, whose epoch can never verify.
    stores holds the step index of each store in order, and
    trail_store_cycles the cycles in which the trailing core presented them.
    """
    lower = 0
    device = set(device_stores)
    for number, index in enumerate(stores):
        if fault_step is not None and index >= fault_step:
            break
        sure = any(index < done for done in drains)
        if not sure and index in device and fault_cycle is not None:
            presented = trail_store_cycles[number] if number < len(trail_store_cycles) else None
            sure = presented is not None and presented + VERIFY_SLACK <= fault_cycle
        if sure:
            lower = number + 1
    if fault_step is None:
        upper = len(stores)
    else:
        upper = sum(1 for index in stores if index < fault_step)
    return lower, upper


# -----------------------------------------------------------------------------
# Fault injection into one core's ports
# -----------------------------------------------------------------------------


class Injector:
    """Overrides what one core model drives on its ports.

    Each injection fires once, on a chosen step or fetch, and records the
    model cycle and the step it hit. Requests and records that the model
    keeps internally are left alone, so the model still behaves as a
    healthy core.
    """

    def __init__(self, model):
        self.model = model
        self.fired_cycle = None
        self.fired_step = None
        self.description = None
        self.now = None
        self._record = model._record
        self._drive = model._drive

    def _mark(self, step, text):
        if self.fired_cycle is None:
            self.fired_cycle = self.now() if self.now else self.model.cycles
            self.fired_step = step
            self.description = text

    def _request_step(self):
        model = self.model
        if model.dreq_step is None:
            return None
        return model.base + model.dreq_step

    # Data request fields
    def dreq_field(self, step, name, change):
        def hook(fields, cycle):
            if self._request_step() == step:
                old = fields[name]
                fields[name] = change(old)
                self._mark(step, f"data request of step {step}: {name} {old:#x} -> {fields[name]:#x}")
            return fields
        self.model.dreq_hook = hook

    def dreq_valid_drop(self, step):
        model = self.model

        def drive(lanes):
            self._drive(lanes)
            if self.fired_cycle is None and model.dreq is not None and self._request_step() == step:
                model.dreq_valid_i.value = 0
                self._mark(step, f"data request valid of step {step} dropped for one cycle")
        model._drive = drive

    # Fetch requests
    def freq_field(self, after_step, name, change):
        model = self.model
        state = {"fetch": None}

        def hook(fields, cycle):
            if self.fired_cycle is None and model.position >= after_step:
                state["fetch"] = model.fetch_req
            if state["fetch"] is not None and model.fetch_req == state["fetch"]:
                old = fields[name]
                fields[name] = change(old)
                self._mark(model.position, f"fetch {name} {old:#x} -> {fields[name]:#x}")
            return fields
        model.freq_hook = hook

    def freq_valid_drop(self, after_step):
        model = self.model

        def drive(lanes):
            self._drive(lanes)
            if self.fired_cycle is None and model.fetch_req is not None and model.position >= after_step:
                model.freq_valid_i.value = 0
                self._mark(model.position, "fetch request valid dropped for one cycle")
        model._drive = drive

    # Retirement records
    def record_flip(self, step, name="wdata", bit=0):
        def record(step_object, rec):
            fields = self._record(step_object, rec)
            if step_object.index == step and rec.last and self.fired_cycle is None:
                fields[name] ^= 1 << bit
                self._mark(step, f"record of step {step}: {name} bit {bit} flipped")
            return fields
        self.model._record = record

    def records_stop(self, step):
        model = self.model
        state = {"stopped": False}

        def record(step_object, rec):
            fields = self._record(step_object, rec)
            if step_object.index >= step:
                state["stopped"] = True
            if state["stopped"]:
                self._mark(step, f"records from step {step} on withheld")
                return {}
            return fields
        model._record = record
