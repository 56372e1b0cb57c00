# =============================================================================
# cocotb_port_faults.py
# Registered halt acknowledge, RREADY, drain points and SCs at detection
# =============================================================================

import json
import os
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from cocotb_counterexamples import (DEVICE_RANGES, EVENT_CYCLES, RUN_CYCLES, TEST_CYCLES,
                                    CounterexampleTest)
from cocotb_lockstep import env_int
from cocotb_programs import ProgramTest
from dv.tb import kun_types as kt
from dv.tb.counterexamples import TransientFault
from dv.tb.env import CLOCK_PERIOD_PS
from dv.tb.lockstep import (ERR_CRC, ERR_REQ_DATA, ERR_REQ_FETCH, FLD_ADDR, FLD_FETCH_ADR,
                            FLD_FETCH_VLD, RESTORE_HALT, RSP_VALID, in_ranges)
from dv.tb.ref_model import ERR_INFO_VALID, FAULT_ESCALATED, FAULT_HEALTHY, RESP_EXOKAY

ATOMIC_ID = 0b1000
LOAD_IDS = 8
RESULT_FILE = "port_faults.json"

# Memory that answers at once, so that a response can reach a core in the
# first cycles after its resume
FAST_LATENCY = 1

# Cycles of RREADY and BREADY after reset that may still be low (Interface,
# Clock and Reset). The watch starts at the edge that ends reset.
READY_FROM = 3

# Drain points: the gated write must be the last one waiting for B this
# long before its B is freed, and the B is freed this many cycles later
SETTLE_CYCLES = 20
RELEASE_MARGIN = 12

# Cycles from a spurious trailing fetch on the port to the detection cycle,
# used only to aim the fault. Each run measures the cycle it reached.
DETECT_DELAY = 5

# Address bit flipped in the trailing core's copy of a load. It keeps the
# load naturally aligned and inside RAM.
ADDR_FLIP = 0x40

# SC at detection: the round whose SC times the path from the LR handshake
# to AWVALID, the round whose SC meets the fault, and the SC results
TIMED_ROUND = 1
FAULT_ROUND = 2
SC_SUCCESS = 0
SC_FAILED = 1


def port_test(cls):
    """Registers a test with a simulation-time watchdog of TEST_CYCLES."""
    return pyuvm.test(timeout_time=TEST_CYCLES * CLOCK_PERIOD_PS, timeout_unit="ps")(cls)


def write_record(record):
    folder = os.environ.get("KUN_RUN_DIR")
    if folder:
        Path(folder, RESULT_FILE).write_text(json.dumps(record, indent=1) + "\n")


# -----------------------------------------------------------------------------
# Port log
# -----------------------------------------------------------------------------


class PortLog:
    """Samples the core ports and AXI set 0 once per cycle from the end of
    reset. It keeps the halt requests, the first fetch after each resume,
    the data requests taken, every new AR presentation and B handshake of
    the data master, the read side of that master per cycle, and the cycles
    in which an RREADY or BREADY output was low."""

    READY_OUTPUTS = ("m0f_axi_rready_o", "m0d_axi_rready_o", "m1f_axi_rready_o",
                     "m1d_axi_rready_o", "m0d_axi_bready_o", "m1d_axi_bready_o")

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.rises = ([], [])
        self.falls = ([], [])
        self.first_fetch = ([], [])
        self.taken = ([], [])
        self.ar = []
        self.b = []
        self.read_side = [None]
        self.ready_low = {name: [] for name in self.READY_OUTPUTS}
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self._task

    def fall_after(self, core, cycle):
        return next((fall for fall in self.falls[core] if fall > cycle), None)

    def rise_after(self, core, cycle):
        return next((rise for rise in self.rises[core] if rise > cycle), None)

    async def _run(self):
        dut = self.dut
        cores = []
        for core in range(2):
            prefix = f"core{core}_"
            cores.append({name: getattr(dut, prefix + name) for name in (
                "restore_o", "halt_ack_i", "freq_valid_i", "dreq_valid_i", "dreq_ready_o",
                "dreq_i")})
        axi = {name: getattr(dut, f"m0d_axi_{name}") for name in (
            "arvalid_o", "arready_i", "arid_o", "araddr_o", "arlock_o", "rvalid_i", "bvalid_i",
            "bready_o", "bid_i")}
        ready = {name: getattr(dut, name) for name in self.READY_OUTPUTS}
        previous_halt = [1, 1]
        waiting = [None, None]
        held = False
        taken = issued = 0
        while True:
            await RisingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                previous_halt = [1, 1]
                continue
            self.cycle += 1
            cycle = self.cycle

            # Halts, resumes and the first fetch after each resume
            for core, port in enumerate(cores):
                halt = int(port["restore_o"].value) >> RESTORE_HALT & 1
                if halt and not previous_halt[core]:
                    self.rises[core].append(cycle)
                    waiting[core] = None
                if previous_halt[core] and not halt:
                    self.falls[core].append(cycle)
                    waiting[core] = cycle
                    if core == 0:
                        taken = issued = 0
                elif waiting[core] is not None and int(port["freq_valid_i"].value):
                    self.first_fetch[core].append((waiting[core], cycle,
                                                   int(port["halt_ack_i"].value)))
                    waiting[core] = None
                previous_halt[core] = halt
                if int(port["dreq_valid_i"].value) and int(port["dreq_ready_o"].value):
                    raw = int(port["dreq_i"].value)
                    fields = kt.DREQ.unpack(raw)
                    self.taken[core].append((cycle, fields["op"], fields["addr"]))
                    if core == 0 and fields["op"] == kt.DOP_LOAD:
                        taken += 1

            # Data master of set 0
            valid = int(axi["arvalid_o"].value)
            accepted = valid and int(axi["arready_i"].value)
            if valid and not held:
                self.ar.append((cycle, int(axi["arid_o"].value), int(axi["araddr_o"].value),
                                int(axi["arlock_o"].value)))
            if accepted and int(axi["arid_o"].value) < LOAD_IDS:
                issued += 1
            held = bool(valid and not accepted)
            self.read_side.append((valid, int(accepted), int(axi["rvalid_i"].value),
                                   taken - issued))
            if int(axi["bvalid_i"].value) and int(axi["bready_o"].value):
                self.b.append((cycle, int(axi["bid_i"].value)))

            # RREADY and BREADY from the second cycle after reset
            if cycle >= READY_FROM:
                for name, handle in ready.items():
                    value = handle.value
                    if not value.is_resolvable or not int(value):
                        self.ready_low[name].append(cycle)

    def ready_errors(self):
        errors = []
        for name, cycles in self.ready_low.items():
            if cycles:
                errors.append(f"{name} low in {len(cycles)} cycles after reset, first at "
                              f"{cycles[:6]}, it must stay high from the second cycle after "
                              f"reset")
        return errors


# -----------------------------------------------------------------------------
# Registered halt acknowledge
# -----------------------------------------------------------------------------


@port_test
class RegisteredAck(CounterexampleTest):
    """Both cores drive halt_ack_i from a register, so it falls one cycle
    after the core sees halt_req low, and each core presents its first
    fetch in that cycle with halt_ack_i still high. Set 0 answers fetches
    after FAST_LATENCY cycles, so the leading core's first line can reach
    it before the trailing core resumes. In mode 1 the run must stay free
    of mismatches. In mode 2 a record fault of the trailing core in the
    middle of the program gives one rollback, whose resume must again be
    free of mismatches."""

    program = "stores"

    async def body(self):
        self.setup()
        self.log = PortLog(cocotb.top)
        self.log.start()
        for model in (self.lead, self.trail):
            model.ack_from_register = True
        fetch = self.env.sets[0].fetch
        fetch.latency = FAST_LATENCY
        fetch.stall = 0.0
        if self.mode == 2:
            step = len(self.trace.steps) // 2
            self.inject(self.trail).record_flip(step)
        await self.start_lockstep()
        finished = await self.run_to_end()
        self.errors += self.image_errors(self.trace, self.env.cores[0].segments,
                                         self.env.sets[0].image, full=finished)
        await self.ack_checks()

    async def ack_checks(self):
        log = self.log
        info = await self.read("ERR_INFO")
        rollbacks = await self.read("CNT_ROLLBACK")
        mismatches = await self.read("CNT_MISMATCH")
        self.env.logger.info(f"ERR_INFO {info:#010x}, CNT_MISMATCH {mismatches}, CNT_ROLLBACK "
                             f"{rollbacks}, first fetches after the resumes {log.first_fetch}")
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            self.errors.append(f"fault_o took {sorted(self.monitor.fault_values)}, expected 01 "
                               f"only")
        spurious = info & 0x8000_00FF == ERR_INFO_VALID | FLD_FETCH_VLD << 4 | ERR_REQ_FETCH
        if self.mode == 1:
            if info & ERR_INFO_VALID or mismatches:
                self.errors.append(f"ERR_INFO {info:#010x} and CNT_MISMATCH {mismatches} on a "
                                   f"fault-free run")
        else:
            if info & 0x8000_000F != ERR_INFO_VALID | ERR_CRC:
                self.errors.append(f"ERR_INFO {info:#010x}, the first error must be the "
                                   f"signature mismatch of the record fault (cause {ERR_CRC})")
            if rollbacks != 1:
                self.errors.append(f"CNT_ROLLBACK {rollbacks} after one record fault")
        if spurious:
            self.errors.append(f"ERR_INFO {info:#010x}: a fetch was seen on one side only, "
                               f"with both cores presenting the same first fetch SKEW cycles "
                               f"apart")

        # The lockstep entry, and in mode 2 the rollback, each resume both
        # cores with a fetch presented while halt_ack_i is still high
        resumes = 2 if self.mode == 2 else 1
        for core in range(2):
            early = [entry for entry in log.first_fetch[core] if entry[2]]
            if len(early) < resumes:
                self.errors.append(f"core{core}: first fetches after the resumes "
                                   f"{log.first_fetch[core][:6]} (resume, fetch, halt_ack_i), "
                                   f"expected {resumes} presented with halt_ack_i high")


@port_test
class RegisteredAckSplit(ProgramTest):
    """Both cores run their programs in split mode with halt_ack_i driven
    from a register, so each presents its first fetch with halt_ack_i still
    high. The fetch is taken and answered as at any other time."""

    async def body(self):
        for core in self.program_cores():
            core.model.ack_from_register = True
        for axi_set in self.env.sets:
            axi_set.fetch.latency = FAST_LATENCY
            axi_set.fetch.stall = 0.0
        cocotb.start_soon(self.watch_fault_pair(FAULT_HEALTHY))
        await self.run_programs()


# -----------------------------------------------------------------------------
# RREADY at a rollback's detection
# -----------------------------------------------------------------------------


@port_test
class ReadyAtDetection(CounterexampleTest):
    """Blocks of eight back-to-back loads in mode 2, with ARREADY of the
    data master low in half of the cycles and read data after a few
    cycles. The trailing core's copy of a late load of each block has one
    address bit flipped, once per load, so each block rolls back while
    loads wait on AR and R beats arrive. m0d_axi_rready_o, like every
    RREADY and BREADY output, must stay high from the second cycle after
    reset."""

    program = "load_burst"
    latency = 2
    stall = 0.0
    # ARREADY in pairs of cycles, so read data comes back in pairs of beats
    ar_pattern = (1, 1, 0, 0)
    policy = {"DIST_MIN": 16, "DIST_MAX": 16, "RETRY_LIMIT": 255}

    def fault_steps(self):
        """The fifth to eighth load of every block after the first, in turn."""
        start = self.env.cores[0].symbols["burst_block"]
        blocks = [step.index for step in self.trace.steps if step.pc == start]
        return [first + 4 + number % 4 for number, first in enumerate(blocks) if number]

    async def body(self):
        dut = cocotb.top
        self.setup()
        self.log = PortLog(dut)
        self.log.start()
        self.env.sets[0].data.ar_pattern = self.ar_pattern
        steps = self.fault_steps()
        self.fired = {}
        trail = self.trail

        def flip(fields, cycle):
            if trail.dreq_step is not None:
                step = trail.base + trail.dreq_step
                if step in steps and step not in self.fired:
                    fields["addr"] ^= ADDR_FLIP
                    self.fired[step] = self.log.cycle
            return fields
        trail.dreq_hook = flip
        await self.start_lockstep()
        finished = await self.run_to_end()
        self.errors += self.image_errors(self.trace, self.env.cores[0].segments,
                                         self.env.sets[0].image, full=finished)
        await self.detection_checks(steps)

    async def detection_checks(self, steps):
        log = self.log
        self.errors += log.ready_errors()
        reached = []
        for step, fired in sorted(self.fired.items(), key=lambda item: item[1]):
            rise = log.rise_after(0, fired)
            if rise is None:
                self.errors.append(f"no rollback halt after the fault on the load of step {step}")
                continue
            detection = rise - 1
            before, at = log.read_side[detection - 1], log.read_side[detection]
            case = before[2] and at[2] and before[0] and not before[1] and at[3] >= 2
            reached.append(case)
            low = [cycle for cycle in log.ready_low["m0d_axi_rready_o"]
                   if detection - 2 <= cycle <= detection + 4]
            self.env.logger.info(f"load of step {step}: fault at {fired}, detection {detection}, "
                                 f"RVALID {before[2]}{at[2]}, ARVALID {before[0]}{at[0]}, "
                                 f"ARREADY {before[1]}{at[1]}, {at[3]} loads taken and not "
                                 f"accepted on AR, m0d_axi_rready_o low in {low}")
        missing = [step for step in steps if step not in self.fired]
        if missing:
            self.errors.append(f"loads of steps {missing} were never presented with the fault")
        if not any(reached):
            self.errors.append("no detection came with R beats in that cycle and the one "
                               "before, and two loads behind an AR held in the cycle before")
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            self.errors.append(f"fault_o took {sorted(self.monitor.fault_values)}, expected 01 "
                               f"only")
        rollbacks = await self.read("CNT_ROLLBACK")
        escalations = await self.read("CNT_ESCALATE")
        info = await self.read("ERR_INFO")
        if rollbacks != len(self.fired) or escalations:
            self.errors.append(f"CNT_ROLLBACK {rollbacks} and CNT_ESCALATE {escalations} after "
                               f"{len(self.fired)} address faults")
        if info & 0x8000_00FF != ERR_INFO_VALID | FLD_ADDR << 4 | ERR_REQ_DATA:
            self.errors.append(f"ERR_INFO {info:#010x}, expected a data request mismatch on the "
                               f"address")
        write_record({"skew": self.skew, "faults": len(self.fired), "reached": sum(reached),
                      "rready_low": log.ready_low["m0d_axi_rready_o"][:20]})


# -----------------------------------------------------------------------------
# Drain points at detection
# -----------------------------------------------------------------------------


@port_test
class DrainAfterDetection(CounterexampleTest):
    """Six stores, then a device load (KUN_PART=device), an AMO (amo) or
    an LR (lr) that waits for their write responses. The B response of the
    last store is held until the drain point is waiting for it alone, then
    freed. The first of two such drain points times the path from that B
    handshake to ARVALID of ID 1000, and at the second a spurious fetch of
    the trailing core is detected KUN_AIM cycles before the drain point
    would have been issued. No device load or atomic read may start on AXI
    after the detection cycle, and a dropped one is answered to no core. In
    mode 2 the program must then end with memory and device reads as Spike
    gives them. An access whose read was on AXI by detection runs to its
    end, and its result goes to no core. Each run writes what it reached to
    RESULT_FILE, and test_port_faults.py checks that the runs of a case
    reach 0 to 3 cycles."""

    program = "drain_wait"
    latency = 6
    ops = {"device": kt.DOP_LOAD, "amo": kt.DOP_AMO, "lr": kt.DOP_LR}

    def make_config(self):
        self.part = os.environ.get("KUN_PART", "device")
        return super().make_config()

    def drain_points(self):
        op = self.ops[self.part]
        found = []
        for step in self.trace.steps:
            access = step.access
            if access is None or step.trap is not None or access.op != op:
                continue
            if op == kt.DOP_LOAD and not in_ranges(access.addr, DEVICE_RANGES):
                continue
            found.append(step)
        return found

    async def free_write(self, step):
        """Frees the held B of the write to the drain point's word once the
        drain point of step waits for it alone. Returns the release cycle of
        the log."""
        port = self.env.sets[0].data
        access = step.access
        word = access.addr & ~7
        log = self.log

        def presented(core):
            return any(entry[1] == access.op and entry[2] == access.addr
                       for entry in log.taken[core])

        def alone():
            queue = list(port.b_queue)
            return len(queue) == 1 and port._covers(queue[0], word) \
                and queue[0].ready_cycle <= port.cycle and not port.writes

        if not await self.until(lambda: presented(0) and presented(1) and alone(), RUN_CYCLES,
                                f"the drain point of step {step.index} waiting for the B of "
                                f"word {word:#x} alone"):
            return None
        await ClockCycles(cocotb.top.clk_i, SETTLE_CYCLES)
        if not alone():
            self.errors.append(f"the write of word {word:#x} was not the only one waiting for "
                               f"B {SETTLE_CYCLES} cycles on")
        port.b_gate[word] = port.cycle + RELEASE_MARGIN
        return log.cycle + RELEASE_MARGIN

    def first_after(self, events, cycle, ident=None):
        return next((event for event in events if event[0] >= cycle
                     and (ident is None or event[1] == ident)), None)

    async def body(self):
        dut = cocotb.top
        self.setup()
        self.log = log = PortLog(dut)
        log.start()
        aim = env_int("KUN_AIM", 2)
        first, second = self.drain_points()[:2]
        port = self.env.sets[0].data
        for step in (first, second):
            port.b_gate[step.access.addr & ~7] = None
        self.target = None
        self.fault = TransientFault(self.trail, lambda: log.cycle)
        self.fault.spurious_fetch(lambda: self.target is not None and log.cycle >= self.target)
        await self.start_lockstep()

        # Path from the freed B to ARVALID on the first drain point
        released = await self.free_write(first)
        if released is None:
            return
        if not await self.until(lambda: self.first_after(log.ar, released, ATOMIC_ID),
                                EVENT_CYCLES, f"the AR of the drain point of step {first.index}"):
            return
        handshake = self.first_after(log.b, released)
        lag = handshake[0] - released
        gap = self.first_after(log.ar, released, ATOMIC_ID)[0] - handshake[0]
        self.env.logger.info(f"drain point of step {first.index}: B freed at {released}, "
                             f"handshake {lag} cycles later, ARVALID {gap} cycles after it")

        # The fault at the second drain point
        released = await self.free_write(second)
        if released is None:
            return
        self.target = released + lag + gap - aim - DETECT_DELAY
        if self.mode == 1:
            if not await self.until(lambda: self.monitor.escalation.cycle is not None,
                                    EVENT_CYCLES, "the escalation", healthy=False):
                return
            await ClockCycles(dut.clk_i, 300)
            await self.wait_idle()
            finished = False
        else:
            finished = await self.run_to_end()
        await self.drain_checks(second, released, lag, gap, aim, finished)

    async def drain_checks(self, step, released, lag, gap, aim, finished):
        log = self.log
        fired = self.fault.fired_cycle
        if fired is None:
            self.errors.append("the spurious fetch was never presented")
            return
        rise = log.rise_after(0, fired)
        if rise is None:
            self.errors.append(f"no halt of the leading core after the fault at cycle {fired}")
            return
        detection = rise - 1
        resume = log.fall_after(0, rise) if self.mode == 2 else None
        handshake = self.first_after(log.b, released)
        would = handshake[0] + gap if handshake is not None else None
        reads = [entry for entry in log.ar if entry[1] == ATOMIC_ID and entry[0] >= released]
        late = [entry for entry in reads if entry[0] > detection
                and (resume is None or entry[0] < resume)]
        issued = [entry for entry in reads if entry[0] <= detection]
        record = {"part": self.part, "mode": self.mode, "skew": self.skew, "aim": aim,
                  "fired": fired, "detection": detection, "released": released,
                  "handshake": handshake[0] if handshake else None, "lag": lag, "gap": gap,
                  "would_issue": would,
                  "before": would - detection if would is not None else None,
                  "reads": [entry[0] - detection for entry in reads], "resume": resume}
        self.env.logger.info(f"DRAIN {record}")
        write_record(record)

        kind = {"device": "device load", "amo": "AMO", "lr": "LR"}[self.part]
        for cycle, _, addr, lock in late[:2]:
            self.errors.append(f"ARVALID with ID 1000 ({kind} at {addr:#x}, ARLOCK {lock}) "
                               f"first rose at cycle {cycle}, {cycle - detection} cycles after "
                               f"the detection at {detection}")
        info = await self.read("ERR_INFO")
        if info & 0x8000_00FF != ERR_INFO_VALID | FLD_FETCH_VLD << 4 | ERR_REQ_FETCH:
            self.errors.append(f"ERR_INFO {info:#010x}, expected the fetch mismatch "
                               f"{ERR_INFO_VALID | FLD_FETCH_VLD << 4 | ERR_REQ_FETCH:#010x}")
        if self.mode == 1:
            if self.monitor.fault_values != {FAULT_HEALTHY, FAULT_ESCALATED}:
                self.errors.append(f"fault_o took {sorted(self.monitor.fault_values)}")
            expected = {}
            for older in self.trace.steps[:step.index]:
                access = older.access
                if access is not None and older.trap is None and access.op == kt.DOP_LOAD \
                        and in_ranges(access.addr, DEVICE_RANGES):
                    expected[access.addr] = expected.get(access.addr, 0) + 1
            if self.part == "device" and issued:
                expected[step.access.addr] = expected.get(step.access.addr, 0) + 1
            image = self.env.sets[0].image
            state = "on AXI by detection" if issued else "not on AXI by detection"
            reads = dict(image.device.read_counts)
            if reads != expected:
                self.errors.append(f"device reads {reads}, expected {expected} with the drain "
                                   f"point {state}")
            writes = [record for record in image.write_log if record.awid == ATOMIC_ID
                      and record.addr & ~7 == step.access.addr & ~7]
            if self.part == "amo" and len(writes) != (1 if issued else 0):
                self.errors.append(f"{len(writes)} exclusive writes of the AMO at "
                                   f"{step.access.addr:#x}, whose read was {state}")
        else:
            self.fault.fired_position = None
            await self.rollback_checks(finished)


# -----------------------------------------------------------------------------
# SC at detection
# -----------------------------------------------------------------------------


class ScLog:
    """Samples the leading core's port, its halt and the write side of the
    data master of set 0 once per cycle from the end of reset. It keeps the
    LR and SC handshakes, each SC response with the lock word as memory
    holds it in that cycle, every new AR and AW presentation and AW
    handshake of ID 1000, and the B responses of ID 1000."""

    def __init__(self, dut, image, word):
        self.dut = dut
        self.image = image
        self.word = word
        self.cycle = 0
        self.rises = []
        self.falls = []
        self.lr = []
        self.sc = []
        self.responses = []
        self.ar = []
        self.aw = []
        self.aw_taken = []
        self.b = []

    def start(self):
        return cocotb.start_soon(self._run())

    def memory_word(self):
        offset = self.word - self.image.ram_base
        return int.from_bytes(self.image.ram[offset:offset + 8], "little")

    async def _run(self):
        dut = self.dut
        restore = dut.core0_restore_o
        port = {name: getattr(dut, f"core0_{name}") for name in (
            "dreq_valid_i", "dreq_ready_o", "dreq_i", "drsp_o")}
        axi = {name: getattr(dut, f"m0d_axi_{name}") for name in (
            "arvalid_o", "arready_i", "arid_o", "awvalid_o", "awready_i", "awid_o", "awaddr_o",
            "awlock_o", "bvalid_i", "bready_o", "bid_i", "bresp_i")}
        previous_halt = 1
        held = read_held = False
        waiting = set()
        while True:
            await RisingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                previous_halt = 1
                continue
            self.cycle += 1
            cycle = self.cycle

            # Halt and resume of the leading core
            halt = int(restore.value) >> RESTORE_HALT & 1
            if halt and not previous_halt:
                self.rises.append(cycle)
                waiting.clear()
            if previous_halt and not halt:
                self.falls.append(cycle)
            previous_halt = halt

            # SC responses, then LR and SC handshakes
            raw = int(port["drsp_o"].value)
            if raw >> RSP_VALID & 1:
                response = kt.DRSP.unpack(raw)
                if response["id"] in waiting:
                    waiting.discard(response["id"])
                    self.responses.append((cycle, response["data"], response["err"],
                                           self.memory_word()))
            if int(port["dreq_valid_i"].value) and int(port["dreq_ready_o"].value):
                request = kt.DREQ.unpack(int(port["dreq_i"].value))
                if request["op"] == kt.DOP_SC:
                    self.sc.append(cycle)
                    waiting.add(request["id"])
                elif request["op"] == kt.DOP_LR:
                    self.lr.append(cycle)

            # AR, AW and B of the atomic ID
            valid = int(axi["arvalid_o"].value) and int(axi["arid_o"].value) == ATOMIC_ID
            if valid and not read_held:
                self.ar.append(cycle)
            read_held = bool(valid and not int(axi["arready_i"].value))
            valid = int(axi["awvalid_o"].value) and int(axi["awid_o"].value) == ATOMIC_ID
            accepted = valid and int(axi["awready_i"].value)
            if valid and not held:
                self.aw.append((cycle, int(axi["awaddr_o"].value), int(axi["awlock_o"].value)))
            if accepted:
                self.aw_taken.append(cycle)
            held = bool(valid and not accepted)
            if int(axi["bvalid_i"].value) and int(axi["bready_o"].value) \
                    and int(axi["bid_i"].value) == ATOMIC_ID:
                self.b.append((cycle, int(axi["bresp_i"].value)))


class AimedFetch(TransientFault):
    """A fetch fault of one core in the first cycle in which when() holds,
    whatever its fetch port does then. A fetch the core presents in that
    cycle has its line address moved by one line, and with no fetch of its
    own a spurious fetch is presented, so the compare fails on the address
    or on the valid bit."""

    def __init__(self, model, now, when):
        super().__init__(model, now)

        def drive(lanes):
            self._drive(lanes)
            if self.fired_cycle is not None or not when():
                return
            if model.fetch_req is not None:
                ident, addr = model.fetch_req
                line = addr & ((1 << kt.PADDR_W) - 1)
                model.freq_i.value = kt.FREQ.pack({"id": ident, "addr": line ^ kt.LINE_BYTES})
                self._mark(f"fetch of line {line:#x} id {ident} moved by one line at step "
                           f"{model.position}")
                return
            free = [ident for ident in range(kt.MAX_FETCHES) if ident not in model.fetch_out]
            if not free:
                return
            line = model.trace.pc_at(min(model.position, len(model.trace.steps) - 1)) \
                & ~(kt.LINE_BYTES - 1)
            model.freq_valid_i.value = 1
            model.freq_i.value = kt.FREQ.pack({"id": free[-1], "addr": line})
            self._mark(f"spurious fetch of line {line:#x} id {free[-1]} at step {model.position}")
        model._drive = drive


@port_test
class ScAtDetection(CounterexampleTest):
    """A lock taken four times with LR, SC of 1 and a plain store of 0 to
    release it, with memory answering after a fixed latency and no
    backpressure. The SC of the second round times the path from the
    LR handshake to AWVALID of ID 1000, and at the third a fetch fault of
    the trailing core is detected KUN_AIM cycles before that SC's
    AW would have been presented (a negative aim puts the detection after
    it). The SC's exclusive write may reach AW at most once, and never
    for the first time between detection and the resume. The re-executed
    SC must succeed exactly when memory holds the 1 of one successful
    exclusive write, and the program must end with Spike's memory. In
    mode 1 the detection escalates, and no AW of the SC may be first
    presented after the detection cycle. Each run writes what it reached
    to RESULT_FILE."""

    program = "lock_sc"
    latency = 6
    stall = 0.0

    def round_steps(self, symbol):
        pc = self.env.cores[0].symbols[symbol]
        return [step.index for step in self.trace.steps if step.pc == pc]

    async def body(self):
        dut = cocotb.top
        self.setup()
        aim = env_int("KUN_AIM", 2)
        self.lr_steps = self.round_steps("lock_lr")
        self.sc_steps = self.round_steps("lock_sc")
        self.word = self.trace.steps[self.sc_steps[0]].access.addr
        self.log = log = ScLog(dut, self.env.sets[0].image, self.word)
        log.start()

        # Either result of the faulted SC is allowed, the checks tie it to memory
        for model in (self.lead, self.trail):
            model.expected_results[self.sc_steps[FAULT_ROUND]] = None
        self.target = None
        self.fault = AimedFetch(self.trail, lambda: log.cycle,
                                lambda: self.target is not None and log.cycle >= self.target)
        await self.start_lockstep()

        # Path from the LR handshake to the SC's AWVALID
        if not await self.until(lambda: len(log.aw) > TIMED_ROUND and len(log.lr) > TIMED_ROUND,
                                EVENT_CYCLES, f"the SC of round {TIMED_ROUND} on AW"):
            return
        path = log.aw[TIMED_ROUND][0] - log.lr[TIMED_ROUND]

        # The fault at the next round
        if not await self.until(lambda: len(log.lr) > FAULT_ROUND, EVENT_CYCLES,
                                f"the LR of round {FAULT_ROUND}"):
            return
        would = log.lr[FAULT_ROUND] + path
        self.target = would - aim - DETECT_DELAY
        if self.mode == 1:
            if not await self.until(lambda: self.monitor.escalation.cycle is not None,
                                    EVENT_CYCLES, "the escalation", healthy=False):
                return
            await ClockCycles(dut.clk_i, 300)
            await self.wait_idle()
            finished = False
        else:
            finished = await self.run_to_end()
        await self.sc_checks(aim, path, would, finished)

    async def sc_checks(self, aim, path, would, finished):
        log = self.log
        fired = self.fault.fired_cycle
        if fired is None:
            self.errors.append("the fetch fault was never presented")
            return
        rise = next((cycle for cycle in log.rises if cycle > fired), None)
        if rise is None:
            self.errors.append(f"no halt of the leading core after the fault at cycle {fired}")
            return
        detection = rise - 1
        start = log.lr[FAULT_ROUND]
        resume = next((cycle for cycle in log.falls if cycle > rise), None) \
            if self.mode == 2 else None
        answer = next((entry for entry in log.responses if resume is not None
                       and entry[0] > resume), None)
        end = answer[0] if answer is not None else None
        writes = [entry for entry in log.aw if entry[0] >= start
                  and (end is None or entry[0] <= end)]
        late = [entry for entry in writes if entry[0] > detection
                and (resume is None or entry[0] < resume)]
        on_aw = [entry for entry in writes if entry[0] <= detection]
        taken = [cycle for cycle in log.aw_taken if start <= cycle <= detection]
        restored = [entry["position"] for entry in self.lead.restores
                    if entry["kind"] == "rollback"]
        record = {"mode": self.mode, "skew": self.skew, "aim": aim, "path": path,
                  "fired": fired, "detection": detection, "would_issue": would,
                  "before": would - detection,
                  "lead_sc": [cycle - detection for cycle in log.sc if cycle >= start][:3],
                  "aw": [entry[0] - detection for entry in writes],
                  "ar": [cycle - detection for cycle in log.ar if cycle >= start][:3],
                  "aw_taken_by_detection": bool(taken), "resume": resume,
                  "restored": restored, "lr_step": self.lr_steps[FAULT_ROUND],
                  "answer": answer[1:] if answer is not None else None,
                  "fault": self.fault.description}
        self.env.logger.info(f"SC {record}")
        write_record(record)

        # AW of the faulted SC
        if len(writes) > 1:
            self.errors.append(f"the SC of round {FAULT_ROUND} at {self.word:#x} was presented "
                               f"on AW {len(writes)} times, at {[entry[0] for entry in writes]}, "
                               f"detection at {detection}")
        for cycle, addr, lock in late:
            self.errors.append(f"AWVALID with ID 1000 (SC at {addr:#x}, AWLOCK {lock}) first "
                               f"rose at cycle {cycle}, {cycle - detection} cycles after the "
                               f"detection at {detection}")
        info = await self.read("ERR_INFO")
        fields = (FLD_FETCH_VLD, FLD_FETCH_ADR)
        if info & 0x8000_000F != ERR_INFO_VALID | ERR_REQ_FETCH or info >> 4 & 0xF not in fields:
            self.errors.append(f"ERR_INFO {info:#010x}, expected a fetch mismatch (cause "
                               f"{ERR_REQ_FETCH}) on field {FLD_FETCH_VLD} or {FLD_FETCH_ADR}")
        if self.mode == 1:
            if self.monitor.fault_values != {FAULT_HEALTHY, FAULT_ESCALATED}:
                self.errors.append(f"fault_o took {sorted(self.monitor.fault_values)}")
            return

        # The re-executed SC against memory
        earlier = [entry for entry in log.aw if entry[0] < start]
        if len(earlier) != FAULT_ROUND:
            self.errors.append(f"{len(earlier)} SC writes on AW before round {FAULT_ROUND}, "
                               f"expected one per round")
        if answer is None:
            self.errors.append(f"no response to the SC of round {FAULT_ROUND} after the resume "
                               f"at {resume}")
        else:
            cycle, data, err, held = answer
            successes = [entry for entry in log.b if start <= entry[0] <= cycle
                         and entry[1] == RESP_EXOKAY]
            state = f"AW {'on AXI' if on_aw else 'not on AXI'} by the detection at {detection}"
            if err or data not in (SC_SUCCESS, SC_FAILED):
                self.errors.append(f"re-executed SC answered data {data} err {err}")
            elif data == SC_SUCCESS and (len(successes) != 1 or held != 1):
                self.errors.append(f"re-executed SC answered success at cycle {cycle} with "
                                   f"{len(successes)} EXOKAY writes of the round and the lock "
                                   f"word at {held:#x}, {state}")
            elif data == SC_FAILED and (successes or held != 0):
                self.errors.append(f"re-executed SC answered failure at cycle {cycle} with "
                                   f"{len(successes)} EXOKAY writes of the round and the lock "
                                   f"word at {held:#x}, {state}")
            if on_aw and data != SC_SUCCESS:
                self.errors.append(f"re-executed SC answered {data}, its write was on AXI by "
                                   f"detection and must be returned from the replay buffer")
            past_lr = restored and restored[0] > self.lr_steps[FAULT_ROUND]
            if past_lr and not on_aw and (data != SC_FAILED or writes):
                self.errors.append(f"re-executed SC answered {data} with AW at "
                                   f"{[entry[0] for entry in writes]}, but the SC was not on AXI "
                                   f"by detection and the restore at step {restored[0]} follows "
                                   f"the LR, so the SC must be abandoned and fail without AXI")
        if finished:
            later = [entry for entry in log.aw if end is not None and entry[0] > end]
            if len(later) != len(self.sc_steps) - FAULT_ROUND - 1:
                self.errors.append(f"{len(later)} SC writes on AW after round {FAULT_ROUND}, "
                                   f"expected one per round")
        self.fault.fired_position = None
        await self.rollback_checks(finished)
