# =============================================================================
# cocotb_lockstep.py
# Detection-only lockstep programs, mismatches and mode changes
# =============================================================================

import os

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from dv.tb import kun_types as kt
from dv.tb.axi_mem import DEVICE_BASE, DEVICE_SIZE, RAM_BASE, RAM_SIZE
from dv.tb.env import PROGRAM_DIR, KunTest, TbConfig, run_seed
from dv.tb.lockstep import (ERR_CRC, ERR_REQ_DATA, ERR_REQ_FETCH, ERR_WATCHDOG, FLD_ADDR,
                            FLD_AMO, FLD_DATA, FLD_FETCH_ADR, FLD_FETCH_ID, FLD_FETCH_VLD,
                            FLD_ID, FLD_NONE, FLD_OP, FLD_ORDER, FLD_PC, FLD_SIGNATURE,
                            FLD_SIZE, FLD_VALID, SRC_COMPARE, SRC_SIGNATURE, Injector,
                            LockstepMonitor, axi_store_beats, compare_stream,
                            device_store_steps, drain_steps, in_ranges,
                            plain_stores, verified_bounds)
from dv.tb.ref_model import (ERR_INFO_VALID, FAULT_ESCALATED, FAULT_HEALTHY, REG_BY_NAME,
                             STATUS_ESCALATED, STATUS_MODE, STATUS_MODE_BUSY, STATUS_RUNNING,
                             SetModel)
from dv.tb.spike_trace import build_program, load_elf

DEVICE_RANGES = [(DEVICE_BASE, DEVICE_BASE + DEVICE_SIZE - 1)]
MODE_DETECT = 1

# Cycle limits of the testbench watchdog
PROGRAM_CYCLES = 300_000
ESCALATION_CYCLES = 20_000
IDLE_CYCLES = 20_000
HOLD_CYCLES = 1_000
PROGRESS_CYCLES = 5_000
DRAIN_CYCLES = 0xFFFF + 4_000

# ERR_INFO bits that the tests predict: VALID, source, field and cause
ERR_INFO_CHECKED = 0x8000_F0FF


def env_int(name, default):
    return int(str(os.environ.get(name, default)), 0)


def env_float(name, default):
    return float(os.environ.get(name, default))


def allow_device_loads(port):
    """A lockstep device load is issued with ARID 1000 and the request size
    (AXI4 Masters, Transactions), which the slave's attribute check takes
    for an atomic of the wrong size. Only that message is dropped."""
    check = port._check_attributes

    def wrapped(channel, ident, addr, beats, size, lock, cache, prot, qos):
        before = len(port.protocol_errors)
        check(channel, ident, addr, beats, size, lock, cache, prot, qos)
        if channel == "AR" and ident == 0b1000 and not lock and beats == 1 \
                and port.image.in_device(addr):
            port.protocol_errors[before:] = [
                e for e in port.protocol_errors[before:]
                if not e.endswith("atomic must be one beat of 4 or 8 bytes")]
    port._check_attributes = wrapped


def drop_abandoned_responses(model):
    """A core in a draining halt abandons its fetches and requests and then
    raises halt_ack HALT_ACK_DELAY cycles later. Responses that the block
    still delivers in that window (Core Ports, Restore Port) belong to
    abandoned requests, and the model is made to drop them."""
    fetch_beat = model._fetch_beat
    data_response = model._data_response

    def abandoned():
        return model.state == 1 and model.ack_timer is not None

    def fetch(frsp, accepting):
        fetch_beat(frsp, accepting and not abandoned())

    def data(drsp, accepting):
        data_response(drsp, accepting and not abandoned())

    model._fetch_beat = fetch
    model._data_response = data


# -----------------------------------------------------------------------------
# Base test
# -----------------------------------------------------------------------------


class LockstepTest(KunTest):
    """Common steps of the lockstep tests. Core 0 leads and core 1 trails."""

    default_program = "fences"
    policy = {}

    def make_config(self):
        program = os.environ.get("KUN_PROG", self.default_program)
        return TbConfig(programs=(program, program), seed=run_seed(),
                        latency=env_int("KUN_LATENCY", 40), stall=env_float("KUN_STALL", 0.3),
                        mode=MODE_DETECT)

    def build_phase(self):
        super().build_phase()
        self.skew = env_int("KUN_SKEW", 2)

    @property
    def lead(self):
        return self.env.cores[0].model

    @property
    def trail(self):
        return self.env.cores[1].model

    @property
    def trace(self):
        return self.env.cores[0].trace

    def setup(self):
        dut = cocotb.top
        for axi_set in self.env.sets:
            axi_set.fetch.split = False
            axi_set.data.split = False
        allow_device_loads(self.env.sets[0].data)
        self.monitor = LockstepMonitor(dut, self.skew)
        self.monitor.start()

    async def write(self, name, value):
        await self.env.apb.write_reg(name, value)
        self.env.regs.write(REG_BY_NAME[name].offset, value)

    async def read(self, name):
        return await self.env.apb.read_reg(name)

    async def start_lockstep(self, pc=None):
        pc = self.env.cores[0].entry if pc is None else pc
        await self.program_device_range()
        for name, value in self.policy.items():
            await self.write(name, value)
        await self.env.apb.write_pc("LOCK_PC", pc)
        await self.write("SKEW", self.skew)
        await self.write("MODE", MODE_DETECT)
        self.monitor.expect_entry(self.skew)
        await self.write("CTRL", 1)
        status = await self.wait_running()
        if status & STATUS_MODE != MODE_DETECT:
            self.errors.append(f"STATUS {status:#x} after START, expected mode 1")

    async def wait_running(self, limit=2000):
        status = 0
        for _ in range(limit):
            status = await self.env.apb.read_reg("STATUS")
            if status & STATUS_RUNNING and not status & STATUS_MODE_BUSY:
                return status
        monitor = self.monitor
        events = [len(monitor.restore_events[core]) for core in range(2)]
        acks = [int(getattr(cocotb.top, f"core{core}_halt_ack_i").value) for core in range(2)]
        raise AssertionError(f"STATUS.RUNNING not set within {limit} reads: STATUS {status:#x}, "
                             f"restore events {events}, halt_ack {acks}, halt_req falls "
                             f"{monitor.halt_falls}, fault pair {sorted(monitor.fault_values)}")

    async def wait_done(self, cores, limit=PROGRAM_CYCLES, stop_on_fault=True):
        """Waits for the models to finish. No retirement on any core for
        PROGRESS_CYCLES ends the wait as a hang."""
        dut = cocotb.top
        waited = 0
        last = [core.position for core in cores]
        quiet = 0
        while not all(core.done for core in cores):
            await ClockCycles(dut.clk_i, 50)
            waited += 50
            if stop_on_fault and self.monitor.escalation.cycle is not None:
                self.errors.append(f"fault pair rose at cycle {self.monitor.escalation.cycle} "
                                   f"on a healthy run")
                self.errors += await self.state_dump()
                return False
            now = [core.position for core in cores]
            quiet = 0 if now != last else quiet + 50
            last = now
            if waited >= limit or quiet >= PROGRESS_CYCLES:
                stuck = [f"{core.name} at step {core.position} of {len(core.trace)}"
                         for core in cores if not core.done]
                self.errors.append(f"hang: no retirement for {quiet} cycles ({waited} in all), "
                                   f"{stuck}")
                self.errors += await self.state_dump()
                return False
            if any(core.errors for core in cores):
                await ClockCycles(dut.clk_i, 20)
                return False
        return True

    async def state_dump(self):
        """Port and register state for a failure report."""
        monitor = self.monitor
        sets = self.env.sets
        lines = [f"stores presented lead {len(monitor.stores[0])} trail {len(monitor.stores[1])}, "
                 f"AWID 0 beats {len(monitor.store_aw_cycles())}, "
                 f"set 0 writes done {len(axi_store_beats(sets[0].image.write_log))}, "
                 f"outstanding set 0 wr {sets[0].data.outstanding_writes} "
                 f"rd {sets[0].data.outstanding_reads} fetch {sets[0].fetch.outstanding_reads}"]
        names = ["STATUS", "ERR_INFO", "ERR_COUNT", "CNT_EPOCHS", "CNT_MISMATCH", "CNT_CYCLES"]
        names += [f"CNT_STALL{k}" for k in range(7)]
        values = []
        for name in names:
            try:
                values.append(f"{name} {await self.read(name):#x}")
            except Exception as error:
                values.append(f"{name} unreadable ({error})")
        lines.append(", ".join(values))
        lines.append(f"halt_req rises {[r[-3:] for r in monitor.halt_rises]} falls "
                     f"{[f[-3:] for f in monitor.halt_falls]} at cycle {monitor.cycle}, cores at "
                     f"steps {self.lead.position} and {self.trail.position}")
        for core, model in enumerate((self.lead, self.trail)):
            request = model.dreq
            text = "none" if request is None else f"op {request['op']} addr {request['addr']:#x}"
            lines.append(f"core{core} request waiting: {text}, data ids out "
                         f"{sorted(model.data_out)}, state {model.state}, stalls {model.stalls}")
        return lines

    async def wait_drained(self, expected, since=0, limit=DRAIN_CYCLES):
        """After the programs end, the last epoch closes by the store-age
        trigger, so its stores drain up to STORE_AGE cycles later."""
        dut = cocotb.top
        image = self.env.sets[0].image
        for _ in range(limit // 10):
            if len(axi_store_beats(image.write_log, since)) >= expected:
                break
            await ClockCycles(dut.clk_i, 10)
        await self.wait_idle()

    async def wait_idle(self, limit=IDLE_CYCLES, settle=100):
        dut = cocotb.top
        for _ in range(limit):
            await RisingEdge(dut.clk_i)
            if all(s.data.outstanding_writes == 0 and s.data.outstanding_reads == 0
                   and s.fetch.outstanding_reads == 0 for s in self.env.sets):
                await ClockCycles(dut.clk_i, settle)
                return True
        self.errors.append(f"AXI not idle after {limit} cycles")
        return False

    # Checks

    def monitor_errors(self):
        monitor = self.monitor
        return (monitor.errors[:12] + monitor.skew_summary() + monitor.set1_errors()
                + monitor.gate_errors())

    def model_errors(self):
        errors = []
        for core in self.env.cores:
            errors += [f"core{core.index}: {e}" for e in core.errors[:8]]
        return errors

    def image_errors(self, trace, segments, image, since=0, full=True):
        """Set 0 against Spike: store stream exactly once and in order,
        memory bytes, device contents and reads."""
        errors = []
        expected = [store[1:] for store in plain_stores(trace)]
        observed = axi_store_beats(image.write_log, since)
        found, length = compare_stream(expected, observed, "set 0 stores")
        errors += found
        if full and length != len(expected) and not found:
            errors.append(f"set 0 stores: {length} of {len(expected)} stores written")
        if full:
            model = SetModel(trace, segments, RAM_BASE, RAM_SIZE, DEVICE_BASE, DEVICE_SIZE)
            errors += [f"set 0 memory {e}" for e in model.compare_ram(image.ram)[:10]]
            for addr, value in sorted(model.final_device().items()):
                got = image.device.store[addr - DEVICE_BASE]
                if got != value:
                    errors.append(f"device byte {addr:#x}: expected {value:#04x} got {got:#04x}")
                    break
            reads = dict(image.device.read_counts)
            if reads != trace.device_reads():
                errors.append(f"device reads expected {trace.device_reads()} got {reads}")
        return errors

    async def register_errors(self, healthy=True):
        errors = []
        info = await self.read("ERR_INFO")
        status = await self.read("STATUS")
        if healthy:
            if info & ERR_INFO_VALID:
                errors.append(f"ERR_INFO {info:#010x} on a healthy run")
            if status & STATUS_ESCALATED:
                errors.append(f"STATUS {status:#x} shows ESCALATED on a healthy run")
            for name in ("CNT_MISMATCH", "CNT_ESCALATE"):
                value = await self.read(name)
                if value:
                    errors.append(f"{name} {value} on a healthy run")
        return errors

    async def report_stalls(self, label):
        """Leading-core stall cycles, from the core model and from the
        block's counters, for the stall target."""
        counters = [await self.read(f"CNT_STALL{k}") for k in range(7)]
        cycles = await self.read("CNT_CYCLES")
        epochs = await self.read("CNT_EPOCHS")
        model = self.lead
        held = model.stalls["dreq_ready"]
        share = 100.0 * held / max(1, model.cycles)
        block = 100.0 * sum(counters[:6]) / max(1, cycles)
        if held and sum(counters) < held:
            self.errors.append(f"CNT_STALL0-6 sum to {sum(counters)}, but the leading core's "
                               f"request was held by dreq_ready low for {held} cycles")
        self.env.logger.info(
            f"STALL {label}: core model dreq_ready low with a request waiting {held} of "
            f"{model.cycles} cycles ({share:.2f}%), stalls {model.stalls}; CNT_STALL0-6 "
            f"{counters} CNT_CYCLES {cycles} ({block:.2f}% caused by the block), "
            f"CNT_EPOCHS {epochs}")
        return epochs

    def check_exit(self, since):
        """Lockstep exit (Modes, Lockstep Exit): no register write or
        invalidate, a pc_load to each core, both resume in one cycle."""
        monitor = self.monitor
        for core in range(2):
            events = [e for e in monitor.restore_events[core] if e[0] > since]
            if any(e[1] or e[4] for e in events):
                self.errors.append(f"core{core} got register writes or inv_req at lockstep exit")
            if sum(e[2] for e in events) != 1:
                self.errors.append(f"core{core} got {sum(e[2] for e in events)} pc_load pulses at "
                                   f"lockstep exit, expected 1")
        falls = [[c for c in monitor.halt_falls[core] if c > since] for core in range(2)]
        if not falls[0] or not falls[1] or falls[0][0] != falls[1][0]:
            self.errors.append(f"resume after lockstep exit at cycles {falls}, expected one "
                               f"cycle for both cores")

    def extra_checks(self):
        return self.model_errors() + self.monitor_errors()


# -----------------------------------------------------------------------------
# Programs in detection-only lockstep
# -----------------------------------------------------------------------------


@pyuvm.test()
class LockProgram(LockstepTest):
    """One program on both cores in mode 1. Load values are checked by the
    core models, the store stream, memory and device reads against Spike,
    the skew rule and store gate on the ports, and the fault pair stays
    01."""

    async def body(self):
        self.setup()
        await self.start_lockstep()
        self.irq_changes = 0
        toggler = cocotb.start_soon(self.toggle_irqs())
        finished = await self.wait_done([self.lead, self.trail])
        toggler.cancel()
        await self.wait_drained(len(plain_stores(self.trace)) if finished else 0)
        await self.final_checks(finished)

    async def toggle_irqs(self):
        """Random levels on both interrupt inputs, so the skew rule covers
        irq_o. mie and mstatus.MIE stay 0 in the programs, so a core
        takes none of them."""
        dut = cocotb.top
        while True:
            await ClockCycles(dut.clk_i, self.random.randrange(20, 200))
            value = self.random.randrange(8)
            self.irq_changes += value != int(dut.irq0_i.value)
            dut.irq0_i.value = value
            dut.irq1_i.value = self.random.randrange(8)

    async def final_checks(self, finished):
        trace = self.trace
        segments = self.env.cores[0].segments
        image = self.env.sets[0].image
        self.errors += self.image_errors(trace, segments, image, full=finished)
        changes = getattr(self, "irq_changes", 0)
        if changes > 2 and not self.lead.irq_log:
            self.errors.append(f"irq0_i changed {changes} times but core0_irq_o never changed")
        self.env.logger.info(f"irq0_i changes {changes}, irq_o changes seen by core0 "
                             f"{len(self.lead.irq_log)} and core1 {len(self.trail.irq_log)}")
        if self.env.sets[1].image.write_log or self.env.sets[1].image.read_log:
            self.errors.append("AXI set 1 carried transactions in lockstep")
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            self.errors.append(f"fault_o took {sorted(self.monitor.fault_values)}, expected 01 only")
        self.errors += await self.register_errors()
        epochs = await self.report_stalls(f"{self.cfg.programs[0]} skew {self.skew}")
        if finished and plain_stores(trace) and not epochs:
            self.errors.append("CNT_EPOCHS 0 after stores drained")


# -----------------------------------------------------------------------------
# Directed mismatches
# -----------------------------------------------------------------------------


def flip(mask):
    return lambda value: value ^ mask


# case: program, injection kind, field, change, cause, field code, source,
# and whether the fault goes after the first completed drain point
CASES = {
    "op":          ("fp",      "load",  "op",    flip(1),    ERR_REQ_DATA,  FLD_OP,        SRC_COMPARE,   False),
    "id":          ("fp",      "load",  "id",    flip(1),    ERR_REQ_DATA,  FLD_ID,        SRC_COMPARE,   False),
    "addr":        ("fp",      "load",  "addr",  flip(0x40), ERR_REQ_DATA,  FLD_ADDR,      SRC_COMPARE,   False),
    "size":        ("fp",      "load",  "size",  flip(1),    ERR_REQ_DATA,  FLD_SIZE,      SRC_COMPARE,   False),
    "data":        ("fp",      "load",  "data",  flip(1),    ERR_REQ_DATA,  FLD_DATA,      SRC_COMPARE,   False),
    "amo":         ("atomics", "amo",   "amo",   flip(1),    ERR_REQ_DATA,  FLD_AMO,       SRC_COMPARE,   False),
    "order":       ("fences",  "fence", "pred",  flip(1),    ERR_REQ_DATA,  FLD_ORDER,     SRC_COMPARE,   False),
    "pc":          ("fp",      "load",  "pc",    flip(4),    ERR_REQ_DATA,  FLD_PC,        SRC_COMPARE,   False),
    "store_data":  ("fp",      "store", "data",  flip(1),    ERR_REQ_DATA,  FLD_DATA,      SRC_COMPARE,   False),
    "data_valid":  ("fp",      "load",  None,    None,       ERR_REQ_DATA,  FLD_VALID,     SRC_COMPARE,   False),
    "fetch_id":    ("stores",  "fetch", "id",    flip(1),    ERR_REQ_FETCH, FLD_FETCH_ID,  SRC_COMPARE,   False),
    "fetch_addr":  ("stores",  "fetch", "addr",  flip(0x40), ERR_REQ_FETCH, FLD_FETCH_ADR, SRC_COMPARE,   False),
    "fetch_valid": ("stores",  "fetch", None,    None,       ERR_REQ_FETCH, FLD_FETCH_VLD, SRC_COMPARE,   False),
    "crc":         ("fp",      "crc",   "wdata", 0,          ERR_CRC,       FLD_SIGNATURE, SRC_SIGNATURE, False),
    "crc_late":    ("atomics", "crc",   "wdata", 0,          ERR_CRC,       FLD_SIGNATURE, SRC_SIGNATURE, True),
    "watchdog":    ("fp",      "stop",  None,    None,       ERR_WATCHDOG,  FLD_NONE,      SRC_SIGNATURE, False),
    "lead_late":   ("atomics", "last",  "last",  0,          ERR_CRC,       FLD_SIGNATURE, SRC_SIGNATURE, True),
}

# Cases whose fault is on the leading core
LEAD_CASES = {"lead_late"}

# Cases timed by the CRC watchdog
WATCHDOG_CASES = {"watchdog"}

CRC_WATCHDOG = 128


def pick_step(trace, kind, start):
    """First step at or after start whose request fits the injection."""
    for step in trace.steps[start:]:
        access = step.access
        if step.trap is not None:
            continue
        if kind == "crc":
            if any(r.dest == kt.DEST_INT for r in step.records):
                return step.index
            continue
        if kind == "stop":
            return step.index
        if kind == "last":
            # The step before an atomic, so that the atomic waits as a drain
            # point on the epoch that the leading core cannot close
            following = trace.steps[step.index + 1] if step.index + 1 < len(trace.steps) else None
            if following is not None and following.access is not None \
                    and following.access.op == kt.DOP_AMO:
                return step.index
            continue
        if access is None or access.faults:
            continue
        device = in_ranges(access.addr, DEVICE_RANGES)
        if kind == "load" and access.op == kt.DOP_LOAD and not device:
            return step.index
        if kind == "store" and access.op == kt.DOP_STORE and not device:
            return step.index
        if kind == "amo" and access.op == kt.DOP_AMO:
            return step.index
        if kind == "fence" and access.op == kt.DOP_FENCE:
            return step.index
    return None


class MismatchTest(LockstepTest):
    """Shared steps of the directed mismatch tests in mode 1."""

    case = None
    expected = None

    def make_config(self):
        self.case = os.environ.get("KUN_CASE", self.case)
        program = os.environ.get("KUN_PROG", CASES[self.case][0] if self.case in CASES else "atomics")
        return TbConfig(programs=(program, program), seed=run_seed(),
                        latency=env_int("KUN_LATENCY", 40), stall=env_float("KUN_STALL", 0.3),
                        mode=MODE_DETECT)

    def first_target(self, late):
        """Early faults go an eighth into the program. Late ones go after
        the first drain point and a third into the program, so verified
        stores are still draining at the escalation."""
        steps = len(self.trace.steps)
        if not late:
            return steps // 8
        drains = drain_steps(self.trace, DEVICE_RANGES)
        start = steps // 3
        if drains and drains[0] >= start:
            start = drains[0] + 1
        return start

    def arm(self):
        _, kind, name, change, cause, field, source, late = CASES[self.case]
        self.expected = (cause, field, source)
        injector = Injector(self.lead if self.case in LEAD_CASES else self.trail)
        injector.now = lambda: self.monitor.cycle
        self.injector = injector
        start = self.first_target(late)
        if kind == "fetch":
            if name is None:
                injector.freq_valid_drop(start)
            else:
                injector.freq_field(start, name, change)
            self.fault_step = None
            return True
        step = pick_step(self.trace, kind, start)
        if step is None:
            step = pick_step(self.trace, kind, 0)
        if step is None:
            self.errors.append(f"{self.cfg.programs[0]} has no step for a {kind} injection")
            return False
        self.fault_step = step
        if kind in ("crc", "last"):
            injector.record_flip(step, name, change)
        elif kind == "stop":
            injector.records_stop(step)
        elif name is None:
            injector.dreq_valid_drop(step)
        else:
            injector.dreq_field(step, name, change)
        return True

    async def body(self):
        self.setup()
        if not self.arm():
            return
        if self.case in WATCHDOG_CASES:
            self.policy = dict(self.policy, CRC_WATCHDOG=CRC_WATCHDOG)
        await self.start_lockstep()
        await self.wait_escalation()
        await self.escalation_checks()

    async def wait_escalation(self):
        dut = cocotb.top
        waited = 0
        last = (self.lead.position, self.trail.position)
        quiet = 0
        while self.monitor.escalation.cycle is None:
            await ClockCycles(dut.clk_i, 10)
            waited += 10
            fired = self.injector.fired_cycle
            if fired is None and self.lead.done and self.trail.done:
                self.errors.append("the program ended before the injection point")
                return
            if fired is not None and self.monitor.cycle - fired > ESCALATION_CYCLES:
                break
            now = (self.lead.position, self.trail.position)
            quiet = 0 if now != last else quiet + 10
            last = now
            if fired is None and quiet >= PROGRESS_CYCLES:
                self.errors.append(f"hang before the injection point: no retirement for {quiet} "
                                   f"cycles, cores at steps {now}")
                self.errors += await self.state_dump()
                return
            if fired is not None and quiet >= PROGRESS_CYCLES:
                break
            if waited > PROGRAM_CYCLES:
                break
        if self.monitor.escalation.cycle is None:
            self.errors.append(f"no escalation by cycle {self.monitor.cycle} after the injection "
                               f"at cycle {self.injector.fired_cycle} "
                               f"({self.injector.description}), cores at steps {last}, "
                               f"{quiet} cycles since either retired, fault pair "
                               f"{dut.fault_o.value}")
            return
        await ClockCycles(dut.clk_i, HOLD_CYCLES)
        monitor = self.monitor
        self.env.logger.info(f"injection: {self.injector.description} at cycle "
                             f"{self.injector.fired_cycle}, fault pair 10 at cycle "
                             f"{monitor.escalation.cycle}, halt_req rose at cycles "
                             f"{monitor.halt_rises[0][-1:]} (core0) and "
                             f"{monitor.halt_rises[1][-1:]} (core1)")
        await self.wait_idle()

    async def escalation_checks(self):
        escalation = self.monitor.escalation
        if escalation.cycle is None:
            return
        dut = cocotb.top
        errors = self.errors
        fired = self.injector.fired_cycle
        if fired is not None and escalation.cycle < fired:
            errors.append(f"fault pair rose at cycle {escalation.cycle}, before the injection "
                          f"at cycle {fired}")

        # Registers (Error Logs, Fault Pair)
        cause, field, source = self.expected
        want = ERR_INFO_VALID | cause | field << 4 | source << 12
        info = await self.read("ERR_INFO")
        if info & ERR_INFO_CHECKED != want:
            errors.append(f"ERR_INFO {info:#010x}: cause {info & 0xF} field {info >> 4 & 0xF} "
                          f"source {info >> 12 & 0xF} valid {info >> 31}, expected cause {cause} "
                          f"field {field} source {source} valid 1")
        status = await self.read("STATUS")
        if not status & STATUS_ESCALATED:
            errors.append(f"STATUS {status:#x} without ESCALATED after the fault pair rose")
        escalations = await self.read("CNT_ESCALATE")
        if escalations != 1:
            errors.append(f"CNT_ESCALATE {escalations}, expected 1")
        if await self.read("CNT_MISMATCH") < 1:
            errors.append("CNT_MISMATCH 0 after a mismatch")
        if await self.read("ERR_COUNT") < 1:
            errors.append("ERR_COUNT 0 after a mismatch")

        # Both cores held halted without drain
        if escalation.lead_halt_cycle is None or escalation.trail_halt_cycle is None:
            errors.append("halt_req not high on both cores after escalation")
        errors += escalation.halt_drops
        for core in range(2):
            restore = kt.RESTORE.unpack(int(getattr(dut, f"core{core}_restore_o").value))
            if not restore["halt_req"]:
                errors.append(f"core{core} halt_req low {HOLD_CYCLES} cycles after escalation")
        if int(dut.fault_o.value) != FAULT_ESCALATED:
            errors.append(f"fault_o {dut.fault_o.value} at the end, expected 10 held")

        # Watchdog delay
        if self.case in WATCHDOG_CASES and fired is not None:
            earliest = fired + CRC_WATCHDOG - self.skew - 4
            if escalation.cycle < earliest:
                errors.append(f"watchdog escalation at cycle {escalation.cycle}, only "
                              f"{escalation.cycle - fired} cycles after the fault "
                              f"({self.injector.description}) with CRC_WATCHDOG "
                              f"{CRC_WATCHDOG}")

        errors += self.store_bound_errors()

        # No device read beyond Spike's
        reads = self.env.sets[0].device.read_counts
        spike = self.trace.device_reads()
        extra = {addr: count for addr, count in reads.items() if count > spike.get(addr, 0)}
        if extra:
            errors.append(f"device read more often than in Spike: {extra}")

    def monitor_errors(self):
        monitor = self.monitor
        return (monitor.errors[:12] + monitor.skew_summary() + monitor.set1_errors()
                + monitor.gate_errors(compare=False))

    def store_bound_errors(self):
        """Stores on AXI after an escalation: a prefix of the program's
        stores, holding every surely verified store and none from the
        faulty epoch on (Store Gating, Detection and Escalation)."""
        monitor = self.monitor
        escalation = monitor.escalation.cycle
        stores = plain_stores(self.trace)
        indices = [store[0] for store in stores]
        position = self.lead.position
        drains = [d for d in drain_steps(self.trace, DEVICE_RANGES) if d < position]
        trail_cycles = [entry[0] for entry in monitor.stores[1]]
        lower, upper = verified_bounds(indices, drains, device_store_steps(self.trace, DEVICE_RANGES),
                                       self.fault_step, escalation, trail_cycles)
        presented = sum(1 for cycle in trail_cycles if cycle < escalation)
        upper = min(upper, presented)
        observed = axi_store_beats(self.env.sets[0].image.write_log)
        errors, length = compare_stream([store[1:] for store in stores], observed, "set 0 stores")
        self.env.logger.info(f"stores on AXI after escalation: {length}, expected between "
                             f"{lower} and {upper} (fault step {self.fault_step}, leading core "
                             f"at step {position})")
        if length < lower:
            errors.append(f"{length} stores written, but the first {lower} were verified "
                          f"and must drain after escalation")
        if length > upper:
            errors.append(f"{length} stores written, but only {upper} can be verified (fault "
                          f"step {self.fault_step}): unverified store {_store(stores, upper)} "
                          f"reached AXI")
        return errors


def _store(stores, number):
    if number >= len(stores):
        return "none"
    index, addr, width, value = stores[number]
    return f"step {index} [{addr:#x} {width}B {value:#x}]"


@pyuvm.test()
class LockMismatch(MismatchTest):
    """One directed mismatch, chosen by KUN_CASE, in the trailing core's
    requests or records: fault pair 10, cause and field in ERR_INFO, both
    cores held halted, no unverified store on AXI, verified stores
    drain."""


# -----------------------------------------------------------------------------
# Mode changes
# -----------------------------------------------------------------------------


@pyuvm.test()
class ModeSwitch(LockstepTest):
    """Split mode with a different program per core, a switch to mode 1
    with stores outstanding, a lockstep program from LOCK_PC, and a switch
    back to split in which core 0 finishes that program and core 1 runs it
    again from its entry on set 1. Lockstep exit gives no invalidate, so
    core 1 keeps the lockstep program's lines in its instruction cache and
    must run code that set 1 holds at the same addresses."""

    def make_config(self):
        first = os.environ.get("KUN_PROG0", "stores")
        second = os.environ.get("KUN_PROG1", "fp")
        self.lock_program = os.environ.get("KUN_PROGL", "muldiv")
        return TbConfig(programs=(first, second), seed=run_seed(),
                        latency=env_int("KUN_LATENCY", 40), stall=env_float("KUN_STALL", 0.3))

    def set_split_checks(self, split):
        for axi_set in self.env.sets:
            axi_set.fetch.split = split
            axi_set.data.split = split

    async def wait_halted(self, models, limit=10_000):
        dut = cocotb.top
        for _ in range(limit):
            await RisingEdge(dut.clk_i)
            if all(model.state == 2 and model.halt_ack for model in models):
                return True
        self.errors.append(f"cores not halted within {limit} cycles of the MODE write")
        self.errors += await self.state_dump()
        return False

    split_first = True

    async def body(self):
        self.setup()
        self.set_split_checks(True)
        for core in self.env.cores:
            drop_abandoned_responses(core.model)
        elf, lock_trace = build_program(self.lock_program, out_dir=PROGRAM_DIR)
        lock_entry, lock_segments, _ = load_elf(elf)
        cores = self.env.cores
        split_traces = [core.trace for core in cores]
        image = self.env.sets[0].image
        if self.split_first:
            marks = await self.split_to_lockstep(lock_trace, lock_entry, lock_segments,
                                                 split_traces)
            if marks is None:
                return
        else:
            marks = [0, 0]
            for axi_set in self.env.sets:
                for addr, data in lock_segments:
                    axi_set.image.load(addr, data)
            for core in cores:
                core.model.set_trace(lock_trace, 0)
                core.model.set_resume_count(0)
            self.set_split_checks(False)
            await self.start_lockstep(lock_entry)
        await self.lockstep_to_split(lock_trace, lock_segments, marks)

    async def split_to_lockstep(self, lock_trace, lock_entry, lock_segments, split_traces):
        """Split phase, then the switch to mode 1 with stores outstanding.
        Returns the write log lengths of both sets at the reload."""
        dut = cocotb.top
        cores = self.env.cores
        # Split phase
        await self.program_device_range()
        await self.start_split(tuple(core.entry for core in cores))
        await self.wait_running()
        await ClockCycles(dut.clk_i, env_int("KUN_SWITCH_AFTER", 400))
        for _ in range(5000):
            await RisingEdge(dut.clk_i)
            outstanding = sum(s.data.outstanding_writes for s in self.env.sets)
            if outstanding and not any(core.model.done for core in cores):
                break
        else:
            self.errors.append("no split-mode store outstanding to switch under")
            return None
        self.env.logger.info(f"MODE 1 written with {outstanding} writes outstanding, cores at "
                             f"steps {[core.model.position for core in cores]}")

        # Switch to lockstep
        await self.env.apb.write_pc("LOCK_PC", lock_entry)
        await self.write("SKEW", self.skew)
        self.monitor.expect_entry(self.skew)
        entry_write = self.monitor.cycle
        await self.write("MODE", MODE_DETECT)
        if not await self.wait_halted([core.model for core in cores]):
            return None
        stopped = [core.model.position for core in cores]
        for _ in range(IDLE_CYCLES):
            if any(event[0] > entry_write for core in range(2)
                   for event in self.monitor.restore_events[core]):
                break
            await RisingEdge(dut.clk_i)
        else:
            self.errors.append(f"no restore-port write within {IDLE_CYCLES} cycles of the "
                               f"halt for lockstep entry")
            self.errors += await self.state_dump()
            return None
        busy = [s.data.outstanding_writes + s.data.outstanding_reads + s.fetch.outstanding_reads
                for s in self.env.sets]
        if any(busy):
            self.errors.append(f"restore writes of lockstep entry began with AXI busy {busy}")
            await self.wait_idle(settle=0)
        for index, axi_set in enumerate(self.env.sets):
            stores = [store[1:] for store in plain_stores(split_traces[index])
                      if store[0] < stopped[index]]
            found, length = compare_stream(stores, axi_store_beats(axi_set.image.write_log),
                                           f"set {index} split stores")
            self.errors += found
            if length != len(stores):
                self.errors.append(f"set {index}: {length} stores written before lockstep entry, "
                                   f"core {index} had retired {len(stores)} (stopped at step "
                                   f"{stopped[index]})")
        self.env.logger.info(f"cores halted at steps {stopped} for lockstep entry")

        # Fresh copies of the lockstep program on both sets, as a loader
        # would place them
        marks = [len(s.image.write_log) for s in self.env.sets]
        for axi_set in self.env.sets:
            for addr, data in lock_segments:
                axi_set.image.load(addr, data)
        for core in cores:
            core.model.set_trace(lock_trace, 0)
            core.model.set_resume_count(0)
        self.set_split_checks(False)
        for _ in range(IDLE_CYCLES):
            await RisingEdge(dut.clk_i)
            if self.monitor.armed:
                break
        else:
            self.errors.append(f"leading core not resumed within {IDLE_CYCLES} cycles of the "
                               f"lockstep entry writes")
            self.errors += await self.state_dump()
            return None
        status = await self.wait_running()
        if status & STATUS_MODE != MODE_DETECT:
            self.errors.append(f"STATUS {status:#x} after the switch, expected mode 1")
        return marks

    async def lockstep_to_split(self, lock_trace, lock_segments, marks):
        """Lockstep phase, exit at a third of the lockstep program, and the
        split phase to the end of both programs."""
        dut = cocotb.top
        cores = self.env.cores
        image = self.env.sets[0].image
        lock_start = self.monitor.arm_cycle

        # Lockstep phase, then exit at a third of the program
        exit_step = len(lock_trace.steps) // 3
        last, quiet = self.lead.position, 0
        while self.lead.position < exit_step:
            await ClockCycles(dut.clk_i, 20)
            if self.monitor.escalation.cycle is not None or self.lead.done:
                break
            quiet = 0 if self.lead.position != last else quiet + 20
            last = self.lead.position
            if quiet >= PROGRESS_CYCLES:
                self.errors.append(f"hang in lockstep before the exit point: core 0 at step "
                                   f"{last} of {self.lock_program} for {quiet} cycles")
                self.errors += await self.state_dump()
                return
        if self.monitor.escalation.cycle is not None:
            self.errors.append(f"fault pair rose at cycle {self.monitor.escalation.cycle} in lockstep")
            return
        await self.env.apb.write_pc("SPLIT_PC1", cores[1].entry)
        self.monitor.expect_exit()
        exit_write = self.monitor.cycle
        self.env.logger.info(f"MODE 0 written at cycle {exit_write} with core 0 at step "
                             f"{self.lead.position} of {self.lock_program}")
        await self.write("MODE", 0)
        if not await self.wait_halted([core.model for core in cores]):
            return
        cores[1].model.set_trace(lock_trace, 0)
        cores[1].model.set_resume_count(0)
        self.env.store_monitors[1].board.reset()
        for _ in range(IDLE_CYCLES):
            await RisingEdge(dut.clk_i)
            if not self.monitor.armed:
                break
        else:
            self.errors.append(f"no resume within {IDLE_CYCLES} cycles of the halt for "
                               f"lockstep exit")
            self.errors += await self.state_dump()
            return
        busy = [s.data.outstanding_writes + s.data.outstanding_reads for s in self.env.sets]
        if any(busy):
            self.errors.append(f"cores resumed in split mode with AXI busy {busy}")
        self.set_split_checks(True)
        self.check_exit(exit_write)
        status = await self.wait_running()
        if status & STATUS_MODE != 0:
            self.errors.append(f"STATUS {status:#x} after the exit, expected mode 0")
        self.env.logger.info(f"lockstep exit with core 0 at step {self.lead.position}")

        # Split phase to the end
        finished = await self.wait_done([core.model for core in cores])
        await self.wait_drained(len(plain_stores(lock_trace)) if finished else 0, marks[0])
        self.errors += self.monitor.gate_errors(lock_start, self.monitor.exit_cycle)
        self.errors += self.image_errors(lock_trace, lock_segments, image, marks[0], full=finished)
        self.errors += self.split_set_errors(lock_trace, lock_segments, marks[1], finished)
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            self.errors.append(f"fault_o took {sorted(self.monitor.fault_values)}")
        self.errors += await self.register_errors()
        await self.report_stalls(f"mode switch, lockstep {self.lock_program}")

    def monitor_errors(self):
        monitor = self.monitor
        return monitor.errors[:12] + monitor.skew_summary() + monitor.set1_errors()

    def split_set_errors(self, trace, segments, since, finished):
        image = self.env.sets[1].image
        errors = []
        expected = [store[1:] for store in plain_stores(trace)]
        found, length = compare_stream(expected, axi_store_beats(image.write_log, since),
                                       "set 1 stores")
        errors += found
        if finished and length != len(expected):
            errors.append(f"set 1 stores: {length} of {len(expected)} written")
        if finished:
            model = SetModel(trace, segments, RAM_BASE, RAM_SIZE, DEVICE_BASE, DEVICE_SIZE)
            errors += [f"set 1 memory {e}" for e in model.compare_ram(image.ram)[:10]]
        return errors


@pyuvm.test()
class LockstepExit(ModeSwitch):
    """Mode 1 from START, then a switch to split a third into the program:
    core 0 finishes the program in split mode from the shadow PC and core 1
    runs it again from SPLIT_PC1 on set 1."""

    split_first = False


# -----------------------------------------------------------------------------
# Design review findings
# -----------------------------------------------------------------------------


@pyuvm.test()
class LaneSplitBoundary(LockProgram):
    """A boundary after every instruction, so boundaries fall between the
    lanes of a cycle on dependent pairs. The signatures and shadow must
    still verify the program, and lockstep exit must load core 0 with the
    shadow PC."""

    default_program = "fp"
    policy = {"DIST_MIN": 1, "DIST_MAX": 1}

    async def body(self):
        dut = cocotb.top
        self.setup()
        await self.start_lockstep()
        finished = await self.wait_done([self.lead, self.trail])
        await self.wait_drained(len(plain_stores(self.trace)) if finished else 0)
        self.env.logger.info(f"dependent pairs split across lanes on the leading core: "
                             f"{self.monitor.dependent_pairs}")
        if not self.monitor.dependent_pairs:
            self.errors.append("no cycle held a dependent pair in lanes 0 and 1")
        await self.final_checks(finished)
        if not finished:
            return

        # Exit: core 0 resumes at the shadow PC, checked by its model
        core1 = self.env.cores[1]
        await self.env.apb.write_pc("SPLIT_PC1", core1.entry)
        self.monitor.expect_exit()
        exit_write = self.monitor.cycle
        await self.write("MODE", 0)
        for _ in range(IDLE_CYCLES):
            await RisingEdge(dut.clk_i)
            if self.trail.state == 2 and self.trail.halt_ack:
                break
        self.trail.set_trace(core1.trace, 0)
        self.trail.set_resume_count(0)
        for _ in range(IDLE_CYCLES):
            await RisingEdge(dut.clk_i)
            if not self.monitor.armed:
                break
        else:
            self.errors.append("no resume after the lockstep exit")
            return
        self.check_exit(exit_write)
        self.env.sets[1].data.split = True
        finished = await self.wait_done([self.trail])
        await self.wait_idle()
        if finished:
            image = self.env.sets[1].image
            model = SetModel(core1.trace, core1.segments, RAM_BASE, RAM_SIZE, DEVICE_BASE,
                             DEVICE_SIZE)
            self.errors += [f"set 1 memory {e}" for e in model.compare_ram(image.ram)[:10]]


@pyuvm.test()
class SlowDeviceStores(MismatchTest):
    """Slow write responses behind a run of bracketed device stores, then
    a mismatch on the device load after them: escalation without deadlock,
    every verified device store written once."""

    case = "device_after_stores"

    def make_config(self):
        cfg = TbConfig(programs=("device", "device"), seed=run_seed(),
                       latency=env_int("KUN_LATENCY", 40), stall=env_float("KUN_STALL", 0.3),
                       mode=MODE_DETECT)
        return cfg

    def arm(self):
        self.env.sets[0].data.latency = env_int("KUN_B_LATENCY", 400)
        trace = self.trace
        device_stores = device_store_steps(trace, DEVICE_RANGES)
        runs, current = [], [device_stores[0]]
        for index in device_stores[1:]:
            if index - current[-1] <= 8:
                current.append(index)
            else:
                runs.append(current)
                current = [index]
        runs.append(current)
        longest = max(runs, key=len)
        load = next((s.index for s in trace.steps[longest[-1]:]
                     if s.access is not None and s.access.op == kt.DOP_LOAD
                     and in_ranges(s.access.addr, DEVICE_RANGES)), None)
        if load is None or len(longest) < 16:
            self.errors.append(f"device program has no run of device stores followed by a "
                               f"device load ({len(longest)} stores)")
            return False
        self.env.logger.info(f"{len(longest)} device stores from step {longest[0]}, "
                             f"device load at step {load}")
        self.expected = (ERR_REQ_DATA, FLD_ADDR, SRC_COMPARE)
        self.injector = Injector(self.trail)
        self.injector.now = lambda: self.monitor.cycle
        self.injector.dreq_field(load, "addr", flip(0x8))
        self.fault_step = load
        self.device_run = longest
        return True

    async def escalation_checks(self):
        await super().escalation_checks()
        stores = plain_stores(self.trace)
        written = len(axi_store_beats(self.env.sets[0].image.write_log))
        run = [number for number, store in enumerate(stores) if store[0] in set(self.device_run)]
        drained = sum(1 for number in run if number < written)
        self.env.logger.info(f"device stores of the run written: {drained} of {len(run)}")


@pyuvm.test()
class StoreBufferRun(LockProgram):
    """Store-heavy program with slow memory and heavy backpressure, so the
    store buffer fills and loads forward from it, under every invariant."""

    default_program = "stores"

    def make_config(self):
        cfg = super().make_config()
        cfg.latency = env_int("KUN_LATENCY", 100)
        cfg.stall = env_float("KUN_STALL", 0.5)
        return cfg


@pyuvm.test()
class BracketedDeviceStore(LockProgram):
    """Device stores with every other boundary trigger pushed out. Each
    device store is bracketed by boundaries, so its own epoch verifies, and
    CNT_EPOCHS steps, between the trailing core presenting it and its AW
    handshake, and the store drains soon after the trailing core presents
    it."""

    default_program = "device"
    policy = {"DIST_MIN": 1024, "DIST_MAX": 1024, "STORE_THRESH": 48, "STORE_AGE": 0xFFFF}
    prompt_cycles = 100

    async def body(self):
        self.samples = []
        self.polling = True
        await super().body()

    async def start_lockstep(self, pc=None):
        await super().start_lockstep(pc)
        cocotb.start_soon(self.poll_epochs())

    async def poll_epochs(self):
        """CNT_EPOCHS samples as (first cycle, last cycle, value)."""
        offset = REG_BY_NAME["CNT_EPOCHS"].offset
        while self.polling:
            first = self.monitor.cycle
            value, _ = await self.env.apb.read(offset)
            self.samples.append((first, self.monitor.cycle, value))

    async def final_checks(self, finished):
        self.polling = False
        await super().final_checks(finished)
        stores = plain_stores(self.trace)
        device = set(device_store_steps(self.trace, DEVICE_RANGES))
        aw_cycles = self.monitor.store_aw_cycles()
        trail = self.monitor.stores[1]
        delays = []
        unseen = []
        for number, store in enumerate(stores):
            if store[0] not in device or number >= len(aw_cycles) or number >= len(trail):
                continue
            presented, written = trail[number][0], aw_cycles[number]
            delays.append((written - presented, store[0]))
            before = [value for _, last, value in self.samples if last < presented]
            after = [value for first, _, value in self.samples if first > written]
            if before and after and after[0] <= before[-1]:
                unseen.append(store[0])
        if not delays:
            self.errors.append("no device store reached AXI")
            return
        worst = max(delays)
        self.env.logger.info(f"device store AW after the trailing core presented it: "
                             f"worst {worst[0]} cycles (step {worst[1]}), {len(delays)} stores, "
                             f"{len(self.samples)} CNT_EPOCHS samples")
        late = [entry for entry in delays if entry[0] > self.prompt_cycles]
        if late:
            self.errors.append(f"{len(late)} device stores reached AXI more than "
                               f"{self.prompt_cycles} cycles after the trailing core presented "
                               f"them, worst {worst[0]} at step {worst[1]}")
        if unseen:
            self.errors.append(f"CNT_EPOCHS did not step between the trailing core presenting "
                               f"and AXI writing the device stores of steps {unseen[:8]} "
                               f"({len(unseen)} in all)")
