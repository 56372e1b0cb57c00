# =============================================================================
# cocotb_rollback_fixes.py
# Reservation, retry count and distance count across rollbacks
# =============================================================================

import json
import os
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from cocotb_lockstep import HOLD_CYCLES, env_int
from cocotb_policy import INSTRUCTION, FaultPlan, PolicyTest
from cocotb_rollback import TEST_CYCLES, RollbackTest
from dv.tb import kun_types as kt
from dv.tb.axi_mem import DEVICE_BASE, DEVICE_SIZE, RAM_BASE, RAM_SIZE
from dv.tb.core_model import RUNNING
from dv.tb.env import CLOCK_PERIOD_PS, TbConfig, run_seed
from dv.tb.lockstep import (ERR_CRC, FLD_SIGNATURE, SRC_SIGNATURE, compare_stream,
                            axi_store_beats, plain_stores)
from dv.tb.policy_ref import PolicyModel, PolicyRegs
from dv.tb.ref_model import (CTRL_ERR_CLR, ERR_INFO_VALID, FAULT_ESCALATED, STATUS_ESCALATED,
                             SetModel)
from dv.tb.rollback import OneShot, summary

ATOMIC_ID = 0b1000
SC_FAILED = 1
RSP_VALID = 68

# Retry count: rollbacks of one step ahead of each try, cycles allowed for
# one rollback, tries of the sweep, and the result file of the run
BUILD_UP = 3
ROLLBACK_CYCLES = 5_000
TRIES = 24
RETRY_FILE = "retry_sweep.json"

# ERR_INFO at the retry limit: VALID, source and cause bits
ERR_RETRY_LIMIT = 12
SRC_SEQUENCER = 7
ERR_INFO_CAUSE_SOURCE = 0x8000_F00F


def fix_test(cls):
    """Registers a test with a simulation-time watchdog of TEST_CYCLES."""
    return pyuvm.test(timeout_time=TEST_CYCLES * CLOCK_PERIOD_PS, timeout_unit="ps")(cls)


# -----------------------------------------------------------------------------
# Reservation cleared by a rollback
# -----------------------------------------------------------------------------


class ScWatch:
    """Data responses to the leading core's SC requests, as (cycle, data,
    err), matched by the request's identifier."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.waiting = {}
        self.responses = []

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                continue
            self.cycle += 1
            raw = int(dut.core0_drsp_o.value)
            if raw >> RSP_VALID & 1:
                response = kt.DRSP.unpack(raw)
                if response["id"] in self.waiting:
                    del self.waiting[response["id"]]
                    self.responses.append((self.cycle, response["data"], response["err"]))
            if int(dut.core0_dreq_valid_i.value) and int(dut.core0_dreq_ready_o.value):
                request = kt.DREQ.unpack(int(dut.core0_dreq_i.value))
                if request["op"] == kt.DOP_SC:
                    self.waiting[request["id"]] = self.cycle
                else:
                    self.waiting.pop(request["id"], None)


@fix_test
class ReservationAfterRollback(RollbackTest):
    """Interface, section 6.3. The LR of the reservation program completes
    and its own epoch verifies. A record fault on the trailing core four
    instructions later fails the epoch that the SC's drain point closes,
    before the SC is issued, and the rollback restores the boundary just
    after the LR. The re-executed SC must fail (data 1) with no AXI access,
    because the rollback cleared the reservation, so memory keeps the word
    that the LR read. Every other value, the store stream and the rest of
    memory are checked against Spike, with the SC's write left out."""

    case = "reservation"
    FAULT_AFTER_LR = 4
    policy = {"DIST_MIN": 1024, "DIST_MAX": 1024, "STORE_THRESH": 48}

    def make_config(self):
        program = os.environ.get("KUN_PROG", "reservation")
        return TbConfig(programs=(program, program), seed=run_seed(),
                        latency=env_int("KUN_LATENCY", 40), stall=0.3, mode=self.mode)

    def setup(self):
        super().setup()
        self.sc_watch = ScWatch(cocotb.top)
        self.sc_watch.start()

    def arm(self):
        symbols = self.env.cores[0].symbols
        self.lr = next(step.index for step in self.trace.steps if step.pc == symbols["resv_lr"])
        self.sc = next(step.index for step in self.trace.steps if step.pc == symbols["resv_sc"])
        self.word = self.trace.steps[self.lr].access.addr
        self.fault_step = self.lr + self.FAULT_AFTER_LR
        self.expected = (ERR_CRC, FLD_SIGNATURE, SRC_SIGNATURE)
        fault = OneShot(self.trail, self.now)
        fault.record_flip(self.fault_step, "wdata", 1)
        self.faults.append(fault)
        for model in (self.lead, self.trail):
            model.expected_results[self.sc] = SC_FAILED
        self.env.logger.info(f"LR at step {self.lr}, SC at step {self.sc} to {self.word:#x}, "
                             f"record fault at step {self.fault_step}")
        return True

    def image_errors(self, trace, segments, image, since=0, full=True):
        """Spike's image without the SC's write, and the reserved word as
        the LR read it."""
        errors = []
        expected = [store[1:] for store in plain_stores(trace)]
        found, length = compare_stream(expected, axi_store_beats(image.write_log, since),
                                       "set 0 stores")
        errors += found
        if full and length != len(expected) and not found:
            errors.append(f"set 0 stores: {length} of {len(expected)} stores written")
        if full:
            model = SetModel(trace, segments, RAM_BASE, RAM_SIZE, DEVICE_BASE, DEVICE_SIZE,
                             failed_writes=(self.sc,))
            errors += [f"set 0 memory {e}" for e in model.compare_ram(image.ram)[:10]]
            width = 1 << trace.steps[self.lr].access.size
            offset = self.word - RAM_BASE
            kept = int.from_bytes(model.initial[offset:offset + width], "little")
            now = int.from_bytes(image.ram[offset:offset + width], "little")
            if now != kept:
                errors.append(f"reserved word {self.word:#x} holds {now:#x} after the failed SC, "
                              f"expected {kept:#x} as the LR read it")
        return errors

    async def rollback_checks(self, finished, stores):
        await super().rollback_checks(finished, stores)
        errors = self.errors
        restored = [entry["count"] for entry in self.lead.restores if entry["kind"] == "rollback"]
        if restored != [self.lr + 1]:
            errors.append(f"restored counts {restored}, expected the boundary after the LR at "
                          f"count {self.lr + 1}")

        # The SC after the resume: data 1, no exclusive or plain write
        resume = self.rollback_monitor.rollbacks[0].resume_cycles[0] \
            if self.rollback_monitor.rollbacks else None
        image = self.env.sets[0].image
        atomic_writes = [(hex(record.addr), record.exclusive, int(record.resp))
                         for record in image.write_log if record.awid == ATOMIC_ID]
        atomic_reads = [(hex(record.addr), record.exclusive) for record in image.read_log
                        if record.arid == ATOMIC_ID]
        responses = self.sc_watch.responses
        self.env.logger.info(f"SC responses (cycle, data, err) {responses}, atomic reads "
                             f"{atomic_reads}, atomic writes {atomic_writes}, resume at cycle "
                             f"{resume}")
        if atomic_writes:
            errors.append(f"SC after the rollback issued on AXI as writes {atomic_writes} "
                          f"(address, exclusive, response), the rollback cleared its reservation")
        if atomic_reads != [(hex(self.word), True)]:
            errors.append(f"atomic reads {atomic_reads}, expected the LR's one exclusive read of "
                          f"{self.word:#x}")
        if len(responses) != 1:
            errors.append(f"{len(responses)} responses to the SC, expected one after the resume")
        elif responses[0][1:] != (SC_FAILED, 0):
            errors.append(f"SC answered data {responses[0][1]} err {responses[0][2]}, expected "
                          f"data {SC_FAILED} (failure) with no reservation after the rollback")


# -----------------------------------------------------------------------------
# Retry count cleared by a verify in the detection cycle
# -----------------------------------------------------------------------------


class StepFlip:
    """Flips the last record of a chosen step at its next execution on one
    core, once per arming."""

    def __init__(self, model, now):
        self.step = None
        self.fired = []
        inner = model._record

        def record(step_object, rec):
            fields = inner(step_object, rec)
            if self.step is not None and step_object.index == self.step and rec.last:
                fields["wdata"] ^= 1
                self.fired.append((now(), self.step))
                self.step = None
            return fields
        model._record = record

    def arm(self, step):
        self.step = step


class SpuriousFetch:
    """A fetch request of the trailing core for one cycle, in the first
    cycle from the aimed model cycle on in which the core presents no fetch
    of its own, so the fetch compare fails on the valid bit."""

    def __init__(self, model):
        self.model = model
        self.aim = None
        self.fired = None
        inner = model._drive

        def drive(lanes):
            inner(lanes)
            if self.aim is None or model.cycles < self.aim or model.fetch_req is not None:
                return
            free = [ident for ident in range(kt.MAX_FETCHES) if ident not in model.fetch_out]
            if not free:
                return
            line = model.trace.pc_at(min(model.position, len(model.trace.steps) - 1)) \
                & ~(kt.LINE_BYTES - 1)
            model.freq_valid_i.value = 1
            model.freq_i.value = kt.FREQ.pack({"id": free[-1], "addr": line})
            self.fired = model.cycles
            self.aim = None
        model._drive = drive

    def arm(self, cycle):
        self.aim = cycle
        self.fired = None


class Completion:
    """Model cycle in which the leading core completes a chosen count."""

    def __init__(self, model):
        self.count = None
        self.cycle = None
        inner = model._drive

        def drive(lanes):
            inner(lanes)
            if self.count is not None and self.cycle is None and model.count >= self.count \
                    and model.state == RUNNING:
                self.cycle = model.cycles
        model._drive = drive

    def watch(self, count):
        self.count = count
        self.cycle = None


@fix_test
class RetryClearAtDetection(RollbackTest):
    """Interface, section 5.8. Record faults on the trailing core roll back
    one step BUILD_UP times in a row, so the retry counter climbs without
    progress. After the next resume the forced epoch verifies, and a
    spurious fetch of the trailing core is aimed at a cycle around the
    verify of the epoch after it (E2, DIST_MIN long), measured from the
    leading core's completion of E2. That rollback restores E2 when E2 had
    not verified by the cycle after detection, or else the epoch after E2.
    Each try moves the aim by a cycle until the detections on either side
    of the first verified one are known, which puts a detection in the
    cycle of E2's verify itself.

    A verify in the detection cycle clears the count of the earlier
    rollbacks and the counter stands at 1 for the new rollback. The run
    must go through that rollback with no assertion. RETRY_LIMIT is then
    set to 2: one more mismatch without progress must roll back (counter
    1 to 2) and the next escalate with cause 12 from the sequencer."""

    case = "retry"
    policy = {"DIST_MIN": 6, "DIST_MAX": 1024, "MARK1": 0xFFFF_FFFF, "MARK2": 0xFFFF_FFFF,
              "STORE_THRESH": 48, "STORE_AGE": 600, "RETRY_LIMIT": 255}
    FIRST_FAULT = 150
    FIRST_AIM = 0

    def make_config(self):
        program = os.environ.get("KUN_PROG", "policy")
        return TbConfig(programs=(program, program), seed=run_seed(),
                        latency=env_int("KUN_LATENCY", 40), stall=0.3, mode=self.mode)

    def setup(self):
        super().setup()
        self.flip = StepFlip(self.trail, self.now)
        self.fetch = SpuriousFetch(self.trail)
        self.completion = Completion(self.lead)
        self.distance = PolicyRegs.from_writes(self.policy).distance(1)
        self.tries = []

    def rollbacks(self):
        return [entry for entry in self.lead.restores if entry["kind"] == "rollback"]

    async def next_rollback(self, what):
        """Waits for the leading core's next resume after a rollback and
        returns its restored count, or None on an escalation or time-out."""
        dut = cocotb.top
        done = len(self.rollbacks())
        for _ in range(ROLLBACK_CYCLES):
            await RisingEdge(dut.clk_i)
            if len(self.rollbacks()) > done:
                return self.rollbacks()[-1]["count"]
            if self.monitor.escalation.cycle is not None:
                self.errors.append(f"fault pair rose at cycle {self.monitor.escalation.cycle} "
                                   f"waiting for {what}")
                return None
        self.errors.append(f"no rollback within {ROLLBACK_CYCLES} cycles for {what}")
        return None

    async def repeat_step(self, step, times):
        """Rolls back to step the given number of times by a record fault on
        its next execution, the forced epoch after each resume."""
        for number in range(times):
            self.flip.arm(step)
            restored = await self.next_rollback(f"the record fault on step {step}")
            if restored is None:
                return False
            if restored != step:
                self.errors.append(f"record fault {number} on step {step} in the forced epoch "
                                   f"restored count {restored}")
                return False
        return True

    async def attempt(self, restored, aim):
        """One try: the spurious fetch aim cycles after the leading core
        completes E2. Returns the try's record or None."""
        start = restored + 1
        end = start + self.distance
        self.completion.watch(end)
        dut = cocotb.top
        for _ in range(ROLLBACK_CYCLES):
            await RisingEdge(dut.clk_i)
            if self.completion.cycle is not None:
                break
        else:
            self.errors.append(f"the leading core never completed count {end}")
            return None
        self.fetch.arm(self.completion.cycle + aim)
        restored_now = await self.next_rollback(f"the spurious fetch {aim} cycles after E2")
        if restored_now is None:
            return None
        fired = None if self.fetch.fired is None else self.fetch.fired - self.completion.cycle
        record = {"aim": aim, "fired": fired,
                  "detection": self.lead.halt_cycle - self.completion.cycle,
                  "start": start, "end": end, "restored": restored_now,
                  "verified": restored_now == end}
        self.tries.append(record)
        self.env.logger.info(f"try {len(self.tries)}: {record}")
        if fired is None or restored_now not in (restored, start, end):
            self.errors.append(f"try {record}: restored count {restored_now}, expected the "
                               f"forced epoch's start {restored}, E2's start {start} or its "
                               f"end {end}")
            return None
        return record

    def next_aim(self, aim):
        """The aim of the next try, and whether the last try put its
        detection in the cycle of E2's verify."""
        rolled = [t["detection"] for t in self.tries if not t["verified"]]
        kept = [t["detection"] for t in self.tries if t["verified"]]
        last = self.tries[-1]
        lag = last["detection"] - last["aim"]
        if not kept:
            return aim + 1, False
        first = min(kept)
        if rolled and max(rolled) + 1 == first and last["verified"] \
                and last["detection"] == first + 1:
            return None, True
        if rolled and max(rolled) + 1 < first:
            return max(rolled) + 1 - lag, False
        if not rolled:
            return aim - 2, False
        return first + 1 - lag, False

    async def body(self):
        self.setup()
        self.fault_step = self.FIRST_FAULT
        first = OneShot(self.trail, self.now)
        first.record_flip(self.FIRST_FAULT, "wdata", 1)
        self.faults.append(first)
        await self.start_lockstep()
        restored = await self.next_rollback(f"the record fault on step {self.FIRST_FAULT}")
        aim, hit = self.FIRST_AIM, False
        while restored is not None and len(self.tries) < TRIES and not hit:
            if not await self.repeat_step(restored, BUILD_UP):
                break
            record = await self.attempt(restored, aim)
            if record is None:
                break
            restored = record["restored"]
            aim, hit = self.next_aim(aim)
        self.write_tries()
        if not hit:
            if restored is not None and not self.errors:
                self.errors.append(f"no detection in the cycle of E2's verify after "
                                   f"{len(self.tries)} tries: {self.tries}")
            return
        await self.limit_probe(restored)

    async def limit_probe(self, restored):
        """The counter stands at 1 after the last try: with RETRY_LIMIT 2 one
        more rollback of the same step is made and the next mismatch
        escalates with cause 12."""
        await self.write("RETRY_LIMIT", 2)
        self.flip.arm(restored)
        again = await self.next_rollback("the first mismatch after RETRY_LIMIT 2")
        if again is None:
            self.errors.append("the mismatch after the try in the verify cycle escalated, so the "
                               "retry counter did not stand at 1")
            return
        if again != restored:
            self.errors.append(f"first mismatch after the last try restored count {again}, "
                               f"expected {restored}")
        await self.write("CTRL", CTRL_ERR_CLR)
        self.flip.arm(again)
        dut = cocotb.top
        for _ in range(ROLLBACK_CYCLES):
            await RisingEdge(dut.clk_i)
            if self.monitor.escalation.cycle is not None:
                break
        else:
            self.errors.append("no escalation at the second mismatch with RETRY_LIMIT 2")
            return
        await ClockCycles(dut.clk_i, HOLD_CYCLES)
        info = await self.read("ERR_INFO")
        want = ERR_INFO_VALID | ERR_RETRY_LIMIT | SRC_SEQUENCER << 12
        if info & ERR_INFO_CAUSE_SOURCE != want:
            self.errors.append(f"ERR_INFO {info:#010x} at the escalation, expected cause "
                               f"{ERR_RETRY_LIMIT} from source {SRC_SEQUENCER}")
        status = await self.read("STATUS")
        if not status & STATUS_ESCALATED or int(dut.fault_o.value) != FAULT_ESCALATED:
            self.errors.append(f"STATUS {status:#x}, fault_o {dut.fault_o.value} after the "
                               f"retry limit, expected ESCALATED and 10")
        if self.env.sets[0].image.write_log:
            self.errors.append("stores written, but the loop's epochs hold none")
        for rollback in self.rollback_monitor.rollbacks:
            self.env.logger.info(f"rollback: {summary(rollback)}")

    def write_tries(self):
        folder = os.environ.get("KUN_RUN_DIR")
        if folder:
            Path(folder, RETRY_FILE).write_text(json.dumps(self.tries, indent=1) + "\n")


# -----------------------------------------------------------------------------
# Distance count from the lockstep entry
# -----------------------------------------------------------------------------


@fix_test
class DistanceFromEntry(PolicyTest):
    """Architecture, section 9. The lockstep entry counts as the first
    checkpoint and every boundary adds one. With DIST_MIN 26, DIST_MAX 62,
    MARK1 1 and MARK2 3 the epochs from START in mode 2 are 31, 31 and
    then 62 instructions long, so a record fault on step 100 of the
    register-only loop rolls back the epoch from count 62. CNT_EPOCHS at
    the end counts the epochs that the policy model places."""

    policy = {"DIST_MIN": 26, "DIST_MAX": 62, "MARK1": 1, "MARK2": 3, "STORE_THRESH": 48,
              "STORE_AGE": 600}
    FAULT_STEP = 100

    # First three epochs of the rule at these settings, as (start, end)
    EPOCHS = [(0, 31), (31, 62), (62, 124)]

    def arm(self):
        model = PolicyModel(self.trace, self.regs, self.device_ranges())
        model.epoch_of(self.FAULT_STEP)
        epochs = [(epoch.start, epoch.end) for epoch in model.closed()[:3]]
        if epochs != self.EPOCHS:
            self.errors.append(f"the policy model opens epochs {epochs}, the rule gives "
                               f"{self.EPOCHS}")
        return self.arm_plans([FaultPlan(self.FAULT_STEP, INSTRUCTION)])

    async def rollback_checks(self, finished, stores):
        await super().rollback_checks(finished, stores)
        self.errors += self.rollback_errors(self.plans)
        if finished:
            self.errors += await self.epoch_count_errors()
        await self.counters()
