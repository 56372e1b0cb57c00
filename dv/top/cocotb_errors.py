# =============================================================================
# cocotb_errors.py
# Bus errors and corner cases in split and detection-only lockstep
# =============================================================================

import os
from collections import Counter, deque
from types import SimpleNamespace

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from cocotb_counterexamples import store_beats
from cocotb_lockstep import (DEVICE_RANGES, ESCALATION_CYCLES, HOLD_CYCLES, IDLE_CYCLES,
                             PROGRAM_CYCLES, LockProgram, LockstepTest, env_int, flip)
from cocotb_reset import release_reset_checked, reset_violations
from dv.tb import kun_types as kt
from dv.tb.axi_mem import DEVICE_BASE, DEVICE_SIZE, RAM_BASE, RAM_SIZE
from dv.tb.env import CLOCK_PERIOD_PS, PROGRAM_DIR, KunTest, TbConfig, assert_reset, run_seed
from dv.tb.lockstep import (ERR_REQ_DATA, FLD_DATA, FLD_NONE, SRC_COMPARE, Injector,
                            LockstepMonitor, compare_stream, in_ranges, plain_stores)
from dv.tb.ref_model import (ERR_BUS_WRITE, ERR_INFO_VALID, ERR_SRC_BUS, FAULT_ESCALATED,
                             FAULT_HEALTHY, IRQ_BUS_ERR_BIT, REG_BY_NAME, RESP_DECERR,
                             RESP_OKAY, RESP_SLVERR, STATUS_BUS_ERR, STATUS_ESCALATED,
                             STALL_BUS, STALL_CAUSES, STALL_DRAIN, STALL_NO_SLOT,
                             STALL_SB_FULL, STATUS_MODE, SetModel, bits, cause_names,
                             hall_excess)
from dv.tb.spike_trace import build_program, load_elf

TEST_CYCLES = 300_000
HELD_WRITE_LATENCY = 1_500
SETTLE_CYCLES = 50
ERR_INFO_CHECKED = 0x8000_F0FF
ERR_ACK_TIMEOUT = 11
ERR_FETCH_DEVICE = 13
SRC_STORE_BUFFER = 4
SRC_SEQUENCER = 7
RESP_NAMES = {RESP_SLVERR: "SLVERR", RESP_DECERR: "DECERR"}


def errors_test(cls):
    """Registers a test with a simulation-time watchdog of TEST_CYCLES."""
    return pyuvm.test(timeout_time=TEST_CYCLES * CLOCK_PERIOD_PS, timeout_unit="ps")(cls)


def write_fences(trace):
    """Steps of FENCE with pred.w set and of FENCE.I, which wait for every
    older store's B response."""
    return [step.index for step in trace.steps
            if step.access is not None and step.trap is None
            and (step.access.op == kt.DOP_FENCE and step.access.pred & 1
                 or step.access.op == kt.DOP_FENCE_I)]


def ram_errors(trace, segments, ram, kept):
    """Every byte the program stores to, against the loaded image with only
    the kept (addr, bytes, value) writes applied in order."""
    model = SetModel(trace, segments, RAM_BASE, RAM_SIZE, DEVICE_BASE, DEVICE_SIZE)
    expected = bytearray(model.initial)
    for addr, width, value in kept:
        for byte in range(width):
            offset = addr + byte - RAM_BASE
            if 0 <= offset < RAM_SIZE:
                expected[offset] = value >> (8 * byte) & 0xFF
    errors = []
    for addr in sorted(model.written_addresses()):
        offset = addr - RAM_BASE
        if 0 <= offset < RAM_SIZE and ram[offset] != expected[offset]:
            errors.append(f"memory {addr:#x}: expected {expected[offset]:#04x} got "
                          f"{ram[offset]:#04x}")
    return errors[:10]


# -----------------------------------------------------------------------------
# Base test
# -----------------------------------------------------------------------------


class ErrorTest(LockstepTest):
    """Lockstep start, a write error on a chosen store and the register
    checks of the error log."""

    def make_config(self):
        self.resp = env_int("KUN_RESP", RESP_SLVERR)
        return super().make_config()

    async def until(self, condition, limit, what, healthy=True):
        dut = cocotb.top
        for _ in range(limit):
            if condition():
                return True
            if healthy and self.monitor.escalation.cycle is not None:
                self.errors.append(f"fault pair rose at cycle {self.monitor.escalation.cycle} "
                                   f"while waiting for {what}")
                return False
            await RisingEdge(dut.clk_i)
        self.errors.append(f"{what} not seen within {limit} cycles")
        self.errors += await self.state_dump()
        return False

    def fail_store(self, number):
        """Answers self.resp to the write burst that carries AWID 0 beat
        number. B responses of one ID return in AW order, so the beats are
        counted as the responses are made."""
        image = self.env.sets[0].image
        write_burst = image.write_burst
        self.failed = None
        state = {"beats": len(store_beats(image.write_log))}

        def wrapped(port, awid, addresses, size, beats, lock):
            if awid == 0:
                first = state["beats"]
                state["beats"] += sum(1 for _, strb in beats if strb)
                if self.failed is None and first <= number < state["beats"]:
                    image.fail_next_write(addresses[0], resp=self.resp)
                    self.failed = SimpleNamespace(cycle=self.monitor.cycle, awaddr=addresses[0],
                                                  first=first, beats=state["beats"] - first)
            return write_burst(port, awid, addresses, size, beats, lock)
        image.write_burst = wrapped

    async def registers(self, *names):
        return {name: await self.read(name) for name in names}

    def bus_error_register_errors(self, values, first_error=True):
        """BUS_ERR_ADDR, STATUS.BUS_ERR and, for the first error, ERR_INFO
        and ERR_ADDR after a lockstep write error (AXI4 Masters, Error
        Responses)."""
        errors = []
        awaddr = self.failed.awaddr
        status = values["STATUS"]
        if not status & STATUS_BUS_ERR or not status & STATUS_ESCALATED:
            errors.append(f"STATUS {status:#x}, expected BUS_ERR and ESCALATED")
        if status & STATUS_MODE != 1:
            errors.append(f"STATUS {status:#x} left mode 1 at the escalation")
        bus_addr = values["BUS_ERR_ADDR_LO"] | (values["BUS_ERR_ADDR_HI"] & 0xFF) << 32
        if bus_addr != awaddr:
            errors.append(f"BUS_ERR_ADDR {bus_addr:#x}, expected the AWADDR {awaddr:#x}")
        if not first_error:
            return errors
        info = values["ERR_INFO"]
        want = ERR_INFO_VALID | ERR_BUS_WRITE | FLD_NONE << 4 | SRC_STORE_BUFFER << 12
        if info & ERR_INFO_CHECKED != want:
            errors.append(f"ERR_INFO {info:#010x}: cause {info & 0xF} field {info >> 4 & 0xF} "
                          f"source {info >> 12 & 0xF}, expected cause {ERR_BUS_WRITE} field 0 "
                          f"source {SRC_STORE_BUFFER}")
        if info >> 8 & 0xF != values["BUS_ERR_ADDR_HI"] >> 8 & 0xF:
            errors.append(f"ERR_INFO epoch {info >> 8 & 0xF} differs from the BUS_ERR_ADDR_HI "
                          f"epoch {values['BUS_ERR_ADDR_HI'] >> 8 & 0xF} of the same store")
        err_addr = values["ERR_ADDR_LO"] | (values["ERR_ADDR_HI"] & 0xFF) << 32
        if err_addr != awaddr:
            errors.append(f"ERR_ADDR {err_addr:#x}, expected the AWADDR {awaddr:#x}")
        return errors

    def halt_errors(self):
        """Both cores held halted without drain, the trailing core SKEW
        cycles after the leading core."""
        dut = cocotb.top
        monitor = self.monitor
        escalation = monitor.escalation
        errors = list(escalation.halt_drops)
        rises = [[cycle for cycle in monitor.halt_rises[core] if cycle > monitor.arm_cycle]
                 for core in range(2)]
        if escalation.lead_halt_cycle is None or escalation.trail_halt_cycle is None:
            errors.append("halt_req not high on both cores after the escalation")
        elif len(rises[0]) != 1 or len(rises[1]) != 1 or rises[1][0] - rises[0][0] != self.skew:
            errors.append(f"halt_req rose on core0 at cycles {rises[0]} and on core1 at "
                          f"{rises[1]} after lockstep entry, expected once each and "
                          f"{self.skew} cycles apart (fault pair 10 at cycle "
                          f"{escalation.cycle})")
        for core in range(2):
            restore = kt.RESTORE.unpack(int(getattr(dut, f"core{core}_restore_o").value))
            if not restore["halt_req"] or restore["halt_drain"]:
                errors.append(f"core{core} halt_req {restore['halt_req']} halt_drain "
                              f"{restore['halt_drain']} at the end, expected 1 and 0")
        if int(dut.fault_o.value) != FAULT_ESCALATED:
            errors.append(f"fault_o {dut.fault_o.value} at the end, expected 10")
        return errors

    def irq_errors(self, value):
        dut = cocotb.top
        errors = []
        for core in range(2):
            irq = int(getattr(dut, f"core{core}_irq_o").value)
            if irq >> IRQ_BUS_ERR_BIT & 1 != value:
                errors.append(f"core{core}_irq_o[3] = {irq >> 3 & 1} after the write error, "
                              f"expected {value} with IRQ_EN[0] set")
        return errors

    def stream(self):
        """AWID 0 beats on set 0 against the program's stores. Returns the
        errors, the beats and the beats answered with an error."""
        beats = store_beats(self.env.sets[0].image.write_log)
        expected = [store[1:] for store in plain_stores(self.trace)]
        errors, _ = compare_stream(expected, [beat[:3] for beat in beats], "set 0 stores")
        failed = [number for number, beat in enumerate(beats) if beat[3] != RESP_OKAY]
        want = list(range(self.failed.first, self.failed.first + self.failed.beats)) \
            if self.failed else []
        if failed != want:
            errors.append(f"beats {failed} answered with an error, expected {want}")
        if any(beats[number][3] != self.resp for number in failed):
            errors.append(f"error responses {[beats[n][3] for n in failed]}, expected "
                          f"{self.resp} only")
        return errors, beats, failed

    def memory_errors(self, beats):
        kept = [beat[:3] for beat in beats if beat[3] == RESP_OKAY]
        return ram_errors(self.trace, self.env.cores[0].segments,
                          self.env.sets[0].image.ram, kept)

    async def wait_escalation(self, limit=PROGRAM_CYCLES):
        """Waits for the fault pair. Both programs ending without it, or
        ESCALATION_CYCLES after the injected error, is a failure."""
        dut = cocotb.top
        waited = 0
        while self.monitor.escalation.cycle is None:
            await ClockCycles(dut.clk_i, 10)
            waited += 10
            late = self.failed is not None and self.monitor.cycle - self.failed.cycle > \
                ESCALATION_CYCLES
            ended = self.lead.done and self.trail.done and self.failed is None and waited > 20_000
            if late or ended or waited >= limit:
                self.errors.append(f"no escalation: write error made at cycle "
                                   f"{self.failed.cycle if self.failed else None}, "
                                   f"cores at steps {self.lead.position} and "
                                   f"{self.trail.position}")
                self.errors += await self.state_dump()
                return False
        await ClockCycles(dut.clk_i, HOLD_CYCLES)
        await self.wait_idle()
        return True


# -----------------------------------------------------------------------------
# Write errors in mode 1
# -----------------------------------------------------------------------------


@errors_test
class WriteErrorFence(ErrorTest):
    """A write error on the first store after one write fence and before
    the next (KUN_FENCE picks it), with every boundary trigger but the
    drain points pushed out. The epoch of the failing store holds every
    store older than the fence, so exactly those stores are written, the
    fence is never answered and the cores stay halted."""

    default_program = "fences"
    policy = {"DIST_MIN": 1024, "DIST_MAX": 1024, "STORE_THRESH": 48, "STORE_AGE": 0xFFFF}

    def pick(self):
        trace = self.trace
        fences = write_fences(trace)
        choice = env_int("KUN_FENCE", len(fences) - 2)
        fence = fences[choice]
        previous = fences[choice - 1] if choice else -1
        stores = plain_stores(trace)
        between = [number for number, store in enumerate(stores) if previous < store[0] < fence]
        if not between:
            raise AssertionError(f"no store between the write fences of steps {previous} and "
                                 f"{fence}")
        target = between[0]
        addr, width = stores[target][1], stores[target][2]
        for step in trace.steps[stores[target][0] + 1:fence]:
            access = step.access
            if access is not None and access.op == kt.DOP_LOAD \
                    and access.addr < addr + width and addr < access.addr + (1 << access.size):
                raise AssertionError(f"the load of step {step.index} reads the failing store")
        older = sum(1 for store in stores if store[0] < fence)
        return target, fence, older

    async def body(self):
        self.setup()
        target, fence, older = self.pick()
        self.env.logger.info(f"{RESP_NAMES[self.resp]} on store {target} (step "
                             f"{plain_stores(self.trace)[target][0]}), write fence at step "
                             f"{fence} after {older} stores")
        self.fail_store(target)
        await self.start_lockstep()
        if not await self.wait_escalation():
            return
        errors = self.errors
        failed = self.failed
        escalation = self.monitor.escalation.cycle
        if escalation <= failed.cycle:
            errors.append(f"fault pair rose at cycle {escalation}, before the error response "
                          f"of cycle {failed.cycle}")
        values = await self.registers("STATUS", "ERR_INFO", "ERR_ADDR_LO", "ERR_ADDR_HI",
                                      "ERR_COUNT", "BUS_ERR_ADDR_LO", "BUS_ERR_ADDR_HI",
                                      "CNT_ESCALATE", "CNT_MISMATCH")
        errors += self.bus_error_register_errors(values)
        for name, want in (("ERR_COUNT", 1), ("CNT_ESCALATE", 1), ("CNT_MISMATCH", 0)):
            if values[name] != want:
                errors.append(f"{name} {values[name]}, expected {want}")
        errors += self.irq_errors(1)
        errors += self.halt_errors()
        found, beats, _ = self.stream()
        errors += found
        if len(beats) != older:
            errors.append(f"{len(beats)} stores written, expected the {older} older than the "
                          f"fence of step {fence}")
        errors += self.memory_errors(beats)
        if self.lead.position > fence:
            errors.append(f"core0 retired past the fence of step {fence} to step "
                          f"{self.lead.position}")
        self.env.logger.info(f"error response at cycle {failed.cycle} to AWADDR "
                             f"{failed.awaddr:#x}, fault pair 10 at cycle {escalation}, "
                             f"{len(beats)} stores written, ERR_INFO {values['ERR_INFO']:#010x} "
                             f"BUS_ERR_ADDR_HI {values['BUS_ERR_ADDR_HI']:#x}")


@errors_test
class WriteErrorStream(ErrorTest):
    """A write error half way through a store-heavy program with slow B
    responses, so stores queue behind the 16 outstanding writes and some
    retired ones are not yet verified. The stores written are a prefix of
    the program that ends after the failing store and holds no store the
    trailing core had not presented at the escalation."""

    default_program = "stores"

    async def body(self):
        self.setup()
        self.env.sets[0].data.write_latency = env_int("KUN_B_LATENCY", 300)
        stores = plain_stores(self.trace)
        target = len(stores) // 2
        self.fail_store(target)
        await self.start_lockstep()
        if not await self.wait_escalation():
            return
        errors = self.errors
        failed = self.failed
        escalation = self.monitor.escalation.cycle
        if escalation <= failed.cycle:
            errors.append(f"fault pair rose at cycle {escalation}, before the error response "
                          f"of cycle {failed.cycle}")
        values = await self.registers("STATUS", "ERR_INFO", "ERR_ADDR_LO", "ERR_ADDR_HI",
                                      "ERR_COUNT", "BUS_ERR_ADDR_LO", "BUS_ERR_ADDR_HI",
                                      "CNT_ESCALATE", "CNT_MISMATCH")
        errors += self.bus_error_register_errors(values)
        for name, want in (("ERR_COUNT", 1), ("CNT_ESCALATE", 1), ("CNT_MISMATCH", 0)):
            if values[name] != want:
                errors.append(f"{name} {values[name]}, expected {want}")
        errors += self.irq_errors(1)
        errors += self.halt_errors()
        found, beats, _ = self.stream()
        errors += found
        presented = sum(1 for entry in self.monitor.stores[1] if entry[0] < escalation)
        if len(beats) < failed.first + failed.beats:
            errors.append(f"{len(beats)} stores written, fewer than the failing burst's end "
                          f"{failed.first + failed.beats}")
        if len(beats) > presented:
            errors.append(f"{len(beats)} stores written, but the trailing core had presented "
                          f"only {presented} at the escalation")
        errors += self.memory_errors(beats)
        after = sum(1 for cycle in self.monitor.store_aw_cycles() if cycle > escalation)
        self.env.logger.info(f"{RESP_NAMES[self.resp]} on store {target} at cycle "
                             f"{failed.cycle}, fault pair 10 at cycle {escalation}, "
                             f"{len(beats)} stores written ({after} after the escalation), "
                             f"core0 presented {len(self.monitor.stores[0])}, core1 "
                             f"{presented} before the escalation")


@errors_test
class MismatchThenWriteError(ErrorTest):
    """A verified store is held on AXI by a slow B response, a mismatch in
    a later store's data escalates, and the held store is then answered
    with an error. ERR_INFO keeps the mismatch, ERR_COUNT counts the write
    error, CNT_ESCALATE stays 1 and no unverified store reaches AXI."""

    default_program = "stores"

    async def body(self):
        dut = cocotb.top
        self.setup()
        data = self.env.sets[0].data
        stores = plain_stores(self.trace)
        await self.start_lockstep()
        third = len(self.trace.steps) // 3
        if not await self.until(lambda: self.lead.position >= third, PROGRAM_CYCLES,
                                f"core0 at step {third}"):
            return

        # Hold the B responses of the next store writes
        held_from = self.monitor.cycle
        data.write_latency = HELD_WRITE_LATENCY
        aw = self.monitor.store_aw_cycles
        number = len(aw())
        if not await self.until(lambda: len(aw()) > number, IDLE_CYCLES,
                                "a store write after the B responses were held"):
            return
        self.fail_store(number)

        # Mismatch on a store the trailing core has not presented yet
        fault = len(self.monitor.stores[1]) + 2
        if fault >= len(stores):
            self.errors.append("no store left for the mismatch")
            return
        step = stores[fault][0]
        injector = Injector(self.trail)
        injector.now = lambda: self.monitor.cycle
        injector.dreq_field(step, "data", flip(1))
        if not await self.until(lambda: self.monitor.escalation.cycle is not None,
                                HELD_WRITE_LATENCY, "the escalation on the mismatch",
                                healthy=False):
            return
        escalation = self.monitor.escalation.cycle
        await ClockCycles(dut.clk_i, SETTLE_CYCLES)
        first = await self.registers("STATUS", "ERR_INFO", "ERR_ADDR_LO", "ERR_ADDR_HI",
                                     "ERR_COUNT")
        if not await self.until(lambda: self.failed is not None, 2 * HELD_WRITE_LATENCY,
                                "the error response of the held store", healthy=False):
            return
        data.write_latency = None
        failed = self.failed
        await ClockCycles(dut.clk_i, SETTLE_CYCLES)
        values = await self.registers("STATUS", "ERR_INFO", "ERR_ADDR_LO", "ERR_ADDR_HI",
                                      "ERR_COUNT", "BUS_ERR_ADDR_LO", "BUS_ERR_ADDR_HI",
                                      "CNT_ESCALATE")
        await ClockCycles(dut.clk_i, HOLD_CYCLES)
        await self.wait_idle()

        errors = self.errors
        self.env.logger.info(f"held B from cycle {held_from}, store {number} on AXI, mismatch "
                             f"on store {fault} (step {step}) fired at cycle "
                             f"{injector.fired_cycle}, fault pair 10 at cycle {escalation}, "
                             f"{RESP_NAMES[self.resp]} made at cycle {failed.cycle} to AWADDR "
                             f"{failed.awaddr:#x}; ERR_INFO {first['ERR_INFO']:#010x} "
                             f"ERR_COUNT {first['ERR_COUNT']} before it, "
                             f"{values['ERR_INFO']:#010x} and {values['ERR_COUNT']} after")
        if failed.cycle <= escalation:
            errors.append(f"the error response came at cycle {failed.cycle}, before the "
                          f"mismatch escalated at cycle {escalation}")
        want = ERR_INFO_VALID | ERR_REQ_DATA | FLD_DATA << 4 | SRC_COMPARE << 12
        if first["ERR_INFO"] & ERR_INFO_CHECKED != want:
            errors.append(f"ERR_INFO {first['ERR_INFO']:#010x} after the mismatch, expected "
                          f"cause {ERR_REQ_DATA} field {FLD_DATA} source {SRC_COMPARE}")
        if first["STATUS"] & STATUS_BUS_ERR:
            errors.append(f"STATUS {first['STATUS']:#x} shows BUS_ERR before the write error")
        for name in ("ERR_INFO", "ERR_ADDR_LO", "ERR_ADDR_HI"):
            if values[name] != first[name]:
                errors.append(f"{name} changed from {first[name]:#x} to {values[name]:#x} at "
                              f"the write error, the first error must stay logged")
        if values["ERR_COUNT"] != first["ERR_COUNT"] + 1:
            errors.append(f"ERR_COUNT {first['ERR_COUNT']} before the write error and "
                          f"{values['ERR_COUNT']} after, expected one more")
        if values["CNT_ESCALATE"] != 1:
            errors.append(f"CNT_ESCALATE {values['CNT_ESCALATE']}, expected 1")
        errors += self.bus_error_register_errors(values, first_error=False)
        errors += self.irq_errors(1)
        errors += self.halt_errors()
        found, beats, _ = self.stream()
        errors += found
        presented = sum(1 for entry in self.monitor.stores[1] if entry[0] < escalation)
        upper = min(fault, presented)
        if len(beats) > upper:
            errors.append(f"{len(beats)} stores written, but store {fault} holds the mismatch "
                          f"and the trailing core had presented {presented}: unverified "
                          f"store {len(beats) - 1} reached AXI")
        if len(beats) < failed.first + failed.beats:
            errors.append(f"{len(beats)} stores written, fewer than the held burst's end "
                          f"{failed.first + failed.beats}")
        errors += self.memory_errors(beats)

    def monitor_errors(self):
        monitor = self.monitor
        return (monitor.errors[:12] + monitor.skew_summary() + monitor.set1_errors()
                + monitor.gate_errors(compare=False))


# -----------------------------------------------------------------------------
# Interrupt in the boundary cycle
# -----------------------------------------------------------------------------


LANE0_LAST = 246
LANE1_LAST = 494
LANE0_VALID = 247
LANE1_VALID = 495


def retired(word):
    """Instructions completed by one retire_i word."""
    count = 0
    for valid, last in ((LANE0_VALID, LANE0_LAST), (LANE1_VALID, LANE1_LAST)):
        if word >> valid & 1 and word >> last & 1:
            count += 1
    return count


class IrqWatch:
    """Per core, the retirement count from the retire_i port and every
    change of irq_o with the count at which the core first sees it. A core
    that takes an interrupt takes it before the next instruction it
    completes, so that count names the instruction."""

    def __init__(self, dut, distance):
        self.dut = dut
        self.distance = distance
        self.edge = 0
        self.counts = [0, 0]
        self.changes = ([], [])
        self.boundaries = []
        self.last_irq = [0, 0]

    def start(self):
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        ports = [(getattr(dut, f"core{core}_retire_i"), getattr(dut, f"core{core}_irq_o"))
                 for core in range(2)]
        while True:
            await RisingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                continue
            self.edge += 1
            for core, (retire, irq) in enumerate(ports):
                before = self.counts[core]
                self.counts[core] += retired(int(retire.value))
                if core == 0 and before // self.distance != self.counts[0] // self.distance:
                    self.boundaries.append(self.edge)
                value = int(irq.value)
                if value != self.last_irq[core]:
                    self.changes[core].append((self.edge, value, self.counts[core]))
                    self.last_irq[core] = value

    def offsets(self):
        """Edge of each leading-core change less the edge of the nearest
        distance boundary."""
        result = []
        for edge, _, _ in self.changes[0]:
            if self.boundaries:
                nearest = min(self.boundaries, key=lambda b: abs(b - edge))
                result.append(edge - nearest)
        return result


# Sweeps of irq0_i changes around a boundary
SWEEP_EVERY = 3
SWEEP_AHEAD = 6
SWEEP_AFTER = 3


@errors_test
class InterruptAtBoundary(LockProgram):
    """Only the distance trigger places boundaries, every 16 instructions,
    and irq0_i changes are aimed at the cycles around each one, with
    irq1_i changing too. Both cores must see every change at the same
    retirement count and SKEW cycles apart, and the program must verify
    with no mismatch. The models take no interrupt, because the programs
    keep mie at 0, so the count at which each core first sees a change
    stands for the instruction it would be taken on."""

    default_program = "muldiv"
    distance = 16
    policy = {"DIST_MIN": 16, "DIST_MAX": 16, "MARK1": 0xFFFF_FFFF, "MARK2": 0xFFFF_FFFF,
              "STORE_THRESH": 48, "STORE_AGE": 2048}

    async def body(self):
        self.setup()
        self.watch = IrqWatch(cocotb.top, self.distance)
        self.watch.start()
        await self.start_lockstep()
        self.irq_changes = 0
        aimer = cocotb.start_soon(self.aim())
        finished = await self.wait_done([self.lead, self.trail])
        aimer.cancel()
        await self.wait_drained(len(plain_stores(self.trace)) if finished else 0)
        await self.final_checks(finished)
        self.errors += self.interrupt_errors(finished)
        epochs = await self.read("CNT_EPOCHS")
        least = len(self.trace.steps) // self.distance
        if finished and epochs < least:
            self.errors.append(f"CNT_EPOCHS {epochs} for {len(self.trace.steps)} instructions "
                               f"at a distance of {self.distance}, expected at least {least}")

    async def aim(self):
        """Changes irq0_i when core0 is a few instructions short of the next
        distance boundary, after a random wait of up to four cycles. At
        every SWEEP_EVERY-th boundary irq0_i changes in every cycle instead,
        from SWEEP_AHEAD instructions short of it until SWEEP_AFTER cycles
        after core0 crossed it. The synchronizer delay puts a single aimed
        change at least two cycles after the point it was aimed at, so
        without the sweeps a program that retires the last instructions
        before a boundary in a burst never sees a change just after one."""
        dut = cocotb.top
        watch = self.watch
        target = self.distance
        number = 0
        while True:
            await RisingEdge(dut.clk_i)
            sweep = number % SWEEP_EVERY == SWEEP_EVERY - 1
            ahead = SWEEP_AHEAD if sweep else self.random.randrange(0, 4)
            if watch.counts[0] < target - ahead:
                continue
            if sweep:
                await self.sweep(target)
            else:
                await ClockCycles(dut.clk_i, self.random.randrange(0, 5))
                self.change_irqs()
            number += 1
            target = (watch.counts[0] // self.distance + 1) * self.distance

    async def sweep(self, target):
        dut = cocotb.top
        after = None
        while after is None or after > 0:
            self.change_irqs()
            await RisingEdge(dut.clk_i)
            if after is not None:
                after -= 1
            elif self.watch.counts[0] >= target:
                after = SWEEP_AFTER

    def change_irqs(self):
        dut = cocotb.top
        value = int(dut.irq0_i.value)
        dut.irq0_i.value = value ^ self.random.randrange(1, 8)
        dut.irq1_i.value = self.random.randrange(8)
        self.irq_changes += 1

    def interrupt_errors(self, finished):
        errors = []
        lead, trail = self.watch.changes
        if finished and len(lead) != len(trail):
            errors.append(f"core0 saw {len(lead)} irq_o changes and core1 {len(trail)}")
        for number, (first, second) in enumerate(zip(lead, trail)):
            if first[1:] != second[1:] or second[0] - first[0] != self.skew:
                errors.append(f"irq_o change {number}: core0 saw {first[1]:#x} at edge "
                              f"{first[0]} after {first[2]} instructions, core1 saw "
                              f"{second[1]:#x} at edge {second[0]} after {second[2]}")
                break
        histogram = Counter(self.watch.offsets())
        near = {offset: histogram.get(offset, 0) for offset in range(-4, 5)}
        self.env.logger.info(f"irq_o changes {len(lead)}, distance boundaries "
                             f"{len(self.watch.boundaries)}, changes by cycle offset from the "
                             f"nearest boundary {near}")
        missing = [offset for offset in range(-2, 3) if not histogram.get(offset)]
        if missing:
            errors.append(f"no irq_o change fell {missing} cycles from a boundary")
        return errors


# -----------------------------------------------------------------------------
# Reset in lockstep
# -----------------------------------------------------------------------------


READY_OUTPUTS = ["core0_dreq_ready_o", "core0_freq_ready_o", "core1_dreq_ready_o",
                 "core1_freq_ready_o"]
AXI_READY_OUTPUTS = [f"{prefix}_axi_rready_o" for prefix in ("m0f", "m0d", "m1f", "m1d")] + \
                    [f"{prefix}_axi_bready_o" for prefix in ("m0d", "m1d")]
RESET_REGISTERS = ["MODE", "STATUS", "SKEW", "IRQ_EN", "LOCK_PC_LO", "DIST_MIN", "STORE_THRESH",
                   "ERR_INFO", "ERR_COUNT", "BUS_ERR_ADDR_LO", "CNT_EPOCHS", "CNT_MISMATCH",
                   "CNT_ESCALATE"] + [f"CNT_STALL{k}" for k in range(7)]


@errors_test
class ResetInLockstep(LockstepTest):
    """Reset with store writes and reads in flight in mode 1 and an APB
    read open, an APB write in the first cycle after reset, then two
    different programs in split mode from the reset state."""

    default_program = "stores"

    async def body(self):
        dut = cocotb.top
        self.setup()
        await self.start_lockstep()
        sets = self.env.sets
        third = len(self.trace.steps) // 3

        def busy():
            return self.lead.position >= third and sets[0].data.outstanding_writes \
                and sets[0].data.outstanding_reads + sets[0].fetch.outstanding_reads
        if not await self.until(busy, PROGRAM_CYCLES, "a write and a read in flight"):
            return
        apb_task = cocotb.start_soon(self.env.apb.read(REG_BY_NAME["CNT_CYCLES"].offset))
        await RisingEdge(dut.clk_i)
        self.errors += self.monitor_errors()
        self.monitor._task.cancel()
        written = len(store_beats(sets[0].image.write_log))
        self.env.logger.info(f"reset with core0 at step {self.lead.position}, {written} stores "
                             f"written, set 0 writes {sets[0].data.outstanding_writes} reads "
                             f"{sets[0].data.outstanding_reads} fetches "
                             f"{sets[0].fetch.outstanding_reads} outstanding")

        # Reset, outputs against the reset table
        await assert_reset(dut)
        await ReadOnly()
        found = reset_violations(dut)
        if found:
            self.errors.append("at reset assertion: " + "; ".join(found[:8]))
        await RisingEdge(dut.clk_i)
        apb_task.cancel()
        self.env.apb.idle()
        self.env.apb.lock = type(self.env.apb.lock)()
        programs = self.load_split_programs()
        for cycle in range(8):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            found = reset_violations(dut)
            if found:
                self.errors.append(f"reset cycle {cycle}: " + "; ".join(found[:8]))
                break
        await release_reset_checked(dut, self.errors)

        # First cycle after reset: readies low, APB setup accepted
        readies = cocotb.start_soon(self.first_cycles())
        pattern = 0x5A5A_0123
        slverr = await self.env.apb.write(REG_BY_NAME["MARK1"].offset, pattern)
        value, read_error = await self.env.apb.read(REG_BY_NAME["MARK1"].offset)
        if slverr or read_error or value != pattern:
            self.errors.append(f"MARK1 write in the first cycle after reset: PSLVERR {slverr}, "
                               f"read back {value:#x}")
        await readies
        self.env.regs.reset()
        self.env.regs.write(REG_BY_NAME["MARK1"].offset, pattern)
        for name in RESET_REGISTERS:
            value = await self.read(name)
            if value != REG_BY_NAME[name].reset:
                self.errors.append(f"{name} {value:#x} after reset, expected "
                                   f"{REG_BY_NAME[name].reset:#x}")

        # Split mode from the reset state
        cocotb.start_soon(self.watch_fault_pair(FAULT_HEALTHY))
        for axi_set in sets:
            axi_set.fetch.split = True
            axi_set.data.split = True
        await self.program_device_range()
        await self.start_split(tuple(program.entry for program in programs))
        await self.wait_running()
        models = [core.model for core in self.env.cores]
        finished = await self.wait_done(models, stop_on_fault=False)
        await self.wait_axi_idle()
        self.errors += self.program_errors() if finished else self.model_errors()

    def load_split_programs(self):
        """Clears both sets as a system reset would and loads one program
        per core."""
        names = (os.environ.get("KUN_PROG0", "fp"), os.environ.get("KUN_PROG1", "csr"))
        programs = []
        for index, name in enumerate(names):
            elf, trace = build_program(name, out_dir=PROGRAM_DIR)
            entry, segments, _ = load_elf(elf)
            program = SimpleNamespace(trace=trace, segments=segments, entry=entry)
            programs.append(program)
            axi_set = self.env.sets[index]
            axi_set.reset()
            image = axi_set.image
            image.ram[:] = bytes(len(image.ram))
            image.device.store[:] = bytes(len(image.device.store))
            image.device.read_counts.clear()
            image.write_log.clear()
            image.read_log.clear()
            image.reservations.clear()
            for addr, data in segments:
                image.load(addr, data)
            self.env.cores[index].model.set_trace(trace, 0)
            self.env.boards[index].program = program
        return programs

    async def first_cycles(self):
        """The ready outputs in the first two cycles after reset (Clock and
        Reset, AXI4 Masters)."""
        dut = cocotb.top
        await ReadOnly()
        low = [name for name in READY_OUTPUTS + AXI_READY_OUTPUTS
               if int(getattr(dut, name).value)]
        if low:
            self.errors.append(f"high in the first cycle after reset: {low}")
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        high = [name for name in AXI_READY_OUTPUTS if not int(getattr(dut, name).value)]
        if high:
            self.errors.append(f"low in the second cycle after reset: {high}")

    async def until(self, condition, limit, what):
        dut = cocotb.top
        for _ in range(limit):
            if condition():
                return True
            await RisingEdge(dut.clk_i)
        self.errors.append(f"{what} not seen within {limit} cycles")
        return False

    def extra_checks(self):
        return []


# -----------------------------------------------------------------------------
# Stall counters
# -----------------------------------------------------------------------------


DRAIN_OPS = {kt.DOP_AMO, kt.DOP_LR, kt.DOP_SC, kt.DOP_FENCE, kt.DOP_FENCE_I}
STORE_BUFFER_DEPTH = 64
REQUEST_QUEUE_DEPTH = 2
AXI_OUTSTANDING = 16
STORE_ID = 0

# A B response frees its store buffer entries within this many cycles. The
# specification gives no cycle, so a stall cycle this close to a response with
# the buffer at the depth may fall under cause 2 or the full buffer's cause.
FREE_SLACK = 4

# Kinds of stall cycle, each with the causes it may be counted under
STALL_KINDS = {
    "drain_point":  bits(STALL_DRAIN),
    "hold":         bits(STALL_NO_SLOT),
    "full_soc":     bits(STALL_BUS),
    "full_drain":   bits(STALL_SB_FULL),
    "full_either":  bits(STALL_SB_FULL, STALL_BUS),
    "maybe_soc":    bits(STALL_NO_SLOT, STALL_BUS),
    "maybe_drain":  bits(STALL_NO_SLOT, STALL_SB_FULL),
    "maybe_either": bits(STALL_NO_SLOT, STALL_SB_FULL, STALL_BUS),
    "other":        bits(STALL_BUS),
    "short_queue":  bits(STALL_BUS),
}


class StallWatch:
    """Leading-core stall cycles (dreq_valid_i high, dreq_ready_o low) with
    the causes the counter table allows each one, decided by the request at
    the head of the leading core's request queue. The port's ready is low
    only while that queue is full, so in a stall cycle it holds the last two
    requests the port took, and the older one is the head. The head leaves
    the queue in a stall cycle exactly when ready is high in the next cycle,
    and such a cycle falls under cause 6. The store buffer count is the
    stores the port took, less those still in the queue, less the beats of
    AWID 0 writes whose B response has been taken.

    A full-buffer cycle is cause 6 when AW waits on an AWID 0 write or W on
    a beat of one, and cause 0 when AW and W wait on nothing and fewer than
    AXI_OUTSTANDING - 1 writes are outstanding. AW or W waiting on an
    atomic, or the writes at the limit with an entry not yet on AW, may be
    either, because whether the next entry has verified is not visible."""

    def __init__(self, dut, ranges):
        self.dut = dut
        self.ranges = ranges
        self.kinds = Counter()
        self.pending = None
        self.queue = deque(maxlen=REQUEST_QUEUE_DEPTH)
        self.stores = 0
        self.freed = 0
        self.freed_history = deque([0] * (FREE_SLACK + 1), maxlen=FREE_SLACK + 1)
        self.bursts = deque()
        self.w_owners = deque()
        self.outstanding = 0
        self.written = 0
        self.peak = 0
        self.head_ops = Counter()

    @property
    def cycles(self):
        return sum(self.kinds.values())

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def masks(self):
        return [STALL_KINDS[kind] for kind, count in self.kinds.items() for _ in range(count)]

    def bounds(self):
        """Fewest and most cycles that each cause may hold."""
        low = [0] * len(STALL_CAUSES)
        high = [0] * len(STALL_CAUSES)
        for kind, count in self.kinds.items():
            mask = STALL_KINDS[kind]
            for k in range(len(STALL_CAUSES)):
                if mask >> k & 1:
                    high[k] += count
                    if mask == 1 << k:
                        low[k] += count
        return low, high

    def drain_kind(self, aw, w, entries):
        aw_valid, aw_ready, aw_id = aw
        w_valid, w_ready = w
        aw_held = aw_valid and not aw_ready
        w_held = w_valid and not w_ready
        w_owner = self.w_owners[0][0] if self.w_owners else (aw_id if aw_valid else None)
        unwritten = entries > self.written
        at_limit = self.outstanding >= AXI_OUTSTANDING - 1 and not aw_valid and unwritten
        if (aw_held and aw_id == STORE_ID) or (w_held and w_owner == STORE_ID):
            return "soc"
        if aw_held or w_held or at_limit:
            return "either"
        return "drain"

    def classify(self, aw, w):
        if len(self.queue) < REQUEST_QUEUE_DEPTH:
            return "short_queue"
        op, addr = self.queue[0]
        self.head_ops[op] += 1
        if op != kt.DOP_STORE and (op in DRAIN_OPS or in_ranges(addr, self.ranges)):
            return "drain_point"
        if op != kt.DOP_STORE:
            return "other"
        queued = sum(1 for queued_op, _ in self.queue if queued_op == kt.DOP_STORE)
        least = self.stores - queued - self.freed
        most = self.stores - queued - self.freed_history[0]
        if least >= STORE_BUFFER_DEPTH:
            return "full_" + self.drain_kind(aw, w, least)
        if most >= STORE_BUFFER_DEPTH:
            return "maybe_" + self.drain_kind(aw, w, least)
        return "hold"

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                continue
            valid = int(dut.core0_dreq_valid_i.value)
            ready = int(dut.core0_dreq_ready_o.value)
            aw_valid = int(dut.m0d_axi_awvalid_o.value)
            aw = (aw_valid, int(dut.m0d_axi_awready_i.value),
                  int(dut.m0d_axi_awid_o.value) if aw_valid else None)
            w = (int(dut.m0d_axi_wvalid_o.value), int(dut.m0d_axi_wready_i.value))

            # The previous stall cycle, now that this cycle's ready tells
            # whether the queue head left in it
            if self.pending is not None:
                self.kinds["other" if ready and self.pending != "short_queue" else
                           self.pending] += 1
                self.pending = None

            request = kt.DREQ.unpack(int(dut.core0_dreq_i.value)) if valid else None
            if valid and not ready:
                self.pending = self.classify(aw, w)

            # Queue, store buffer and write channels after this edge
            if valid and ready:
                self.queue.append((request["op"], request["addr"]))
                self.stores += request["op"] == kt.DOP_STORE
            if aw[0] and aw[1]:
                beats = int(dut.m0d_axi_awlen_o.value) + 1
                self.outstanding += 1
                self.bursts.append((aw[2], beats))
                self.w_owners.append([aw[2], beats])
                if aw[2] == STORE_ID:
                    self.written += beats
            if w[0] and w[1] and self.w_owners:
                self.w_owners[0][1] -= 1
                if not self.w_owners[0][1]:
                    self.w_owners.popleft()
            if int(dut.m0d_axi_bvalid_i.value) and int(dut.m0d_axi_bready_o.value) \
                    and self.bursts:
                ident, beats = self.bursts.popleft()
                self.outstanding -= 1
                if ident == STORE_ID:
                    self.freed += beats
                    self.written -= beats
            self.freed_history.append(self.freed)
            self.peak = max(self.peak, self.stores - self.freed)


@errors_test
class SlowWriteResponses(LockProgram):
    """A lockstep program whose B responses take KUN_B_LATENCY cycles, so
    the store buffer fills with stores written but not acknowledged. The
    program must verify and drain as in LockProgram."""

    default_program = "traps"

    def setup(self):
        super().setup()
        self.env.sets[0].data.write_latency = env_int("KUN_B_LATENCY", 150)


@errors_test
class StallCauses(SlowWriteResponses):
    """SlowWriteResponses with the stall counters checked. They must sum to
    the leading core's stall cycles, each cause must hold no fewer cycles
    than those only it allows and no more than those it may take, and some
    choice of one allowed cause per cycle must give exactly the values read.
    A full-buffer cycle held by the SoC counted in cause 0, or one held by
    the subsystem counted in cause 6, fails the run."""

    def setup(self):
        super().setup()
        self.stall_watch = StallWatch(cocotb.top, DEVICE_RANGES)
        self.stall_watch.start()

    async def final_checks(self, finished):
        await super().final_checks(finished)
        watch = self.stall_watch
        counters = [await self.read(f"CNT_STALL{k}") for k in range(len(STALL_CAUSES))]
        low, high = watch.bounds()
        kinds = ", ".join(f"{kind} {watch.kinds[kind]}" for kind in STALL_KINDS)
        self.env.logger.info(f"stall cycles {watch.cycles} by kind: {kinds}; queue head ops "
                             f"{dict(sorted(watch.head_ops.items()))}; store count peak "
                             f"{watch.peak}; CNT_STALL0-6 {counters}, bounds {low} to {high}")
        errors = self.errors
        if watch.kinds["short_queue"]:
            errors.append(f"{watch.kinds['short_queue']} stall cycles with fewer than "
                          f"{REQUEST_QUEUE_DEPTH} requests taken since the queue was empty")
        if sum(counters) != watch.cycles:
            errors.append(f"CNT_STALL0-6 sum to {sum(counters)}, the leading core's request "
                          f"was held for {watch.cycles} cycles")
            return
        for k, name in enumerate(STALL_CAUSES):
            if not low[k] <= counters[k] <= high[k]:
                errors.append(f"CNT_STALL{k} ({name}) {counters[k]}, expected {low[k]} to "
                              f"{high[k]} from the port signals ({kinds})")
        excess = hall_excess(counters, watch.masks())
        if excess is not None:
            subset, claimed, allowed = excess
            errors.append(f"CNT_STALL0-6 {counters} put {claimed} cycles in causes "
                          f"{cause_names(subset)}, where at most {allowed} may fall ({kinds})")


# -----------------------------------------------------------------------------
# Device fetch in lockstep
# -----------------------------------------------------------------------------


@errors_test
class DeviceFetch(KunTest):
    """Both cores fetch a RAM line, a device line and another RAM line in
    mode 1. The device line is answered with eight error beats of zero
    data and no AXI read, logged with cause 13, and nothing escalates."""

    def make_config(self):
        return TbConfig(seed=run_seed(), stall=0.3, latency=40)

    async def body(self):
        dut = cocotb.top
        skew = env_int("KUN_SKEW", 3)
        image = self.env.sets[0].image
        for offset in range(0, 0x400, 8):
            word = (offset * 0x9E37_79B9_7F4A_7C15) & (2**64 - 1)
            image.load(RAM_BASE + offset, word.to_bytes(8, "little"))
        lines = [RAM_BASE, DEVICE_BASE + 0x40, RAM_BASE + 0x40]
        for core in self.env.cores:
            core.fetch_lines = list(lines)
        monitor = LockstepMonitor(dut, skew)
        monitor.start()
        await self.program_device_range()
        await self.env.apb.write_pc("LOCK_PC", RAM_BASE)
        await self.env.apb.write_reg("SKEW", skew)
        await self.env.apb.write_reg("MODE", 1)
        monitor.expect_entry(skew)
        await self.env.apb.write_reg("CTRL", 1)
        await self.wait_running()
        for _ in range(IDLE_CYCLES // 10):
            if all(len(core.completed) >= len(lines) for core in self.env.cores):
                break
            await ClockCycles(dut.clk_i, 10)
        await ClockCycles(dut.clk_i, 100)

        errors = self.errors
        reads = [record for record in image.read_log if record.port == "m0f"]
        if any(in_ranges(record.addr, DEVICE_RANGES) for record in reads):
            errors.append(f"device line read on AXI: {[hex(r.addr) for r in reads]}")
        if self.env.sets[1].image.read_log:
            errors.append("AXI set 1 carried a read in lockstep")
        for core in self.env.cores:
            errors += core.errors
            completed = dict(core.completed)
            for line in lines:
                beats = completed.get(line)
                if beats is None:
                    errors.append(f"core{core.core} line {line:#x} not answered")
                    continue
                if in_ranges(line, DEVICE_RANGES):
                    if len(beats) != 8 or any(data or not err for data, err in beats):
                        errors.append(f"core{core.core} device line {line:#x}: beats {beats}, "
                                      f"expected 8 with err set and zero data")
                else:
                    words = [int.from_bytes(image.read_bytes(line + 8 * n, 8), "little")
                             for n in range(8)]
                    if [data for data, _ in beats] != words or any(err for _, err in beats):
                        errors.append(f"core{core.core} line {line:#x} returned wrong data")
        values = {name: await self.env.apb.read_reg(name)
                  for name in ("ERR_INFO", "ERR_ADDR_LO", "ERR_COUNT", "STATUS",
                               "CNT_ESCALATE", "CNT_MISMATCH")}
        info = values["ERR_INFO"]
        want = ERR_INFO_VALID | ERR_FETCH_DEVICE | FLD_NONE << 4 | ERR_SRC_BUS << 12
        if info & ERR_INFO_CHECKED != want:
            errors.append(f"ERR_INFO {info:#010x}, expected VALID, cause {ERR_FETCH_DEVICE}, "
                          f"field 0 and source {ERR_SRC_BUS}")
        if values["STATUS"] & STATUS_ESCALATED or values["CNT_ESCALATE"]:
            errors.append(f"STATUS {values['STATUS']:#x} CNT_ESCALATE {values['CNT_ESCALATE']} "
                          f"after a device fetch, which must not escalate")
        if values["CNT_MISMATCH"]:
            errors.append(f"CNT_MISMATCH {values['CNT_MISMATCH']} for equal fetches")
        if monitor.fault_values != {FAULT_HEALTHY}:
            errors.append(f"fault_o took {sorted(monitor.fault_values)}")
        errors += monitor.errors[:8] + monitor.skew_summary() + monitor.set1_errors()
        self.env.logger.info(f"device fetch: ERR_INFO {info:#010x}, ERR_ADDR_LO "
                             f"{values['ERR_ADDR_LO']:#x}, ERR_COUNT {values['ERR_COUNT']}")


# -----------------------------------------------------------------------------
# Acknowledge timeout
# -----------------------------------------------------------------------------


ACK_TIMEOUT = 64

# Cycles from the expiry of ACK_TIMEOUT to the fault pair. The specification
# gives no figure, so a short register path is allowed.
ESCALATE_SLACK = 4


@errors_test
class AckTimeout(KunTest):
    """Core 1 never acknowledges the draining halt of a mode change, the
    entry to mode 1 from split mode (KUN_MODE=0) or the exit from mode 1
    (KUN_MODE=1), with no AXI traffic. ACK_TIMEOUT cycles after its
    halt_req rose the block escalates with cause 11, clears halt_drain,
    holds both cores halted with no restore write, pc_load or inv_req, and
    leaves STATUS[1:0] at the start mode."""

    def make_config(self):
        return TbConfig(seed=run_seed(), stall=0.3, latency=40)

    async def body(self):
        dut = cocotb.top
        apb = self.env.apb
        cores = self.env.cores
        start_mode = env_int("KUN_MODE", 0)
        skew = env_int("KUN_SKEW", 2)
        monitor = LockstepMonitor(dut, skew)
        monitor.start()
        await self.program_device_range()
        await apb.write_reg("ACK_TIMEOUT", ACK_TIMEOUT)
        await apb.write_reg("SKEW", skew)
        if start_mode == 0:
            await self.start_split((RAM_BASE, RAM_BASE))
        else:
            await apb.write_pc("LOCK_PC", RAM_BASE)
            await apb.write_reg("MODE", 1)
            monitor.expect_entry(skew)
            await apb.write_reg("CTRL", 1)
        await self.wait_running()
        await ClockCycles(dut.clk_i, 50)

        # Mode change with core 1 silent
        cores[1].acknowledge = False
        marks = [core.cycle for core in cores]
        write_cycle = monitor.cycle
        await apb.write_reg("MODE", 1 - start_mode)
        for _ in range(4 * ACK_TIMEOUT + 400):
            if monitor.escalation.cycle is not None:
                break
            await RisingEdge(dut.clk_i)
        else:
            self.errors.append(f"no escalation within {4 * ACK_TIMEOUT + 400} cycles of the "
                               f"MODE write with core 1 silent")
            return
        await ClockCycles(dut.clk_i, HOLD_CYCLES)

        errors = self.errors
        escalation = monitor.escalation.cycle
        rises = [[cycle for cycle in monitor.halt_rises[core] if cycle > write_cycle]
                 for core in range(2)]
        if not rises[1]:
            errors.append("halt_req never rose on core 1 for the mode change")
        else:
            delay = escalation - rises[1][0]
            self.env.logger.info(f"halt_req rose at cycles {rises}, fault pair 10 at cycle "
                                 f"{escalation}, {delay} cycles after core 1's halt_req")
            if not ACK_TIMEOUT <= delay <= ACK_TIMEOUT + ESCALATE_SLACK:
                errors.append(f"fault pair rose {delay} cycles after core 1's halt_req, "
                              f"expected {ACK_TIMEOUT} to {ACK_TIMEOUT + ESCALATE_SLACK} with "
                              f"ACK_TIMEOUT {ACK_TIMEOUT}")
        values = {name: await apb.read_reg(name)
                  for name in ("ERR_INFO", "STATUS", "CNT_ESCALATE", "ERR_COUNT")}
        info = values["ERR_INFO"]
        want = ERR_INFO_VALID | ERR_ACK_TIMEOUT | FLD_NONE << 4 | SRC_SEQUENCER << 12
        if info & ERR_INFO_CHECKED != want:
            errors.append(f"ERR_INFO {info:#010x}, expected VALID, cause {ERR_ACK_TIMEOUT}, "
                          f"field 0 and source {SRC_SEQUENCER}")
        if not values["STATUS"] & STATUS_ESCALATED or values["CNT_ESCALATE"] != 1:
            errors.append(f"STATUS {values['STATUS']:#x} CNT_ESCALATE {values['CNT_ESCALATE']}, "
                          f"expected ESCALATED and 1")

        # The entry stops in step 1, before the new mode is shown, and an
        # exit shows the old mode until the release, so both keep the start mode
        if values["STATUS"] & STATUS_MODE != start_mode:
            errors.append(f"STATUS {values['STATUS']:#x} after the escalation, expected mode "
                          f"{start_mode}, which the escalation leaves as it stands")

        for index, core in enumerate(cores):
            restore = kt.RESTORE.unpack(int(getattr(dut, f"core{index}_restore_o").value))
            if not restore["halt_req"] or restore["halt_drain"]:
                errors.append(f"core{index} halt_req {restore['halt_req']} halt_drain "
                              f"{restore['halt_drain']} after the escalation, expected 1 and 0")
            later = [fields for cycle, fields in core.events if cycle > marks[index]]
            if any(fields["pc_load"] or fields["inv_req"] or any(w["valid"] for w in fields["wr"])
                   for fields in later):
                errors.append(f"core{index} got a restore write, pc_load or inv_req after the "
                              f"MODE write")
            if any(not fields["halt_req"] for fields in later):
                errors.append(f"core{index} halt_req fell after the MODE write")
            errors += core.errors
        if int(dut.fault_o.value) != FAULT_ESCALATED:
            errors.append(f"fault_o {dut.fault_o.value} at the end, expected 10")
        errors += monitor.escalation.halt_drops + monitor.errors[:8] + monitor.skew_summary()
        self.env.logger.info(f"STATUS {values['STATUS']:#x} ERR_INFO {info:#010x} "
                             f"ERR_COUNT {values['ERR_COUNT']}")


# -----------------------------------------------------------------------------
# Atomics without an exclusive monitor
# -----------------------------------------------------------------------------


@errors_test
class LockNoMonitor(LockProgram):
    """The atomics program in mode 1 against a slave with no exclusive
    monitor. Every exclusive read is answered OKAY, so each AMO and each SC
    after an LR ends in one plain write with ID 1000 (AXI4 Masters,
    Atomics), and the program must run as Spike ran it."""

    default_program = "atomics"

    def make_config(self):
        cfg = super().make_config()
        cfg.exclusive_monitor = False
        return cfg

    async def final_checks(self, finished):
        await super().final_checks(finished)
        image = self.env.sets[0].image
        reads = [record for record in image.read_log if record.arid == 0b1000 and record.exclusive]
        writes = [record for record in image.write_log if record.awid == 0b1000]
        locked = [record for record in writes if record.exclusive]
        self.env.logger.info(f"{len(reads)} exclusive reads, {len(writes)} writes with ID 1000, "
                             f"{len(locked)} of them exclusive")
        if not reads or not writes:
            self.errors.append("no atomic reached the slave")
        if locked:
            self.errors.append(f"{len(locked)} exclusive writes after exclusive reads answered "
                               f"OKAY, expected plain writes")
        if any(record.resp != RESP_OKAY for record in reads):
            self.errors.append("an exclusive read was not answered OKAY")
