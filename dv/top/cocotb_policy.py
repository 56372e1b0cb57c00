# =============================================================================
# cocotb_policy.py
# Adaptive boundary policy in lockstep with rollback
# =============================================================================

import os
from dataclasses import dataclass

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from cocotb_lockstep import HOLD_CYCLES, PROGRAM_CYCLES, env_int
from cocotb_rollback import DEVICE_RANGES, TEST_CYCLES, RollbackTest
from dv.tb import kun_types as kt
from dv.tb.env import CLOCK_PERIOD_PS, TbConfig, run_seed
from dv.tb.lockstep import (ERR_CRC, ERR_REQ_DATA, ERR_REQ_FETCH, ERR_WATCHDOG, FLD_DATA,
                            FLD_FETCH_ADR, FLD_NONE, FLD_SIGNATURE, RESTORE_DRAIN, RESTORE_HALT,
                            SRC_COMPARE, SRC_SIGNATURE)
from dv.tb.policy_ref import (DEVICE, DRAIN, EPOCH_IDS, INSTRUCTION, INTERRUPT, POST_ROLLBACK,
                              STORE_AGE, STORE_THRESHOLD, PolicyModel, PolicyRegs)
from dv.tb.ref_model import CTRL_ERR_CLR, ERR_INFO_VALID, STATUS_ESCALATED, STATUS_MODE_BUSY
from dv.tb.rollback import OneShot
from dv.tb.rollback_corners import BankPoll, UndoPowerWatch

# Instructions the trailing core can complete between the boundary that
# closes a mismatching epoch and its own halt: the signature pipeline, the
# halt a cycle after detection and SKEW, at two instructions a cycle. The
# specification bounds none of these, so the figure is the testbench's.
HALT_SLACK = 64

ERR_INFO_CHECKED = 0x8000_F0FF
ERR_INFO_FIELD = 0x0000_00F0
BOUNDARY_DOUBT = 8

# Steps between two faults of one run, more than a core completes between a
# mismatching epoch's end and its halt
SPACING = 48
MODE_READS = 2_000
STALL_CAUSES = 7


def policy_test(cls):
    """Registers a test with a simulation-time watchdog of TEST_CYCLES."""
    return pyuvm.test(timeout_time=TEST_CYCLES * CLOCK_PERIOD_PS, timeout_unit="ps")(cls)


def epoch_field(info):
    return info >> 8 & 0xF


RECORD = "record"
REQUEST = "request"
FETCH = "fetch"
WATCHDOG = "watchdog"
REPLAY = "replay"
ERR_REPLAY = 5
ATOMIC_ID = 0b1000

# The interface names no source unit for a replay mismatch
SOURCE_BITS = 0xF << 12

# ERR_INFO of each fault kind, less the epoch
LOGGED = {
    RECORD:   ERR_INFO_VALID | ERR_CRC | FLD_SIGNATURE << 4 | SRC_SIGNATURE << 12,
    REQUEST:  ERR_INFO_VALID | ERR_REQ_DATA | FLD_DATA << 4 | SRC_COMPARE << 12,
    FETCH:    ERR_INFO_VALID | ERR_REQ_FETCH | FLD_FETCH_ADR << 4 | SRC_COMPARE << 12,
    WATCHDOG: ERR_INFO_VALID | ERR_WATCHDOG | FLD_NONE << 4 | SRC_SIGNATURE << 12,
    REPLAY:   ERR_INFO_VALID | ERR_REPLAY | FLD_NONE << 4,
}


@dataclass
class FaultPlan:
    """A fault on the trailing core, the trigger whose boundary starts the
    epoch it rolls back, and an own check of the restored count for a
    boundary the model cannot place. A record fault flips the step's last
    record at the given execution. A request fault changes the data of the
    step's first data request, and a fetch fault the address of the first
    fetch once the core has reached the step, both found by the request
    compare at once. A watchdog fault withholds the records from the step
    on until the halt. A replay fault changes the data of the step's second
    presentation on both cores, so that the re-executed drain point differs
    from its replay entry."""
    step: int
    trigger: str
    execution: int = 1
    check: object = None
    kind: str = RECORD

    @property
    def logged(self):
        return LOGGED[self.kind]


# -----------------------------------------------------------------------------
# Faults on chosen executions
# -----------------------------------------------------------------------------


def chained(model, name, install):
    """Installs a request hook of a OneShot behind the hook the model
    already has, because OneShot replaces it."""
    previous = getattr(model, name)
    install()
    hook = getattr(model, name)
    if previous is not None:
        setattr(model, name, lambda fields, cycle: hook(previous(fields, cycle), cycle))


class RecordFault:
    """Flips one field of a step's last record on the trailing core at the
    chosen executions of the step (1 for the first), so a step executed
    again after a rollback can be hit on purpose."""

    def __init__(self, model, now, step, executions=(1,), name="wdata", change=1):
        self.model = model
        self.now = now
        self.step = step
        self.executions = set(executions)
        self.seen = 0
        self.fired = []
        inner = model._record

        def record(step_object, rec):
            fields = inner(step_object, rec)
            if step_object.index == step and rec.last:
                self.seen += 1
                if self.seen in self.executions:
                    fields[name] ^= change
                    self.fired.append((self.now(), self.seen))
            return fields
        model._record = record

    @property
    def fired_cycle(self):
        return self.fired[0][0] if self.fired else None

    @property
    def description(self):
        return (f"record of step {self.step} flipped at executions "
                f"{[execution for _, execution in self.fired]}")


# -----------------------------------------------------------------------------
# Base test
# -----------------------------------------------------------------------------


class PolicyTest(RollbackTest):
    """Mode 2 runs whose rollbacks show where the policy placed boundaries.

    Boundaries are not visible at the ports. A record fault on the trailing
    core makes the epoch that holds the faulty step fail its signature
    compare when that epoch closes, and with every older epoch verified the
    rollback restores the epoch's start count. So each rollback shows one
    boundary exactly (the restored retirement count), the end of the same
    epoch within HALT_SLACK (the trailing core stops between that boundary
    and HALT_SLACK instructions after it), and the epoch's identifier in
    ERR_INFO[11:8], which advances by one per epoch. Boundaries between two
    rollbacks are seen only through these and through CNT_EPOCHS at the
    end, which counts every epoch of the surviving timeline.
    """

    default_program = "policy"
    policy = {}

    def make_config(self):
        self.case = "policy"
        program = os.environ.get("KUN_PROG", self.default_program)
        return TbConfig(programs=(program, program), seed=run_seed(),
                        latency=env_int("KUN_LATENCY", 40), stall=0.3, mode=self.mode)

    def setup(self):
        super().setup()
        self.banks = BankPoll(self.env.apb, self.now)
        self.banks.start()
        self.power = UndoPowerWatch(cocotb.top, self.now)
        self.regs = PolicyRegs.from_writes(self.policy)
        self.model = PolicyModel(self.trace, self.regs, self.device_ranges())
        self.logged = []
        self.rollback_logs = []
        self.plans = []
        cocotb.start_soon(self.log_rollbacks())

    def device_ranges(self):
        return DEVICE_RANGES

    def extra_checks(self):
        errors = super().extra_checks()
        if hasattr(self, "power"):
            errors += self.power.errors(self.banks.samples)
        return errors

    def arm_plans(self, plans):
        self.plans = plans
        self.expected_rollbacks = len(plans)
        for plan in plans:
            if plan.kind == RECORD:
                fault = RecordFault(self.trail, self.now, plan.step, (plan.execution,))
            else:
                fault = OneShot(self.trail, self.now)
                if plan.kind == REQUEST:
                    chained(self.trail, "dreq_hook", lambda: fault.dreq_field(
                        plan.step, "data", lambda value: value ^ 1))
                elif plan.kind == FETCH:
                    chained(self.trail, "freq_hook", lambda: fault.freq_field(
                        plan.step, "addr", lambda value: value ^ 0x40))
                elif plan.kind == WATCHDOG:
                    fault.records_stop(plan.step)
                else:
                    lead = OneShot(self.lead, self.now)
                    for model, shot in ((self.trail, fault), (self.lead, lead)):
                        chained(model, "dreq_hook", lambda shot=shot: shot.dreq_field(
                            plan.step, "data", lambda value: value ^ 1, presentation=2))
                    self.faults.append(lead)
            self.faults.append(fault)
        self.env.logger.info("faults at " + ", ".join(
            f"step {plan.step} execution {plan.execution} ({plan.kind}, {plan.trigger})"
            for plan in plans))
        return True

    async def log_rollbacks(self):
        """ERR_INFO and ROLLBACK_LOG in each rollback's halt, then ERR_CLR,
        so that the next rollback's mismatch is the first error again. The log is left alone
        once the fault pair has risen."""
        dut = cocotb.top
        restore = dut.core0_restore_o
        previous = 1
        while True:
            await RisingEdge(dut.clk_i)
            word = int(restore.value)
            halt = word >> RESTORE_HALT & 1
            rose = halt and not previous and not word >> RESTORE_DRAIN & 1
            previous = halt
            if not rose or self.lead.state == 0 and not self.lead.restores:
                continue
            await ClockCycles(dut.clk_i, 2)
            info = await self.read("ERR_INFO")
            log = await self.read("ROLLBACK_LOG")
            if self.monitor.escalation.cycle is None:
                await self.write("CTRL", CTRL_ERR_CLR)
                self.logged.append(info)
                self.rollback_logs.append(log)

    async def err_info_errors(self):
        errors = []
        for number, (info, plan) in enumerate(zip(self.logged, getattr(self, "plans", []))):
            mask = ERR_INFO_CHECKED & ~SOURCE_BITS if plan.kind == REPLAY else ERR_INFO_CHECKED
            if info & mask != plan.logged:
                errors.append(f"rollback {number}: ERR_INFO {info:#010x}, expected "
                              f"{plan.logged:#010x} in the bits other than the epoch")
        return errors

    async def counters(self):
        """Stall counters and CNT_EPOCHS, read for the log and the cover
        points of mode 2."""
        values = {}
        for name in ["CNT_EPOCHS", "CNT_ROLLBACK", "CNT_ECC"] + \
                [f"CNT_STALL{k}" for k in range(STALL_CAUSES)]:
            values[name] = await self.read(name)
        self.env.logger.info(f"counters {values}")
        return values

    # Rollbacks against the model

    def rollback_errors(self, plans):
        """plans lists a FaultPlan per rollback in order. Each restored
        count must be the model's start of the epoch holding the faulty
        step, the trailing core must stop after the model's end of it, and
        the epoch identifiers in ERR_INFO must advance as the model's. A
        plan with a check of its own (the store age) places the boundary it
        finds in the model instead."""
        errors = []
        lead = [entry for entry in self.lead.restores if entry["kind"] == "rollback"]
        trail = [entry for entry in self.trail.restores if entry["kind"] == "rollback"]
        idents = []
        for number, (plan, ahead, behind) in enumerate(zip(plans, lead, trail)):
            restored, halted = ahead["count"], behind["halt_position"]
            if plan.check is not None:
                found = plan.check(restored)
                errors += [f"rollback {number}: {error}" for error in found]
                if not found:
                    self.model.close(restored, plan.trigger)
            epoch = self.model.epoch_of(plan.step)
            if plan.kind == REQUEST:
                # The request compare can find the fault before the epoch
                # ahead of the drain point has verified, so that epoch may
                # be the target.
                earlier = [e for e in self.model.epochs if e.end == epoch.start]
                if earlier and restored == earlier[0].start:
                    epoch = earlier[0]
            elif plan.kind == FETCH:
                # A fetch runs ahead of retirement, so the target is only
                # known to be an epoch of the model that the leading core
                # had reached.
                self.model.advance(ahead["halt_position"])
                found = [e for e in self.model.epochs if e.start == restored]
                epoch = found[0] if found and restored <= ahead["halt_position"] else epoch
            self.env.logger.info(
                f"rollback {number}: fault at step {plan.step} ({plan.trigger}), model epoch "
                f"[{epoch.start}, {epoch.end}) D {epoch.distance} after {epoch.checkpoints} "
                f"checkpoints, identifier {epoch.ident}; restored count {restored}, trailing core "
                f"halted at {halted}, leading at {ahead['halt_position']}")
            if restored != epoch.start:
                errors.append(f"rollback {number} for the fault at step {plan.step}: restored "
                              f"count {restored}, the model's epoch starts at {epoch.start} "
                              f"({plan.trigger} boundary, D {epoch.distance} after "
                              f"{epoch.checkpoints} checkpoints since the last rollback)")
            elif plan.kind == RECORD and not epoch.end <= halted <= epoch.end + HALT_SLACK:
                errors.append(f"rollback {number}: the trailing core halted at count {halted}, "
                              f"the model's epoch [{epoch.start}, {epoch.end}) of D "
                              f"{epoch.distance} ends {epoch.end}, so the mismatch was found "
                              f"outside [{epoch.end}, {epoch.end + HALT_SLACK}]")
            elif plan.trigger is not None:
                self.env.cover.hit(f"trigger.{plan.trigger}", 2)
            idents.append(epoch.ident)
            errors += self.epoch_errors(number, restored, ahead["halt_position"])
            self.model.rollback(restored)
        if len(lead) != len(plans):
            errors.append(f"{len(lead)} rollbacks, the faults need {len(plans)}")
        records = [(number, info, ident) for number, (info, ident, plan)
                   in enumerate(zip(self.logged, idents, plans)) if plan.kind == RECORD]
        if records and len(self.logged) == len(idents):
            _, first, base = records[0]
            for number, info, ident in records:
                want = (epoch_field(first) + ident - base) % EPOCH_IDS
                if epoch_field(info) != want:
                    errors.append(f"rollback {number}: ERR_INFO epoch {epoch_field(info)}, the "
                                  f"model's epochs since the first logged one give {want}")
        return errors

    def epoch_errors(self, number, restored, halted):
        """Epochs rolled back, the target and every younger one the model
        opens up to the leading core's halt, against EPOCHS of the
        rollback's ROLLBACK_LOG. A boundary within BOUNDARY_DOUBT
        instructions of the halt may have come after detection, and then
        the number is not known."""
        self.model.advance(halted)
        ends = [end for end, _ in self.model.boundaries() if restored < end <= halted]
        if ends and ends[-1] > halted - BOUNDARY_DOUBT or number >= len(self.rollback_logs):
            return []
        log = self.rollback_logs[number]
        epochs = log >> 8 & 0xF
        if not log >> 31 or epochs != len(ends) + 1:
            return [f"rollback {number}: ROLLBACK_LOG {log:#010x} (EPOCHS {epochs}), the model "
                    f"restores {len(ends) + 1} epochs from count {restored} to the halt at "
                    f"{halted}"]
        return []

    async def epoch_count_errors(self):
        self.model.finish()
        verified = len(self.model.closed())
        epochs = await self.read("CNT_EPOCHS")
        self.env.logger.info(f"CNT_EPOCHS {epochs}, model {verified}: "
                             f"{self.model.boundaries()}")
        if epochs != verified:
            return [f"CNT_EPOCHS {epochs}, the model's surviving timeline holds {verified} "
                    f"epochs"]
        return []


# -----------------------------------------------------------------------------
# Distance marks
# -----------------------------------------------------------------------------


@policy_test
class PolicyDistance(PolicyTest):
    """The distance steps from DIST_MIN to DIST_MAX/2 at MARK1 checkpoints
    since the last rollback and to DIST_MAX at MARK2. Four record faults on
    the register-only loop roll back an epoch of D = DIST_MIN before MARK1,
    one of D = DIST_MAX/2, one of D = DIST_MAX after the climb back from a
    rollback, and then the epoch right after the post-rollback boundary,
    whose start is the restored count plus one."""

    policy = {"DIST_MIN": 24, "DIST_MAX": 192, "MARK1": 3, "MARK2": 5, "STORE_THRESH": 48,
              "STORE_AGE": 600}

    def arm(self):
        model = PolicyModel(self.trace, self.regs, self.device_ranges())
        regs = self.regs
        plans = []

        def middle(epoch):
            return (epoch.start + epoch.end) // 2

        # An epoch of DIST_MIN opened one checkpoint short of MARK1
        epoch = next(e for e in self.epochs(model) if e.checkpoints == regs.first_mark - 1)
        plans.append(FaultPlan(middle(epoch), INSTRUCTION))
        model.rollback(epoch.start)

        # DIST_MAX/2 after MARK1, then DIST_MAX after MARK2
        for checkpoints in (regs.first_mark + 1, regs.second_mark + 1):
            epoch = next(e for e in self.epochs(model, model.position)
                         if e.checkpoints == checkpoints)
            plans.append(FaultPlan(middle(epoch), INSTRUCTION))
            model.rollback(epoch.start)

        # The first epoch after the post-rollback boundary, on the step's
        # second execution
        restored = model.rollbacks[-1]
        plans.append(FaultPlan(restored + 1 + regs.low // 2, POST_ROLLBACK, execution=2))
        return self.arm_plans(plans)

    @staticmethod
    def epochs(model, start=0):
        """Closed epochs from count start on, running the model as needed."""
        seen = 0
        total = len(model.trace.steps)
        while True:
            model.advance(model.position + 1)
            closed = [e for e in model.closed() if e.start >= start]
            for epoch in closed[seen:]:
                yield epoch
            seen = len(closed)
            if model.position >= total:
                return

    async def rollback_checks(self, finished, stores):
        await super().rollback_checks(finished, stores)
        self.errors += self.rollback_errors(self.plans)
        if finished:
            self.errors += await self.epoch_count_errors()
        await self.counters()


# -----------------------------------------------------------------------------
# Buffer utilization
# -----------------------------------------------------------------------------


@policy_test
class PolicyUtilization(PolicyTest):
    """A burst of 80 stores with B responses KUN_B_LATENCY cycles late
    fills the store buffer, and the epochs that hold its last stores stay
    unverified while those stores wait for entries. Then only the
    register-only loop runs. With MARK1 and MARK2 out of reach the distance
    is DIST_MIN, unless both buffers are above their utilization marks.

    KUN_UTIL=raise sets the marks to one slot and eight entries. An epoch
    opened during the burst's tail then has D = DIST_MAX/2, and a record
    fault in the loop, placed where every such opening leaves it inside
    the raised epoch, rolls back an epoch of exactly DIST_MAX/2. Which
    boundary opens it depends on when the waiting stores are taken, so its
    start is logged and not predicted. KUN_UTIL=control sets the marks out
    of reach (eight slots, 64 entries), and the same fault rolls back the
    model's epoch of DIST_MIN, start included."""

    default_program = "policy_util"
    policy = {"DIST_MIN": 48, "DIST_MAX": 512, "MARK1": 0xFFFF_FFFF, "MARK2": 0xFFFF_FFFF,
              "STORE_THRESH": 48, "STORE_AGE": 1500}
    MARKS = {"raise": 0x0008_0001, "control": 0x0040_0008}
    AFTER_BURST = 210

    def setup(self):
        self.variant = os.environ.get("KUN_UTIL", "raise")
        self.policy = dict(self.policy, UTIL_MARKS=self.MARKS[self.variant])
        super().setup()
        self.env.sets[0].data.write_latency = env_int("KUN_B_LATENCY", 80)

    def arm(self):
        symbols = self.env.cores[0].symbols
        end = next(step.index for step in self.trace.steps if step.pc == symbols["burst_end"])
        self.fault_step = end + self.AFTER_BURST
        return self.arm_plans([FaultPlan(self.fault_step, INSTRUCTION)])

    async def rollback_checks(self, finished, stores):
        await super().rollback_checks(finished, stores)
        if self.variant == "control":
            self.errors += self.rollback_errors(self.plans)
        else:
            self.errors += self.raised_errors()
        await self.counters()

    def raised_errors(self):
        lead = [entry for entry in self.lead.restores if entry["kind"] == "rollback"]
        trail = [entry for entry in self.trail.restores if entry["kind"] == "rollback"]
        if not lead or not trail:
            return ["no rollback to measure the raised epoch by"]
        restored, halted = lead[0]["count"], trail[0]["halt_position"]
        half = self.regs.half
        self.env.logger.info(f"fault at step {self.fault_step}: restored count {restored}, "
                             f"trailing core halted at {halted}, so the epoch ends in "
                             f"[{halted - HALT_SLACK}, {halted}] (DIST_MIN {self.regs.low}, "
                             f"DIST_MAX/2 {half})")
        if restored > self.fault_step:
            return [f"restored count {restored} lies after the faulty step {self.fault_step}"]
        if not restored + half <= halted <= restored + half + HALT_SLACK:
            return [f"the epoch from count {restored} that holds the faulty step "
                    f"{self.fault_step} ended in [{halted - HALT_SLACK}, {halted}], expected "
                    f"at {restored + half} for D = DIST_MAX/2 with both buffers above their "
                    f"marks"]
        return []


# -----------------------------------------------------------------------------
# Triggers
# -----------------------------------------------------------------------------


class RetireLog:
    """Edge at which the leading core's records put the retirement count at
    each value, as the block samples them. A resume restarts the count at
    the restored value."""

    def __init__(self, dut, model):
        self.dut = dut
        self.model = model
        self.edges = {}
        self.count = 0
        self.edge = 0

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        retire = dut.core0_retire_i
        restores = 0
        while True:
            await RisingEdge(dut.clk_i)
            self.edge += 1
            if len(self.model.restores) != restores:
                restores = len(self.model.restores)
                self.count = self.model.restores[-1]["count"]
            word = int(retire.value)
            for lane in range(kt.NUM_LANES):
                record = word >> (lane * RECORD_BITS)
                if record >> REC_VALID & 1 and record >> REC_LAST & 1:
                    self.count += 1
                    self.edges.setdefault(self.count, []).append(self.edge)


RECORD_BITS = 248
REC_VALID = 247
REC_LAST = 246


@policy_test
class PolicyTriggers(PolicyTest):
    """One record fault per trigger on the stretches of the triggers
    program, each rolling back the epoch that the trigger's boundary
    opens: a fence's own epoch (boundary before it), the epoch after a
    second fence, a device store's own epoch, the epoch after a second
    device store, a device load's own epoch (replayed when re-executed),
    the epoch after the fourth store at STORE_THRESH 4, the epoch that the
    store age opens in a long loop after a single store, and the epoch
    that an interrupt's trap record opens. DIST_MIN and DIST_MAX are 1024,
    so the distance places no boundary.

    The store age boundary depends on time. Its restored count must be a
    count whose instruction the block sampled STORE_AGE cycles after the
    store's record, less one for the cycle in which the record is counted
    and up to AGE_SLACK cycles more for the policy's stages, and it is then
    placed in the model."""

    default_program = "policy_triggers"
    policy = {"DIST_MIN": 1024, "DIST_MAX": 1024, "MARK1": 0xFFFF_FFFF, "MARK2": 0xFFFF_FFFF,
              "STORE_THRESH": 4, "STORE_AGE": 64}
    AGE_SLACK = 8
    AGE_FAULT = 160

    def setup(self):
        super().setup()
        self.retired = RetireLog(cocotb.top, self.lead)
        self.retired.start()

    def arm(self):
        symbols = self.env.cores[0].symbols

        def step(symbol, offset=0):
            pc = symbols[symbol]
            return next(s.index for s in self.trace.steps if s.pc == pc) + offset

        self.age_store = step("age_store")
        trap = next(s.index for s in self.trace.steps if s.trap is not None and s.trap.intr)
        plans = [
            FaultPlan(step("fence_first"), DRAIN),
            FaultPlan(step("after_fence"), DRAIN),
            FaultPlan(step("device_store"), DEVICE),
            FaultPlan(step("after_device"), DEVICE),
            FaultPlan(step("device_load"), DRAIN),
            FaultPlan(step("fifth_store"), STORE_THRESHOLD),
            FaultPlan(self.age_store + self.AGE_FAULT, STORE_AGE, check=self.age_errors),
            FaultPlan(trap, INTERRUPT),
        ]
        return self.arm_plans(plans)

    def age_errors(self, restored):
        """The instruction that ends at count restored was sampled at least
        STORE_AGE cycles after the store's record, and the one before it
        was not, within AGE_SLACK."""
        edges = self.retired.edges
        store = edges.get(self.age_store + 1, [None])[0]
        last = edges.get(restored, [None])[0]
        age = self.regs.age
        waited = None if None in (store, last) else last - store
        self.env.logger.info(f"store age: store record at edge {store}, restored count "
                             f"{restored} completed at edge {last}, {waited} cycles after the "
                             f"store, STORE_AGE {age}")
        if store is None or last is None:
            return [f"no record edge for the store at step {self.age_store} or for count "
                    f"{restored}"]
        if not self.age_store < restored <= self.age_store + self.AGE_FAULT:
            return [f"store age boundary at count {restored}, outside the loop after the store "
                    f"at step {self.age_store}"]
        if not age - 1 <= last - store <= age + self.AGE_SLACK:
            return [f"store age boundary after the instruction completed {last - store} cycles "
                    f"after the store's record, STORE_AGE is {age}"]
        return []

    async def rollback_checks(self, finished, stores):
        await super().rollback_checks(finished, stores)
        self.errors += self.rollback_errors(self.plans)
        await self.counters()


# -----------------------------------------------------------------------------
# Interrupts
# -----------------------------------------------------------------------------


class IrqCounts:
    """Per core, the retirement count from retire_i, restarted at each
    resume at the count the core model resumed at, and every change of
    irq_o as (edge, value, count), the count being the instructions the
    core had completed when it first saw the change."""

    def __init__(self, dut, models):
        self.dut = dut
        self.models = models
        self.edge = 0
        self.counts = [0, 0]
        self.changes = ([], [])
        self.resumes = ([], [])
        self.last_irq = [0, 0]

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        ports = [(getattr(dut, f"core{core}_retire_i"), getattr(dut, f"core{core}_irq_o"),
                  getattr(dut, f"core{core}_restore_o")) for core in range(2)]
        halted = [1, 1]
        restores = [0, 0]
        while True:
            await RisingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                continue
            self.edge += 1
            for core, (retire, irq, restore) in enumerate(ports):
                model = self.models[core]
                if len(model.restores) != restores[core]:
                    restores[core] = len(model.restores)
                    self.counts[core] = model.restores[-1]["count"]
                halt = int(restore.value) >> RESTORE_HALT & 1
                if halted[core] and not halt:
                    self.resumes[core].append(self.edge)
                halted[core] = halt
                word = int(retire.value)
                for lane in range(kt.NUM_LANES):
                    record = word >> (lane * RECORD_BITS)
                    if record >> REC_VALID & 1 and record >> REC_LAST & 1:
                        self.counts[core] += 1
                value = int(irq.value)
                if value != self.last_irq[core]:
                    self.changes[core].append((self.edge, value, self.counts[core]))
                    self.last_irq[core] = value

    def errors(self, skew):
        """Both cores see the same changes at the same counts, the trailing
        core SKEW cycles later. The first difference is reported with the
        value core0 had held."""
        lead, trail = self.changes
        for number, (first, second) in enumerate(zip(lead, trail)):
            if first[1:] != second[1:] or second[0] - first[0] != skew:
                held = lead[number - 1][1] if number else 0
                return [f"irq_o change {number}: core1 saw {second[1]:#x} at edge {second[0]} "
                        f"after {second[2]} instructions, where core0 saw its next change "
                        f"({first[1]:#x}) at edge {first[0]} after {first[2]} and had held "
                        f"{held:#x} since edge {lead[number - 1][0] if number else 0}; core1 "
                        f"resumed at edges {self.resumes[1][:8]}"]
        if len(lead) != len(trail):
            return [f"core0 saw {len(lead)} irq_o changes and core1 {len(trail)}"]
        return []


@policy_test
class InterruptBoundaries(PolicyDistance):
    """irq0_i changes aimed at the model's boundaries, and one change in
    each rollback between the halt and the resume, during the four
    rollbacks of PolicyDistance. Both cores must see every irq_o change at
    the same retirement count, SKEW cycles apart, across the rollbacks.
    The core models take no interrupt (mie stays 0), so the count at which
    each core first sees a change stands for the instruction it would be
    taken on. At least one change must reach the leading core within a
    cycle of a boundary."""

    AIM = 10

    def setup(self):
        super().setup()
        self.irqs = IrqCounts(cocotb.top, [self.lead, self.trail])
        self.irqs.start()
        self.retired = RetireLog(cocotb.top, self.lead)
        self.retired.start()
        self.aim_model = PolicyModel(self.trace, self.regs, self.device_ranges())
        self.rollback_changes = []
        cocotb.start_soon(self.aim())
        cocotb.start_soon(self.during_rollbacks())

    def toggle(self):
        dut = cocotb.top
        dut.irq0_i.value = int(dut.irq0_i.value) ^ self.random.randrange(1, 8)
        dut.irq1_i.value = self.random.randrange(8)

    async def aim(self):
        """Changes irq0_i when core0 is up to AIM instructions short of the
        next boundary of the model, after a wait of up to two cycles, so the
        change reaches irq_o through the synchronizer around the boundary."""
        dut = cocotb.top
        rollbacks = 0
        while True:
            await RisingEdge(dut.clk_i)
            done = [entry for entry in self.lead.restores if entry["kind"] == "rollback"]
            if len(done) != rollbacks:
                rollbacks = len(done)
                self.aim_model.rollback(done[-1]["count"])
            count = self.lead.count
            self.aim_model.advance(count + 64)
            ahead = [end for end, _ in self.aim_model.boundaries() if end > count]
            if not ahead or count < ahead[0] - self.random.randrange(0, self.AIM):
                continue
            await ClockCycles(dut.clk_i, self.random.randrange(0, 3))
            self.toggle()
            while self.lead.count < ahead[0] and self.lead.state == 0:
                await RisingEdge(dut.clk_i)

    async def during_rollbacks(self):
        dut = cocotb.top
        restore = dut.core0_restore_o
        previous = 1
        while True:
            await RisingEdge(dut.clk_i)
            word = int(restore.value)
            halt = word >> RESTORE_HALT & 1
            if halt and not previous and not word >> RESTORE_DRAIN & 1:
                await ClockCycles(dut.clk_i, self.random.randrange(4, 60))
                self.toggle()
                self.rollback_changes.append(self.now())
            previous = halt

    async def rollback_checks(self, finished, stores):
        await super().rollback_checks(finished, stores)
        self.errors += self.irqs.errors(self.skew)
        boundaries = [self.retired.edges.get(end, []) for end, _ in self.model.boundaries()]
        edges = sorted(edge for group in boundaries for edge in group)
        offsets = []
        for edge, _, _ in self.irqs.changes[0]:
            if edges:
                nearest = min(edges, key=lambda boundary: abs(boundary - edge))
                offsets.append(edge - nearest)
        near = {offset: offsets.count(offset) for offset in range(-4, 5)}
        self.env.logger.info(f"irq_o changes {len(self.irqs.changes[0])}, {len(edges)} boundary "
                             f"edges, changes by offset from the nearest {near}, changes in "
                             f"rollbacks at cycles {self.rollback_changes}")
        if not any(near.get(offset) for offset in (-1, 0, 1)):
            self.errors.append("no irq_o change reached core0 within a cycle of a boundary")
        if len(self.rollback_changes) < self.expected_rollbacks:
            self.errors.append(f"irq0_i changed in {len(self.rollback_changes)} of "
                               f"{self.expected_rollbacks} rollbacks")


@policy_test
class InterruptReplay(PolicyTest):
    """A record fault on the device load of the triggers program rolls back
    the load's own epoch after the device read, so the re-executed load is
    answered from the replay buffer. irq0_i rises two cycles after the
    leading core's resume, while the replay entry is pending, so irq_o
    must stay 0 on both cores until the load's instruction completes and
    then rise at the same retirement count on both, SKEW cycles apart.
    The device is read once, as in Spike, and CNT_REPLAY counts the
    reuse."""

    default_program = "policy_triggers"
    policy = PolicyTriggers.policy
    EXTERNAL = 0b100

    def setup(self):
        super().setup()
        self.irqs = IrqCounts(cocotb.top, [self.lead, self.trail])
        self.irqs.start()

    def arm(self):
        pc = self.env.cores[0].symbols["device_load"]
        self.load = next(step.index for step in self.trace.steps if step.pc == pc)
        cocotb.start_soon(self.raise_after_resume())
        return self.arm_plans([FaultPlan(self.load, DRAIN)])

    async def raise_after_resume(self):
        dut = cocotb.top
        while not any(entry["kind"] == "rollback" for entry in self.lead.restores):
            await RisingEdge(dut.clk_i)
        await ClockCycles(dut.clk_i, 2)
        dut.irq0_i.value = self.EXTERNAL
        self.raised = self.now()

    async def rollback_checks(self, finished, stores):
        await super().rollback_checks(finished, stores)
        self.errors += self.rollback_errors(self.plans)
        self.errors += self.irqs.errors(self.skew)
        replays = await self.read("CNT_REPLAY")
        if replays < 1:
            self.errors.append(f"CNT_REPLAY {replays} after the device load's re-execution")
        changes = self.irqs.changes[0]
        resume = self.irqs.resumes[0][-1] if self.irqs.resumes[0] else None
        after = [change for change in changes if resume is not None and change[0] > resume]
        self.env.logger.info(f"device load at step {self.load}, core0 resumed at edge {resume}, "
                             f"irq0_i raised at cycle {getattr(self, 'raised', None)}, irq_o "
                             f"changes {changes}, CNT_REPLAY {replays}")
        if not after:
            self.errors.append("irq_o never rose after the resume")
        elif after[0][2] < self.load + 1:
            self.errors.append(f"irq_o changed to {after[0][1]:#x} on core0 after {after[0][2]} "
                               f"instructions, before the replayed device load at step "
                               f"{self.load} completed")
        else:
            self.env.cover.hit("irq.held_by_replay", 2)


# -----------------------------------------------------------------------------
# Replay
# -----------------------------------------------------------------------------


@policy_test
class PolicyReplay(PolicyTest):
    """Drain points of the atomics program rolled back after and before
    their access. A record fault on an AMO and on a successful SC rolls
    back the access's own epoch after its write completed, so the
    re-executed access is answered from the replay buffer with no second
    AXI access. The AMO's second execution differs from its replay entry on
    both cores, which rolls back again with cause 5, and its third is
    answered from the replay buffer. A request fault on a later AMO's data is found before the
    AMO is issued, so it is abandoned and issued again when re-executed.
    A watchdog fault (records withheld, CRC_WATCHDOG 128) follows, and a
    fetch fault on the first fetch from that step on, which is the refetch
    after the watchdog's rollback, for the other mismatch causes of mode 2. Memory, every value
    and CNT_REPLAY are checked against Spike."""

    default_program = "atomics"
    policy = {"CRC_WATCHDOG": 128}

    def arm(self):
        steps = [step.index for step in self.trace.steps if step.access is not None
                 and step.trap is None and step.access.op in (kt.DOP_AMO, kt.DOP_SC)]
        amo = [index for index in steps if self.trace.steps[index].access.op == kt.DOP_AMO]
        succeeded = [index for index in steps if self.trace.steps[index].access.op == kt.DOP_SC
                     and self.trace.steps[index].access.expected == 0]
        first = amo[0]
        later = next(index for index in amo if index > first + SPACING)
        sc = next(index for index in succeeded if index > later + SPACING)
        stop = sc + SPACING
        return self.arm_plans([FaultPlan(first, DRAIN), FaultPlan(first, DRAIN, kind=REPLAY),
                               FaultPlan(later, DRAIN, kind=REQUEST), FaultPlan(sc, DRAIN),
                               FaultPlan(stop, None, kind=WATCHDOG),
                               FaultPlan(stop, None, kind=FETCH)])

    async def rollback_checks(self, finished, stores):
        await super().rollback_checks(finished, stores)
        self.errors += self.rollback_errors(self.plans)
        replays = await self.read("CNT_REPLAY")
        self.env.logger.info(f"CNT_REPLAY {replays}")
        if replays < 2:
            self.errors.append(f"CNT_REPLAY {replays}, the AMO and the SC rolled back after "
                               f"their writes must each be answered from the replay buffer")
        if self.atomic_reads() > self.spike_atomics():
            self.errors.append(f"{self.atomic_reads()} exclusive reads of ID 1000, more than "
                               f"the {self.spike_atomics()} atomics that read in Spike")
        await self.counters()


    def atomic_reads(self):
        return sum(1 for read in self.env.sets[0].image.read_log
                   if read.arid == ATOMIC_ID and read.exclusive)

    def spike_atomics(self):
        return sum(1 for step in self.trace.steps if step.access is not None
                   and step.trap is None and step.access.op in (kt.DOP_AMO, kt.DOP_LR))


# -----------------------------------------------------------------------------
# Retry limit
# -----------------------------------------------------------------------------


@policy_test
class PolicyRetry(PolicyTest):
    """A record fault on every execution of one step of the register-only
    loop. The first rollback restores the step's epoch, and each later one
    the epoch after the post-rollback boundary, one count further on, so no
    epoch opened after a forced post-rollback epoch verifies and the retry
    counter is never cleared. RETRY_LIMIT (3) rollbacks are made, to the
    model's counts, and the fourth mismatch escalates with cause 12 from
    the rollback sequencer. ERR_CLR in each rollback's halt leaves cause 12
    as the first error. Both cores stay halted with no restore traffic
    after the escalation. With KUN_RETRY=recover only the first
    RETRY_LIMIT executions are hit, and the run recovers after the third
    rollback."""

    RETRY_LIMIT = 3
    ERR_RETRY_LIMIT = 12
    SRC_SEQUENCER = 7

    def arm(self):
        self.recover = os.environ.get("KUN_RETRY", "escalate") == "recover"
        epoch = self.model.epoch_of(len(self.trace.steps) // 2)
        self.fault_step = (epoch.start + epoch.end) // 2
        executions = range(1, self.RETRY_LIMIT + (1 if self.recover else 2))
        self.faults.append(RecordFault(self.trail, self.now, self.fault_step, executions))
        self.plans = [FaultPlan(self.fault_step, INSTRUCTION, execution)
                      for execution in executions][:self.RETRY_LIMIT]
        self.expected_rollbacks = self.RETRY_LIMIT
        return True

    async def rollback_checks(self, finished, stores):
        await super().rollback_checks(finished, stores)
        self.errors += self.rollback_errors(self.plans)

    async def body(self):
        if os.environ.get("KUN_RETRY") == "recover":
            await super().body()
            return
        self.setup()
        self.arm()
        await self.start_lockstep()
        dut = cocotb.top
        for _ in range(PROGRAM_CYCLES // 10):
            await ClockCycles(dut.clk_i, 10)
            if self.monitor.escalation.cycle is not None:
                break
        else:
            self.errors.append("no escalation after the repeated fault")
            return
        await ClockCycles(dut.clk_i, HOLD_CYCLES)
        await self.escalation_checks()

    async def escalation_checks(self):
        errors = self.errors
        rollbacks = [entry["count"] for entry in self.lead.restores if entry["kind"] == "rollback"]
        targets = []
        for _ in range(self.RETRY_LIMIT):
            targets.append(self.model.epoch_of(self.fault_step).start)
            self.model.rollback(targets[-1])
        self.env.logger.info(f"fault at step {self.fault_step} on every execution: restored "
                             f"counts {rollbacks}, model {targets}, fault pair 10 at cycle "
                             f"{self.monitor.escalation.cycle}")
        if rollbacks != targets:
            errors.append(f"restored counts {rollbacks}, the model gives {targets}")
        values = {name: await self.read(name) for name in
                  ("ERR_INFO", "STATUS", "CNT_ROLLBACK", "CNT_ESCALATE", "CNT_MISMATCH")}
        info = values["ERR_INFO"]
        want = ERR_INFO_VALID | self.ERR_RETRY_LIMIT | self.SRC_SEQUENCER << 12
        # The field is the escalating mismatch's own (Rollback)
        if info & ERR_INFO_CHECKED & ~ERR_INFO_FIELD != want:
            errors.append(f"ERR_INFO {info:#010x}, expected {want:#010x} (cause 12 from the "
                          f"rollback sequencer) in the bits other than the epoch")
        for name, least, most in (("CNT_ROLLBACK", self.RETRY_LIMIT, self.RETRY_LIMIT),
                                  ("CNT_ESCALATE", 1, 1),
                                  ("CNT_MISMATCH", self.RETRY_LIMIT + 1, None)):
            if values[name] < least or most is not None and values[name] > most:
                errors.append(f"{name} {values[name]}, expected "
                              f"{least if most == least else f'at least {least}'}")
        if not values["STATUS"] & STATUS_ESCALATED:
            errors.append(f"STATUS {values['STATUS']:#x} without ESCALATED")
        escalation = self.monitor.escalation.cycle
        for core in range(2):
            late = [event[0] for event in self.monitor.restore_events[core]
                    if event[0] > escalation]
            if late:
                errors.append(f"core{core} got restore traffic at cycles {late[:4]} after the "
                              f"escalation at cycle {escalation}")
            restore = kt.RESTORE.unpack(int(getattr(cocotb.top, f"core{core}_restore_o").value))
            if not restore["halt_req"]:
                errors.append(f"core{core} resumed after the escalation")
        errors += self.monitor.escalation.halt_drops
        if self.env.sets[0].image.write_log:
            errors.append("stores written, but the loop's epochs hold none")
        self.errors += self.rollback_monitor.errors[:6]


# -----------------------------------------------------------------------------
# Switch between the lockstep modes
# -----------------------------------------------------------------------------


@policy_test
class ModeChanges(PolicyTest):
    """START in mode 1, a switch to mode 2 a tenth into the register-only
    loop, a record fault once every epoch of mode 1 has verified, which
    rolls back the model's epoch, and a switch back to mode 1 near the
    end. STATUS shows each mode once its change is complete, with
    MODE_BUSY clear, and the program ends with Spike's memory image."""

    policy = {"DIST_MIN": 32, "DIST_MAX": 32}
    mode = 1

    def arm(self):
        steps = len(self.trace.steps)
        self.switch_steps = (steps // 10, steps * 7 // 10)
        epoch = self.model.epoch_of(steps // 2)
        cocotb.start_soon(self.switches())
        return self.arm_plans([FaultPlan((epoch.start + epoch.end) // 2, INSTRUCTION)])

    async def switches(self):
        dut = cocotb.top
        self.switched = []
        for step, mode in zip(self.switch_steps, (2, 1)):
            while self.lead.position < step:
                await RisingEdge(dut.clk_i)
            await self.write("MODE", mode)
            written = self.now()
            for _ in range(MODE_READS):
                status = await self.read("STATUS")
                if status & 3 == mode and not status & STATUS_MODE_BUSY:
                    self.switched.append((mode, written, self.now()))
                    break
            else:
                self.errors.append(f"STATUS {status:#x}: mode {mode} not in force within "
                                   f"{MODE_READS} reads of the MODE write at cycle {written}")
                return

    async def rollback_checks(self, finished, stores):
        await super().rollback_checks(finished, stores)
        self.env.logger.info(f"mode changes (mode, MODE write, STATUS read) {self.switched}")
        if len(self.switched) != 2:
            self.errors.append(f"mode changes {self.switched}, expected to mode 2 and back")
        self.errors += self.rollback_errors(self.plans)


# -----------------------------------------------------------------------------
# Store hold
# -----------------------------------------------------------------------------


@policy_test
class StoreHold(PolicyTest):
    """The store burst of policy_util at STORE_THRESH 1 with B responses
    KUN_B_LATENCY cycles late: one boundary per store, the store hold
    waiting on slots and on the wake of their banks, and a full store
    buffer. A record fault early in the burst rolls back while stores are
    presented. Halfway through the burst the stall counters are read, then
    mode 1 is requested and, once in force, mode 2 again, so that the
    stores held meanwhile stall under a mode change. The program ends with
    Spike's memory image and every store written once, in order. Slots run
    short here, so the rollback's target is held to the checks of every
    rollback and not to the policy model."""

    default_program = "policy_util"
    policy = {"DIST_MIN": 48, "DIST_MAX": 48, "STORE_THRESH": 1, "STORE_AGE": 1500}

    def setup(self):
        super().setup()
        self.env.sets[0].data.write_latency = env_int("KUN_B_LATENCY", 120)

    def arm(self):
        symbols = self.env.cores[0].symbols
        first = next(step.index for step in self.trace.steps if step.pc == symbols["burst_first"])
        self.switches = cocotb.start_soon(self.switch(first + 40))
        return self.arm_plans([FaultPlan(first + 8, None)])

    async def switch(self, position):
        dut = cocotb.top
        while self.lead.position < position:
            await RisingEdge(dut.clk_i)
        await self.counters()
        for mode in (1, 2):
            await self.write("MODE", mode)
            for _ in range(MODE_READS):
                status = await self.read("STATUS")
                if status & 3 == mode and not status & STATUS_MODE_BUSY:
                    break
            else:
                self.errors.append(f"STATUS {status:#x}: mode {mode} not in force within "
                                   f"{MODE_READS} reads")
                return
            self.env.logger.info(f"mode {mode} in force at cycle {self.now()}")

    async def rollback_checks(self, finished, stores):
        await self.switches
        await super().rollback_checks(finished, stores)
        await self.counters()
