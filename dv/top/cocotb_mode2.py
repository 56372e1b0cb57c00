# =============================================================================
# cocotb_mode2.py
# Mode 2 corner cases reached at the ports
# =============================================================================

import hashlib
import json
import os
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import pyuvm
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, RisingEdge
from cocotb.utils import get_sim_time

from cocotb_lockstep import IDLE_CYCLES, LockstepExit, env_int
from cocotb_policy import FaultPlan, PolicyTest
from cocotb_programs import ProgramTest
from cocotb_rollback import CASES, TEST_CYCLES, RollbackMismatch
from dv.tb import kun_types as kt
from dv.tb.counterexamples import TransientFault
from dv.tb.cover import RESTORE_LANE_VALID
from dv.tb.env import CLOCK_PERIOD_PS
from dv.tb.lockstep import RESTORE_DRAIN, RESTORE_HALT
from dv.tb.policy_ref import EPOCH_IDS
from dv.tb.ref_model import CTRL_ERR_CLR, FAULT_HEALTHY, STATUS_MODE, STATUS_MODE_BUSY
from dv.tb.rollback import OneShot
from dv.tb.rollback_corners import BANK_ACTIVE, BANK_OFF, UNDO_BANKS, bank_states

ROLLBACK_LOG = 0x118
STALL_CAUSES = 7
COUNTERS = ["CNT_EPOCHS", "CNT_MISMATCH", "CNT_ROLLBACK", "CNT_ESCALATE", "CNT_ECC",
            "CNT_REPLAY", "CNT_CYCLES", "CNT_GATED"] + \
    [f"CNT_STALL{k}" for k in range(STALL_CAUSES)] + [f"CNT_BANK{s}" for s in range(8)]
RESULT_FILE = "results.json"

# Boundaries of the policy model this close to the leading core's halt may
# fall after detection, so the epoch count is not known there
BOUNDARY_DOUBT = 8
# A BANK_STATE read this many cycles or fewer before a rollback's halt
# shows the banks at detection, as in the cover collector
BANK_READ_AGE = 6
MODE_READS = 2_000
# The restore starts at least 12 cycles after detection (Rollback Sequence
# at the Ports), longer than the 8 cycles a bank takes to leave the off state
RESTORE_AFTER_DETECTION = 12


def top_test(cls):
    return pyuvm.test(timeout_time=TEST_CYCLES * CLOCK_PERIOD_PS, timeout_unit="ps")(cls)


def rollback_log_fields(value):
    return {"valid": value >> 31 & 1, "target": value & 0xF, "open": value >> 4 & 0xF,
            "epochs": value >> 8 & 0xF}


async def read_counters(test):
    values = {}
    for name in COUNTERS:
        values[name] = await test.env.apb.read_reg(name)
    return values


def write_results(record):
    folder = os.environ.get("KUN_RUN_DIR")
    if folder:
        Path(folder, RESULT_FILE).write_text(json.dumps(record, indent=1, sort_keys=True))


# -----------------------------------------------------------------------------
# Epochs rolled back
# -----------------------------------------------------------------------------


@top_test
class RollbackEpochs(PolicyTest):
    """Boundaries every KUN_DIST instructions on the register-only loop, so
    that several epochs are still unverified when a record fault on the
    trailing core is found. ROLLBACK_LOG is read in each rollback's halt,
    before ERR_CLR clears it: VALID, EPOCHS from 1 to 8, EPOCHS one more
    than the distance from the target to the open epoch, the failing epoch
    of ERR_INFO among those rolled back and, where the policy model knows
    every boundary up to the halt, EPOCHS equal to the model's count."""

    def __init__(self, name, parent=None):
        super().__init__(name, parent)
        distance = env_int("KUN_DIST", 2)
        self.policy = {"DIST_MIN": distance, "DIST_MAX": distance, "MARK1": 0xFFFF_FFFF,
                       "MARK2": 0xFFFF_FFFF, "STORE_THRESH": 48, "STORE_AGE": 4096}

    def setup(self):
        self.rollback_logs = []
        super().setup()

    def arm(self):
        steps = len(self.trace.steps)
        shares = (0.15, 0.35, 0.55, 0.75)
        return self.arm_plans([FaultPlan(int(steps * share), None) for share in shares])

    async def log_rollbacks(self):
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
            value, slverr = await self.env.apb.read(ROLLBACK_LOG)
            if self.monitor.escalation.cycle is None:
                await self.write("CTRL", CTRL_ERR_CLR)
                self.logged.append(info)
                self.rollback_logs.append((value, slverr))

    async def rollback_checks(self, finished, stores):
        await super().rollback_checks(finished, stores)
        self.errors += self.log_errors()
        await self.counters()

    def log_errors(self):
        errors = []
        lead = [entry for entry in self.lead.restores if entry["kind"] == "rollback"]
        for number, (entry, info, (value, slverr)) in enumerate(zip(lead, self.logged,
                                                                    self.rollback_logs)):
            fields = rollback_log_fields(value)
            label = f"rollback {number}: ROLLBACK_LOG {value:#010x}"
            self.env.logger.info(f"{label} target {fields['target']} open {fields['open']} "
                                 f"epochs {fields['epochs']}, restored count {entry['count']}, "
                                 f"leading core halted at {entry['halt_position']}")
            if slverr:
                errors.append(f"rollback {number}: PSLVERR on the read of ROLLBACK_LOG")
                continue
            if not fields["valid"] or not 1 <= fields["epochs"] <= 8:
                errors.append(f"{label}: VALID {fields['valid']}, EPOCHS {fields['epochs']}, "
                              f"expected VALID and 1 to 8 epochs")
                continue
            span = (fields["open"] - fields["target"]) % EPOCH_IDS + 1
            if span != fields["epochs"]:
                errors.append(f"{label}: EPOCHS {fields['epochs']}, the target {fields['target']} "
                              f"and open epoch {fields['open']} span {span}")
            failing = info >> 8 & 0xF
            if (failing - fields["target"]) % EPOCH_IDS >= fields["epochs"]:
                errors.append(f"{label}: ERR_INFO names epoch {failing}, which is not among the "
                              f"{fields['epochs']} epochs from the target {fields['target']}")
            expected = self.model_epochs(entry["count"], entry["halt_position"])
            if expected is not None and expected != fields["epochs"]:
                errors.append(f"{label}: EPOCHS {fields['epochs']}, the policy model opens "
                              f"{expected} epochs from the restored count {entry['count']} to "
                              f"the halt at {entry['halt_position']}")
            self.model.rollback(entry["count"])
        if len(self.rollback_logs) != len(lead):
            errors.append(f"{len(self.rollback_logs)} ROLLBACK_LOG reads for {len(lead)} rollbacks")
        return errors

    def model_epochs(self, restored, halted):
        """Epochs from the restored count to the leading core's halt in the
        policy model, or None where the model does not know them: a
        restored count that is not a boundary of the model (a slot was not
        ready), a boundary within BOUNDARY_DOUBT of the halt, or more than
        eight epochs, which the slots cannot hold."""
        self.model.advance(halted)
        boundaries = [end for end, _ in self.model.boundaries()]
        if restored not in boundaries and restored != 0:
            return None
        ends = [end for end in boundaries if restored < end <= halted]
        if ends and ends[-1] > halted - BOUNDARY_DOUBT:
            return None
        count = len(ends) + 1
        return count if count <= 8 else None


# -----------------------------------------------------------------------------
# Stall counters of a rollback run
# -----------------------------------------------------------------------------


@top_test
class RollbackStalls(RollbackMismatch):
    """A directed mismatch of RollbackMismatch in mode 2 from START, with
    the core models' settings of KUN_PAST_DRAIN and KUN_HOLD_AT_HALT. Every
    stall counter is read at the end, with only mode 2 in force since
    reset, and the causes listed in KUN_NEED_STALL must have counted. With
    loads behind drain points, some must have been presented so. With a
    request held through the halt, the leading core must have held one at
    some rollback's halt. KUN_B_LATENCY delays the B responses of set 0,
    and KUN_POLICY sets policy registers (NAME=value, comma separated)."""

    def setup(self):
        super().setup()
        for item in os.environ.get("KUN_POLICY", "").split(","):
            if item:
                name, value = item.split("=")
                self.policy = dict(self.policy, **{name: int(value, 0)})
        latency = os.environ.get("KUN_B_LATENCY")
        if latency:
            self.env.sets[0].data.write_latency = int(latency)

    async def rollback_checks(self, finished, stores):
        await super().rollback_checks(finished, stores)
        counters = [await self.read(f"CNT_STALL{k}") for k in range(STALL_CAUSES)]
        self.env.logger.info(f"CNT_STALL0 to 6 {counters}, loads behind drain points "
                             f"{self.lead.loads_passed}, requests held through a halt "
                             f"{self.lead.held_at_halt}")
        needed = [int(cause) for cause in os.environ.get("KUN_NEED_STALL", "").split(",") if cause]
        for cause in needed:
            if not counters[cause]:
                self.errors.append(f"CNT_STALL{cause} is zero")
        if self.lead.loads_past_drain and not self.lead.loads_passed:
            self.errors.append("no load was presented behind a drain point")
        if self.lead.hold_at_halt and not self.lead.held_at_halt:
            self.errors.append("no data request was held through a rollback's halt")


# -----------------------------------------------------------------------------
# Requests kept through a rollback's halt
# -----------------------------------------------------------------------------


@top_test
class HeldThroughHalt(RollbackMismatch):
    """Both core models keep a fetch request (KUN_FETCH_THROUGH_HALT) or a
    data request (KUN_DATA_THROUGH_HALT) that was not taken when the
    rollback's halt rose, from the halt until the resume. The block must
    take each such request from the acknowledge on and discard it, so it is
    never handed over or compared after the resume.

    A trailing-core fetch address fault rolls back. A request is pending
    in the halt's first cycle only when the core presented it just before,
    so while either core has kept none, another such fault is placed on
    the trailing core's next fetch after the resume, up to max_trials
    faults. With fetches kept, both cores are also made to prefetch a line
    in the cycle in which their halt is due, which is the new fault's cycle
    plus the last rollback's delay from its fault to the halt, in the core
    models' cycles. A data request is left to the program's timing.
    RETRY_LIMIT is raised above max_trials, because the faults come
    without progress in between. The run must recover from every fault,
    with one rollback per fault fired and no other, no escalation, every
    kept request taken during its halt, and the program run to its end
    against Spike."""

    case = "fetch_addr"
    max_trials = 6

    def setup(self):
        super().setup()
        self.policy = dict(self.policy, RETRY_LIMIT=self.max_trials + 1)

    def arm(self):
        _, kind, name, change, cause, field, source, share = CASES[self.case]
        self.expected = (cause, field, source)
        self.fetch_fault(self.target(share))
        cocotb.start_soon(self.rearm())
        return True

    def fetch_fault(self, after_step):
        """A fetch address fault on the trailing core, timed in its own
        cycles."""
        fault = OneShot(self.trail, lambda: self.trail.cycles)
        _, _, name, change, _, _, _, _ = CASES[self.case]
        fault.freq_field(after_step, name, change)
        self.faults.append(fault)
        return fault

    def kept(self):
        return [model.fetches_held + model.data_held for model in (self.lead, self.trail)]

    async def rearm(self):
        dut = cocotb.top
        seen = 0
        while True:
            await ClockCycles(dut.clk_i, 1)
            resumed = [entry for entry in self.trail.restores if entry["kind"] == "rollback"]
            if len(resumed) == seen:
                continue
            seen = len(resumed)
            kept = self.kept()
            fired = self.faults[-1].fired_cycle
            delay = None if fired is None else self.lead.halt_cycle - fired
            self.env.logger.info(f"rollback {seen} resumed, halt {delay} cycles after the fault, "
                                 f"requests kept through halts {kept} (core0, core1)")
            if all(kept) or len(self.faults) >= self.max_trials or delay is None:
                return
            fault = self.fetch_fault(0)
            while fault.fired_cycle is None:
                await ClockCycles(dut.clk_i, 1)
            if not self.lead.fetch_through_halt:
                continue
            decide = fault.fired_cycle + delay - 1
            self.lead.prefetch_cycles.add(decide)
            self.trail.prefetch_cycles.add(decide + self.skew)
            self.env.logger.info(f"fault {len(self.faults)} at cycle {fault.fired_cycle}, "
                                 f"prefetch decided at cycle {decide} on core0 and "
                                 f"{decide + self.skew} on core1")

    async def rollback_checks(self, finished, stores):
        self.expected_rollbacks = sum(fault.fired_cycle is not None for fault in self.faults)
        await super().rollback_checks(finished, stores)
        errors = self.errors
        for model in (self.lead, self.trail):
            self.env.logger.info(
                f"{model.name}: fetches kept {model.fetches_held}, taken while halted "
                f"{model.fetches_discarded}, withdrawn at the resume {model.fetches_withdrawn}; "
                f"data requests kept {model.data_held}, taken while halted "
                f"{model.data_discarded}, withdrawn at the resume {model.data_withdrawn}")
        if not any(model.fetch_through_halt or model.data_through_halt
                   for model in (self.lead, self.trail)):
            errors.append("neither KUN_FETCH_THROUGH_HALT nor KUN_DATA_THROUGH_HALT is set")
        for model in (self.lead, self.trail):
            held = model.fetches_held + model.data_held
            if not held:
                errors.append(f"{model.name} kept no request through any of "
                              f"{self.expected_rollbacks} rollback halts, so the case was not "
                              f"reached")
            withdrawn = model.fetches_withdrawn + model.data_withdrawn
            if withdrawn:
                errors.append(f"{model.name}: {withdrawn} requests kept through a halt were "
                              f"never taken before the resume, the block must take and discard "
                              f"them from the acknowledge on")


# -----------------------------------------------------------------------------
# Rollback just after a change from mode 1
# -----------------------------------------------------------------------------


def edge_now():
    """Number of the clock edge just passed, from the simulation time, so
    that every coroutine woken at one edge gives the same number."""
    return int(get_sim_time("ps")) // CLOCK_PERIOD_PS


@dataclass
class SwitchTrial:
    number: int
    mode_seen: int
    bank_read: tuple = None
    fault: object = None
    fired: int = None
    halt: int = None
    log: int = None
    reached: bool = False


class BankTimeline:
    """Reads BANK_STATE back to back and keeps (edge, states) of each read,
    with the edge at which the read data was taken."""

    def __init__(self, apb):
        self.apb = apb
        self.reads = []
        self.running = False
        self.task = None

    async def read_once(self):
        value = await self.apb.read_reg("BANK_STATE")
        self.reads.append((edge_now(), bank_states(value)))
        return self.reads[-1]

    def start(self):
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def stop(self):
        self.running = False
        if self.task is not None:
            await self.task
            self.task = None

    async def _run(self):
        while self.running:
            await self.read_once()

    def between(self, first, last):
        return [(edge, states) for edge, states in self.reads if first <= edge <= last]


@top_test
class SwitchRollback(PolicyTest):
    """Mode 1 from START on muldiv with long epochs. Each trial waits for
    CNT_EPOCHS to rise in mode 1, so that a boundary has just been placed
    and the next one is the change to mode 2, and then sets MODE to 2 and
    reads STATUS until the change is in force. The slot of the epoch that
    the change closed, the last one opened in mode 1, then has its bank
    off for 8 cycles. BANK_STATE is read once, read_after cycles later,
    and the trailing core presents a spurious fetch fire_after cycles
    after the STATUS read, so the detection falls after that epoch has
    verified and while its bank is off or just leaving the off state. A
    mismatch found before that epoch verified would escalate and fail the
    run. The trial reaches bank.at_detection.off@2 when the cover collector
    counts it, with the BANK_STATE read showing a slot off and ending at
    most BANK_READ_AGE cycles before the halt. Otherwise MODE is set back
    to 1 and the next trial starts, and the run fails if no trial reaches
    the point.

    BANK_STATE is read back to back from each rollback's halt to its
    resume. The slots restored (EPOCHS of them from the target slot of
    ROLLBACK_LOG) must not include a slot whose bank was off before the
    halt, because such a slot was opened in mode 1. The last read before
    the first restore write and every read during the writes must show
    the bank of every restored slot active, so the restore has waited for
    the wake. No read during the writes may show a bank off, because a
    bank leaves the off state within 8 cycles. The first write must come
    at least 12 cycles after detection. The restored registers, PC and
    counts are checked against Spike as in every rollback."""

    default_program = "muldiv"
    mode = 1
    policy = {"DIST_MIN": 128, "DIST_MAX": 128, "MARK1": 0xFFFF_FFFF, "MARK2": 0xFFFF_FFFF,
              "STORE_THRESH": 48, "STORE_AGE": 4096}
    trials_most = 6
    # Cycles after the STATUS read that shows mode 2, which ends 1 to 3
    # cycles after the change. The fetch is detected 4 cycles after it is
    # presented, 7 to 9 cycles after the change, as the bank of the last
    # mode 1 slot leaves the off state. The last epoch of mode 1 must have
    # verified by then. With seed 127 it had in every trial for a fetch
    # presented as early as 1 cycle after the read.
    read_after = 1
    fire_after = 2

    def setup(self):
        super().setup()
        cocotb.start_soon(self.banks.stop())
        self.timeline = BankTimeline(self.env.apb)
        self.halts = []
        self.writes = []
        self.trials = []
        cocotb.start_soon(self.watch_restore())

    def arm(self):
        self.expected_rollbacks = 0
        self.trial_task = cocotb.start_soon(self.run_trials())
        return True

    async def log_rollbacks(self):
        return

    async def watch_restore(self):
        """Edges of each halt without drain of the leading core and of each
        cycle with a restore write."""
        dut = cocotb.top
        restore = dut.core0_restore_o
        previous = 1
        while True:
            await RisingEdge(dut.clk_i)
            word = int(restore.value)
            halt = word >> RESTORE_HALT & 1
            edge = edge_now()
            if halt and not previous and not word >> RESTORE_DRAIN & 1:
                self.halts.append(edge)
            if halt and any(word >> bit & 1 for bit in RESTORE_LANE_VALID):
                self.writes.append(edge)
            previous = halt

    async def switch(self, mode):
        await self.write("MODE", mode)
        for _ in range(MODE_READS):
            status = await self.read("STATUS")
            if status & STATUS_MODE == mode and not status & STATUS_MODE_BUSY:
                return True
        self.errors.append(f"STATUS {status:#x}: mode {mode} not in force within {MODE_READS} "
                           f"reads")
        return False

    async def epoch_verified(self):
        """Reads CNT_EPOCHS until it rises. False after MODE_READS reads."""
        baseline = await self.read("CNT_EPOCHS")
        for _ in range(MODE_READS):
            if await self.read("CNT_EPOCHS") > baseline:
                return True
        self.errors.append(f"CNT_EPOCHS stayed at {baseline} for {MODE_READS} reads")
        return False

    def spurious_fetch(self, trial):
        fire = trial.mode_seen + self.fire_after

        def when():
            if edge_now() < fire:
                return False
            trial.fired = edge_now()
            return True
        trial.fault = TransientFault(self.trail, self.now)
        trial.fault.spurious_fetch(when)
        self.faults.append(trial.fault)

    async def run_trials(self):
        dut = cocotb.top
        steps = len(self.trace.steps)
        while self.lead.position < steps // 10:
            await RisingEdge(dut.clk_i)
        for number in range(self.trials_most):
            if self.lead.position > steps * 8 // 10:
                break
            if not await self.epoch_verified() or not await self.switch(2):
                return
            trial = SwitchTrial(number, edge_now())
            self.trials.append(trial)
            hits = self.env.cover.hits["bank.at_detection.off@2"]
            self.spurious_fetch(trial)
            self.expected_rollbacks += 1
            halts = len(self.halts)
            await ClockCycles(dut.clk_i, self.read_after)
            trial.bank_read = await self.timeline.read_once()

            # Halt, then the bank reads through the rollback
            for _ in range(IDLE_CYCLES):
                if len(self.halts) > halts or self.monitor.escalation.cycle is not None:
                    break
                await RisingEdge(dut.clk_i)
            if len(self.halts) == halts:
                self.errors.append(f"trial {number}: no rollback halt after the spurious fetch")
                return
            trial.halt = self.halts[halts]
            self.timeline.start()
            while len(self.lead.restores) < self.expected_rollbacks + 1:
                await RisingEdge(dut.clk_i)
                if self.monitor.escalation.cycle is not None:
                    await self.timeline.stop()
                    return
            await self.timeline.stop()
            trial.log = await self.read("ROLLBACK_LOG")

            edge, states = trial.bank_read
            trial.reached = self.env.cover.hits["bank.at_detection.off@2"] > hits
            after = self.timeline.between(trial.halt, trial.halt + BANK_READ_AGE)
            self.env.logger.info(
                f"trial {number}: mode 2 seen at edge {trial.mode_seen}, BANK_STATE {states} at "
                f"{edge}, spurious fetch at edge {trial.fired}, halt at edge {trial.halt}, first "
                f"BANK_STATE reads after it {after}, ROLLBACK_LOG {trial.log:#010x}, "
                f"bank.at_detection.off@2 counted {trial.reached}")
            if trial.reached:
                break
            if not await self.switch(1):
                return
            await ClockCycles(dut.clk_i, 200)

    def wake_errors(self, trial, end):
        """Bank states around the restore writes of one trial's rollback."""
        label = f"trial {trial.number}"
        writes = [edge for edge in self.writes if trial.halt < edge < end]
        if not writes:
            return [f"{label}: no restore write after the halt at edge {trial.halt}"]
        first, last = writes[0], writes[-1]
        errors = []
        detection = trial.halt - 1
        if first - detection < RESTORE_AFTER_DETECTION:
            errors.append(f"{label}: first restore write at edge {first}, "
                          f"{first - detection} cycles after detection")
        fields = rollback_log_fields(trial.log)
        if not fields["valid"] or not 1 <= fields["epochs"] <= 8:
            return errors + [f"{label}: ROLLBACK_LOG {trial.log:#010x} names no rollback"]
        restored = [(fields["target"] + offset) % UNDO_BANKS for offset in range(fields["epochs"])]
        before = self.timeline.between(trial.halt, first - 1)
        during = self.timeline.between(first, last)
        self.env.logger.info(f"{label}: restored slots {restored}, restore writes from edge "
                             f"{first} to {last}, BANK_STATE reads {before + during}")

        edge, states = trial.bank_read
        if any(states[slot] == BANK_OFF for slot in restored):
            errors.append(f"{label}: slots {restored} restored, BANK_STATE {states} at edge "
                          f"{edge} before the halt shows one of them off, so opened in mode 1")
        if not before:
            errors.append(f"{label}: no BANK_STATE read between the halt at edge {trial.halt} "
                          f"and the first restore write at {first}")
        elif any(before[-1][1][slot] != BANK_ACTIVE for slot in restored):
            errors.append(f"{label}: BANK_STATE {before[-1][1]} at edge {before[-1][0]}, the last "
                          f"read before the first restore write at {first}, shows a restored "
                          f"slot of {restored} not active")
        if not during:
            errors.append(f"{label}: no BANK_STATE read ended during the restore writes, edges "
                          f"{first} to {last}")
        for edge, states in during:
            if any(states[slot] != BANK_ACTIVE for slot in restored) or BANK_OFF in states:
                errors.append(f"{label}: BANK_STATE {states} at edge {edge}, during the restore "
                              f"writes ({first} to {last}), shows a restored slot of {restored} "
                              f"not active or a bank off")
                break
        return errors

    async def rollback_checks(self, finished, stores):
        await self.trial_task
        await super().rollback_checks(finished, stores)
        for number, trial in enumerate(self.trials):
            if trial.halt is None or trial.log is None:
                continue
            later = [other.halt for other in self.trials[number + 1:] if other.halt is not None]
            self.errors += self.wake_errors(trial, later[0] if later else edge_now())
        self.env.logger.info("trials (trial, mode 2 seen, halt, point counted) "
                             + str([(trial.number, trial.mode_seen, trial.halt, trial.reached)
                                    for trial in self.trials]))
        if not any(trial.reached for trial in self.trials):
            self.errors.append(f"no trial reached bank.at_detection.off@2: no rollback's halt "
                               f"followed a BANK_STATE read with a slot off by at most "
                               f"{BANK_READ_AGE} cycles")
        await self.counters()


# -----------------------------------------------------------------------------
# Drain point compared while a store waits ahead of it
# -----------------------------------------------------------------------------


class StoreCount:
    """Stores the leading core's port has taken that have no B response,
    and each drain point taken on either core, per cycle. More than 64 such
    stores means that one still waits in the request queue, ahead of any
    request taken after it. When the leading core's drain point is taken
    so, the slave holds its B responses for hold_cycles."""

    def __init__(self, dut, axi_set, hold_cycles):
        self.dut = dut
        self.port = axi_set.data
        self.hold_cycles = hold_cycles
        self.held = 0
        self.cycle = 0
        self.taken = 0
        self.freed = 0
        self.counts = []
        self.drains = ([], [])
        self.rollback_cycle = None
        axi_set.data.on_write.append(self.write_done)

    def write_done(self, write):
        if write.awid == 0:
            self.freed += write.beats

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        ports = [(getattr(dut, f"core{core}_dreq_valid_i"), getattr(dut, f"core{core}_dreq_ready_o"),
                  getattr(dut, f"core{core}_dreq_i")) for core in range(2)]
        previous = 1
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            word = int(dut.core0_restore_o.value)
            halt = word >> RESTORE_HALT & 1
            if halt and not previous and not word >> RESTORE_DRAIN & 1 \
                    and self.rollback_cycle is None:
                self.rollback_cycle = self.cycle
            previous = halt
            for core, (valid, ready, request) in enumerate(ports):
                if not (int(valid.value) and int(ready.value)):
                    continue
                fields = kt.DREQ.unpack(int(request.value))
                if fields["op"] == kt.DOP_STORE:
                    if core == 0:
                        self.taken += 1
                elif fields["op"] != kt.DOP_LOAD:
                    self.drains[core].append((self.cycle, fields["op"], fields["pc"]))
                    if core == 0 and self.taken - self.freed > 64:
                        self.held = self.hold_cycles
            self.port.b_hold = self.held > 0
            self.held = max(0, self.held - 1)
            self.counts.append(self.taken - self.freed)

    def early(self, margin):
        """Drain points whose trailing copy was taken while a store still
        waited in the queue ahead of the leading copy, and stayed there for
        margin more cycles. A rollback drops stores with no B response, so
        only drain points before the first one count."""
        found = []
        end = self.rollback_cycle or self.cycle
        for (lead_cycle, op, pc), (trail_cycle, _, _) in zip(*self.drains):
            if trail_cycle + margin >= end:
                break
            window = self.counts[trail_cycle - 1:trail_cycle - 1 + margin + 1]
            if window and min(window) > 64:
                found.append((op, pc, lead_cycle, trail_cycle, min(window)))
        return found


@top_test
class DrainBehindStores(RollbackStalls):
    """The drain_behind program in mode 2 with B responses KUN_B_LATENCY
    cycles late: bursts of 72 stores, each followed by AMOs or a fence.
    When the leading core's port takes a drain point while more than 64
    stores have no B response, so that a store still waits in the request
    queue ahead of it, the slave starts no B response for b_hold_cycles.
    The trailing core's copy of some drain point must then be taken, and
    the store stay queued for early_margin more cycles, so the compare
    verdict is in before io can take the drain point. A store-data fault in
    a later round then rolls back, with the stall checks of
    RollbackStalls."""

    case = "store_data"
    early_margin = 3
    b_hold_cycles = 8

    def make_config(self):
        os.environ.setdefault("KUN_PROG", "drain_behind")
        os.environ.setdefault("KUN_B_LATENCY", "150")
        return super().make_config()

    def setup(self):
        super().setup()
        self.store_count = StoreCount(cocotb.top, self.env.sets[0], self.b_hold_cycles)
        self.store_count.start()

    async def rollback_checks(self, finished, stores):
        await super().rollback_checks(finished, stores)
        found = self.store_count.early(self.early_margin)
        peak = max(self.store_count.counts, default=0)
        counts = self.store_count.counts
        self.env.logger.info(f"first rollback halt at cycle {self.store_count.rollback_cycle}")
        for (lead_cycle, op, pc), (trail_cycle, _, _) in list(zip(*self.store_count.drains))[:40]:
            self.env.logger.info(f"drain point op {op} pc {pc:#x} taken at {lead_cycle} and "
                                 f"{trail_cycle}, stores without B "
                                 f"{counts[lead_cycle - 3:trail_cycle + 6]}")
        self.env.logger.info(f"drain points compared behind a queued store (op, pc, lead, trail, "
                             f"stores without B) {found[:8]}, {len(found)} in all, peak {peak}")
        if not found:
            self.errors.append(f"no drain point's trailing copy was taken while a store waited "
                               f"ahead of it (peak of {peak} stores without a B response)")


# -----------------------------------------------------------------------------
# Acknowledge limit with a held request
# -----------------------------------------------------------------------------


@top_test
class AckTimeoutHeld(LockstepExit):
    """Mode 1 on policy_util with ACK_TIMEOUT at KUN_ACK_TIMEOUT. From
    hold_stores stores ahead of the exit point on, counting those taken and
    not yet sent, the slave of set 0 takes no write address, so the store
    buffer fills with stores that cannot be written and, once the writes
    already sent have their B responses, no write of the block is
    outstanding. MODE 0 is written at the exit point, and the draining halt waits on the leading
    core's held store for hold_cycles, far past ACK_TIMEOUT, before the
    slave takes writes again. Held cycles do not count toward the limit,
    so the fault pair must stay 01 and the exit must complete, with both
    programs ending as Spike's."""

    hold_cycles = 400
    hold_stores = 74

    def make_config(self):
        os.environ.setdefault("KUN_PROGL", "policy_util")
        return super().make_config()

    def setup(self):
        super().setup()
        self.policy = {"ACK_TIMEOUT": env_int("KUN_ACK_TIMEOUT", 48)}
        self.held_cycles = (0, 0)
        cocotb.start_soon(self.arm_hold())

    async def arm_hold(self):
        """Waits for the lockstep program, then holds writes from the first
        cycle at which the stores up to the exit point, with those the port
        has taken and not yet sent on AW, number at most hold_stores. Those
        fill the buffer and the request queue (66) and leave the core short
        of its limit of 14 retired stores, so it reaches the exit point."""
        dut = cocotb.top
        while self.lead.trace is self.env.cores[0].trace or not self.monitor.armed:
            await RisingEdge(dut.clk_i)
        steps = self.lead.trace.steps
        exit_step = len(steps) // 3
        stores = [step.index for step in steps[:exit_step]
                  if step.access is not None and step.access.op == kt.DOP_STORE]
        port = self.env.sets[0].data
        sent = [0]
        port.on_write_address.append(
            lambda write: sent.__setitem__(0, sent[0] + (write.beats if write.awid == 0 else 0)))
        taken = len(self.lead.store_log)
        while True:
            await RisingEdge(dut.clk_i)
            position = self.lead.base + self.lead.issue_ptr
            ahead = sum(1 for index in stores if index >= position)
            waiting = len(self.lead.store_log) - taken - sent[0]
            if ahead + waiting <= self.hold_stores:
                break
        self.env.logger.info(f"writes held from step {position}, {ahead} stores to the exit point "
                             f"and {waiting} taken and not sent")
        await self.hold_writes()

    async def hold_writes(self):
        """Holds AWREADY low until the leading core's store has
        been held for hold_cycles in the exit's draining halt, or for
        IDLE_CYCLES in all."""
        dut = cocotb.top
        port = self.env.sets[0].data
        port.write_hold = True
        held, quiet = 0, 0
        valid, ready = dut.core0_dreq_valid_i, dut.core0_dreq_ready_o
        for _ in range(IDLE_CYCLES):
            await RisingEdge(dut.clk_i)
            draining = self.lead.state == 1 and self.lead.halt_drain
            if draining and int(valid.value) and not int(ready.value):
                held += 1
                sets = self.env.sets[0]
                if not (sets.data.outstanding_writes or sets.data.outstanding_reads
                        or sets.fetch.outstanding_reads):
                    quiet += 1
            if held >= self.hold_cycles:
                break
        port.write_hold = False
        self.held_cycles = (held, quiet)
        self.env.logger.info(f"leading core's store held for {held} cycles of the draining halt, "
                             f"{quiet} of them with no transaction outstanding on set 0")

    async def lockstep_to_split(self, lock_trace, lock_segments, marks):
        await super().lockstep_to_split(lock_trace, lock_segments, marks)
        held, quiet = self.held_cycles
        timeout = self.policy["ACK_TIMEOUT"]
        if quiet <= timeout:
            self.errors.append(f"the held store waited {quiet} cycles of the draining halt with "
                               f"no transaction outstanding, not past ACK_TIMEOUT {timeout}")


# -----------------------------------------------------------------------------
# Scan test mode held high
# -----------------------------------------------------------------------------


def drive_test_mode(dut):
    dut.test_mode_i.value = Immediate(env_int("KUN_TEST_MODE", 0))


def image_digest(image):
    return hashlib.sha256(bytes(image.ram)).hexdigest()


@top_test
class SplitTestMode(ProgramTest):
    """SplitPrograms with test_mode_i at KUN_TEST_MODE from before reset.
    The counters, STATUS and a digest of each set's memory are written to
    the run folder, where the test file compares the runs with the input
    low and high."""

    def build_phase(self):
        super().build_phase()
        drive_test_mode(cocotb.top)

    async def body(self):
        cocotb.start_soon(self.watch_fault_pair(FAULT_HEALTHY))
        finished = await self.run_programs()
        record = {"finished": finished, "counters": await read_counters(self),
                  "status": await self.env.apb.read_reg("STATUS"),
                  "memory": [image_digest(axi_set.image) for axi_set in self.env.sets],
                  "writes": [len(axi_set.image.write_log) for axi_set in self.env.sets]}
        write_results(record)


@top_test
class RollbackTestMode(RollbackMismatch):
    """RollbackMismatch with test_mode_i at KUN_TEST_MODE from before
    reset, writing the same record as SplitTestMode and each resume's
    restored step."""

    def build_phase(self):
        super().build_phase()
        drive_test_mode(cocotb.top)

    async def rollback_checks(self, finished, stores):
        await super().rollback_checks(finished, stores)
        record = {"finished": finished, "counters": await read_counters(self),
                  "status": await self.read("STATUS"), "err_info": await self.read("ERR_INFO"),
                  "memory": [image_digest(axi_set.image) for axi_set in self.env.sets],
                  "writes": [len(axi_set.image.write_log) for axi_set in self.env.sets],
                  "restores": [(entry["kind"], entry["position"], entry["count"], entry["cycle"])
                               for entry in self.lead.restores]}
        write_results(record)
