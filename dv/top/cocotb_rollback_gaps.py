# =============================================================================
# cocotb_rollback_gaps.py
# Mode switch, atomics and counter writes around rollbacks
# =============================================================================

import os
from collections import Counter

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from cocotb_counterexamples import EVENT_CYCLES, RUN_CYCLES
from cocotb_rollback_corners import TEST_CYCLES, CornerTest, stores_before
from dv.tb import kun_types as kt
from dv.tb.counterexamples import MCYCLE_SLACK, TransientFault
from dv.tb.env import CLOCK_PERIOD_PS
from dv.tb.lockstep import ERR_CRC, ERR_REQ_FETCH, FLD_FETCH_VLD, FLD_SIGNATURE
from dv.tb.ref_model import (ERR_INFO_VALID, RESP_EXOKAY, STATUS_ESCALATED, STATUS_MODE,
                             STATUS_MODE_BUSY, STATUS_RUNNING, instret_mirror)

MODE_DETECT = 1
MODE_ROLLBACK = 2
MODE_READS = 400

# Up to eight epochs are live, so once CNT_EPOCHS has grown by this much
# from a read taken with mode 2 in force, every epoch opened in mode 1 has
# verified
LIVE_EPOCHS = 8

# A record fault needs a step the leading core has retired and the trailing
# core has not, with a step of margin for the models' order within a cycle
LEAD_MARGIN = 3

# Policies of the mode switch. Before verification only the mode change
# may close the last mode 1 epoch, so distance and store triggers are set
# out of reach.
SWITCH_LATE = {"DIST_MIN": 32, "DIST_MAX": 32}
SWITCH_EARLY = {"DIST_MIN": 1024, "DIST_MAX": 1024, "STORE_THRESH": 48, "STORE_AGE": 0xFFFF}

ERR_INFO_FIELD = 0xF0


def gap_test(cls):
    """Registers a test with a simulation-time watchdog of TEST_CYCLES."""
    return pyuvm.test(timeout_time=TEST_CYCLES * CLOCK_PERIOD_PS, timeout_unit="ps")(cls)


def exclusive_counts(trace):
    """Exclusive reads and successful exclusive writes per address that
    Spike's run of the program makes, one per LR or AMO read and one per
    AMO or successful SC write."""
    reads, writes = Counter(), Counter()
    for step in trace.steps:
        access = step.access
        if access is None or step.trap is not None or access.faults:
            continue
        if access.op in (kt.DOP_AMO, kt.DOP_LR):
            reads[access.addr] += 1
        if access.op == kt.DOP_AMO or (access.op == kt.DOP_SC and access.expected == 0):
            writes[access.addr] += 1
    return reads, writes


# -----------------------------------------------------------------------------
# Base test
# -----------------------------------------------------------------------------


class GapTest(CornerTest):
    """Steps found by the program's labels, and the rollbacks that the
    leading core model resumed from."""

    def step_at(self, label):
        pc = self.env.cores[0].symbols[label]
        return next(step.index for step in self.trace.steps if step.pc == pc)

    def restores(self):
        return [entry for entry in self.lead.restores if entry["kind"] == "rollback"]

    def log_mcycle(self):
        """The restored mcycle of each rollback beside the cycles since the
        release at lockstep entry, which the free-running count gives."""
        release = self.watch.entry_resume
        for halt in self.watch.rollbacks:
            if halt.mcycle is None or release is None:
                continue
            self.env.logger.info(f"rollback halted at cycle {halt.halt_cycle}: mcycle restored "
                                 f"{halt.mcycle} at cycle {halt.mcycle_cycle}, "
                                 f"{halt.mcycle_cycle - release} cycles after the release")

    async def err_info_errors(self, cause, field):
        info = await self.read("ERR_INFO")
        self.env.logger.info(f"ERR_INFO {info:#010x}: cause {info & 0xF} field {info >> 4 & 0xF} "
                             f"source {info >> 12 & 0xF}")
        want = ERR_INFO_VALID | cause | field << 4
        if info & (ERR_INFO_VALID | ERR_INFO_FIELD | 0xF) != want:
            return [f"ERR_INFO {info:#010x}, expected cause {cause} with field {field}"]
        return []


# -----------------------------------------------------------------------------
# Switch from mode 1 to mode 2 under traffic
# -----------------------------------------------------------------------------


@gap_test
class SwitchThenFault(GapTest):
    """START in mode 1 and MODE 2 written while the program runs. STATUS
    shows mode 1 with MODE_BUSY set until the change takes effect, then
    mode 2 with MODE_BUSY clear. With KUN_PART=early the trailing core's
    record of a step that the leading core retired before the write is
    corrupted, so the mismatch lies in the last epoch opened in mode 1 and
    escalates with its own cause after the switch. With KUN_PART=late a
    fetch mismatch comes once every epoch opened in mode 1 has verified,
    rolls back to an epoch opened in mode 2, and the program ends with
    Spike's memory image (Switch Between the Lockstep Modes)."""

    program = "muldiv"
    mode = MODE_DETECT

    def make_config(self):
        self.part = os.environ.get("KUN_PART", "late")
        self.policy = SWITCH_EARLY if self.part == "early" else SWITCH_LATE
        return super().make_config()

    async def body(self):
        self.setup()
        await self.start_lockstep()
        start = len(self.trace.steps) // (4 if self.part == "early" else 5)
        if not await self.until(lambda: self.lead.position >= start, RUN_CYCLES,
                                f"core0 at step {start}"):
            return
        if self.part == "early":
            await self.fault_before_verified()
        else:
            await self.fault_after_verified()

    async def switch(self):
        """Writes MODE 2 and reads STATUS until mode 2 is in force or the
        fault pair rises, keeping every read as (cycle, value)."""
        self.switch_step = self.lead.position
        self.switch_cycle = self.now()
        await self.write("MODE", MODE_ROLLBACK)
        reads = []
        for _ in range(MODE_READS):
            cycle = self.now()
            status = await self.read("STATUS")
            reads.append((cycle, status))
            if status & STATUS_ESCALATED or (status & STATUS_MODE == MODE_ROLLBACK
                                              and not status & STATUS_MODE_BUSY):
                break
        self.env.logger.info(f"MODE 2 written at cycle {self.switch_cycle} with core0 at step "
                             f"{self.switch_step}, STATUS reads "
                             f"{[(cycle, hex(value)) for cycle, value in reads]}")
        return reads

    def pending_errors(self, reads):
        """Mode 1 with MODE_BUSY set while the change is pending, then mode
        2 with MODE_BUSY clear, and RUNNING set throughout."""
        errors = []
        pending = 0
        for cycle, status in reads:
            if status & STATUS_ESCALATED:
                break
            mode, busy = status & STATUS_MODE, status & STATUS_MODE_BUSY
            if not status & STATUS_RUNNING:
                errors.append(f"STATUS {status:#x} read at cycle {cycle} with RUNNING clear")
            if busy and mode != MODE_DETECT:
                errors.append(f"STATUS {status:#x} read at cycle {cycle}: mode {mode} with "
                              f"MODE_BUSY set, the old mode 1 is shown until the change")
            elif not busy and mode != MODE_ROLLBACK:
                errors.append(f"STATUS {status:#x} read at cycle {cycle}: MODE_BUSY clear in "
                              f"mode {mode} before the change to mode 2")
            pending += bool(busy)
        if not pending:
            errors.append("no STATUS read saw the change to mode 2 pending")
        return errors

    async def fault_before_verified(self):
        lead, trail = self.lead, self.trail
        if not await self.until(lambda: lead.position - trail.position >= LEAD_MARGIN,
                                EVENT_CYCLES, f"core0 {LEAD_MARGIN} steps ahead of core1"):
            return
        step = trail.position + LEAD_MARGIN - 1
        self.inject(trail).record_flip(step)
        reads = await self.switch()
        self.errors += self.pending_errors(reads)
        if not await self.wait_escalation("the escalation of the mode 1 epoch's mismatch"):
            return
        self.fault_fired()
        status = await self.read("STATUS")
        if status & STATUS_MODE != MODE_ROLLBACK or status & STATUS_MODE_BUSY:
            self.errors.append(f"STATUS {status:#x} after the escalation: mode 2 was not in "
                               f"force, so the mismatch was found before the switch and the "
                               f"mode 1 epoch rule was not reached")
        values = await self.escalation_checks(ERR_CRC, 0, stores_before(self.stores, step),
                                              rollbacks=0)
        if values["ERR_INFO"] >> 4 & 0xF != FLD_SIGNATURE:
            self.errors.append(f"ERR_INFO {values['ERR_INFO']:#010x}, expected field "
                               f"{FLD_SIGNATURE} of the signature mismatch")

    async def fault_after_verified(self):
        reads = await self.switch()
        self.errors += self.pending_errors(reads)
        if not reads or reads[-1][1] & (STATUS_MODE | STATUS_MODE_BUSY) != MODE_ROLLBACK:
            self.errors.append(f"mode 2 not in force within {MODE_READS} STATUS reads")
            return
        base = await self.read("CNT_EPOCHS")
        for _ in range(EVENT_CYCLES // 10):
            verified = await self.read("CNT_EPOCHS")
            if verified >= base + LIVE_EPOCHS:
                break
        else:
            self.errors.append(f"CNT_EPOCHS {verified}, not {base + LIVE_EPOCHS} after the switch")
            return
        fault = self.inject(self.trail)
        fault.spurious_fetch(lambda: True)
        finished = await self.run_to_end()
        await self.recovery_checks(finished, [fault], 1)
        self.log_mcycle()
        self.errors += await self.err_info_errors(ERR_REQ_FETCH, FLD_FETCH_VLD)
        restores = self.restores()
        if restores and restores[0]["position"] < self.switch_step:
            self.errors.append(f"the rollback restored step {restores[0]['position']}, before "
                               f"step {self.switch_step} at which MODE was written, so its "
                               f"target was opened in mode 1")


# -----------------------------------------------------------------------------
# Rollbacks over a FENCE, an LR/SC pair and an AMO
# -----------------------------------------------------------------------------


@gap_test
class AtomicEpochs(GapTest):
    """Three record faults on the trailing core in the rollback_gaps
    program. The first lies just before the FENCE, so its rollback target
    lies before the FENCE, the LR/SC pair and the AMO, none of which has
    reached the bus, and all are executed again. The second and third hit
    the SC and the AMO after their writes completed, so each restores the
    atomic's own epoch and is answered from the replay buffer (Rollback and
    Escalation). CNT_REPLAY reads 0, 0 and 1 at the three halts and 2 at
    the end, each atomic is on the bus exactly as often as in Spike's run,
    and memory ends as Spike's."""

    program = "rollback_gaps"

    async def body(self):
        self.setup()
        steps = {label: self.step_at(label)
                 for label in ("gap_fence_prior", "gap_fence", "gap_lr", "gap_sc", "gap_amo")}
        self.env.logger.info(f"steps {steps}")
        faults = []
        for label in ("gap_fence_prior", "gap_sc", "gap_amo"):
            fault = TransientFault(self.trail, self.now)
            fault.record_flip(steps[label])
            faults.append(fault)
        self.fault = faults[0]
        self.replays = []
        cocotb.start_soon(self.replays_at_halts())
        await self.start_lockstep()
        finished = await self.run_to_end()
        await self.recovery_checks(finished, faults, 3, target_limit=steps["gap_fence_prior"])
        self.log_mcycle()

        # Targets
        restores = self.restores()
        positions = [entry["position"] for entry in restores]
        self.env.logger.info(f"rollbacks resumed at steps {positions} from steps "
                             f"{[entry['halt_position'] for entry in restores]}")
        if len(positions) == 3 and positions[1:] != [steps["gap_sc"], steps["gap_amo"]]:
            self.errors.append(f"the second and third rollbacks resumed at steps {positions[1:]}, "
                               f"expected the SC's step {steps['gap_sc']} and the AMO's step "
                               f"{steps['gap_amo']}, each alone in its epoch")

        # Replays
        replays = await self.read("CNT_REPLAY")
        at_halts = [value for _, value in self.replays]
        self.env.logger.info(f"CNT_REPLAY at the halts {self.replays}, {replays} at the end")
        if at_halts != [0, 0, 1] or replays != 2:
            self.errors.append(f"CNT_REPLAY {at_halts} at the three halts and {replays} at the "
                               f"end, expected [0, 0, 1] and 2: nothing reached the bus before "
                               f"the first rollback, the SC and the AMO are replayed once each")
        self.errors += self.atomic_errors()

    async def replays_at_halts(self):
        dut = cocotb.top
        seen = len(self.watch.halts)
        while len(self.replays) < 3 and self.monitor.escalation.cycle is None:
            await RisingEdge(dut.clk_i)
            if len(self.watch.halts) > seen:
                seen = len(self.watch.halts)
                cycle = self.watch.halts[-1].halt_cycle
                self.replays.append((cycle, await self.read("CNT_REPLAY")))

    def atomic_errors(self):
        """Each LR, SC and AMO on the bus as often as in Spike's run, every
        exclusive write answered EXOKAY."""
        image = self.env.sets[0].image
        reads, writes = exclusive_counts(self.trace)
        seen_reads = Counter(record.addr for record in image.read_log if record.exclusive)
        seen_writes = Counter(record.addr for record in image.write_log if record.exclusive)
        refused = [record.addr for record in image.write_log
                   if record.exclusive and record.resp != RESP_EXOKAY]
        errors = []
        self.env.logger.info(f"exclusive reads {dict(seen_reads)} writes {dict(seen_writes)}, "
                             f"Spike {dict(reads)} {dict(writes)}")
        if seen_reads != reads:
            errors.append(f"exclusive reads per address {dict(seen_reads)}, Spike's run makes "
                          f"{dict(reads)}")
        if seen_writes != writes:
            errors.append(f"exclusive writes per address {dict(seen_writes)}, Spike's run makes "
                          f"{dict(writes)}")
        if refused:
            errors.append(f"exclusive writes not answered EXOKAY at {refused}")
        return errors


# -----------------------------------------------------------------------------
# Rollback over traps and counter writes
# -----------------------------------------------------------------------------


@gap_test
class TrapCounterEpoch(GapTest):
    """A record fault on the trailing core after the ecall, the illegal
    instruction, csrw minstret and csrw mcycle of the rollback_gaps
    program, all in the epoch that the FENCE before them opens. The
    rollback restores that epoch's first step with the handler's CSR
    writes undone, minstret from the instret mirror, which the two traps
    do not advance and the discarded write does not load, and mcycle at
    least the cycles since the lockstep release at the halt and below the
    discarded write. The program's result and memory equal Spike's."""

    program = "rollback_gaps"
    policy = {"STORE_AGE": 1024}

    async def body(self):
        self.setup()
        steps = {label: self.step_at(label)
                 for label in ("gap_trap_fence", "gap_ecall", "gap_illegal", "gap_minstret",
                               "gap_mcycle", "gap_counter_fault")}
        self.env.logger.info(f"steps {steps}")
        self.inject(self.trail).record_flip(steps["gap_counter_fault"])
        self.acks = []
        cocotb.start_soon(self.lead_acks())
        await self.start_lockstep()
        finished = await self.run_to_end()
        await self.recovery_checks(finished, [self.fault], 1, target_limit=steps["gap_ecall"])
        restores = self.restores()
        rollbacks = self.watch.rollbacks
        if not restores or not rollbacks:
            return
        restore, halt = restores[0], rollbacks[0]
        position = restore["position"]

        # Target and discarded steps
        if position != steps["gap_ecall"]:
            self.errors.append(f"the rollback resumed at step {position}, expected step "
                               f"{steps['gap_ecall']}, the first after the FENCE of step "
                               f"{steps['gap_trap_fence']}")
        if restore["halt_position"] <= steps["gap_counter_fault"]:
            self.errors.append(f"core0 halted at step {restore['halt_position']}, before the "
                               f"faulty step {steps['gap_counter_fault']}")

        # minstret from the instret mirror
        mirror = instret_mirror(self.trace)
        self.env.logger.info(f"minstret restored {halt.minstret}, mirror {mirror[position]} at "
                             f"step {position}, {mirror[restore['halt_position']]} at the halt")
        if halt.minstret != mirror[position]:
            self.errors.append(f"minstret restored as {halt.minstret}, the instret mirror holds "
                               f"{mirror[position]} at step {position}")

        # mcycle moves on from the target boundary and the discarded write is undone
        written = next(record.wdata for record in self.trace.steps[steps["gap_mcycle"]].records
                       if record.dest == kt.DEST_CSR and record.dest_idx == kt.CSR_MCYCLE)
        release = self.watch.entry_resume
        self.log_mcycle()
        self.env.logger.info(f"core0 halt_ack_i rose at cycles {self.acks}")
        if halt.mcycle is None or release is None:
            self.errors.append("no mcycle write seen in the restore")
            return
        since = halt.mcycle_cycle - release
        if halt.mcycle < halt.halt_cycle - release:
            self.errors.append(f"mcycle restored as {halt.mcycle}, below the "
                               f"{halt.halt_cycle - release} cycles from the release to the "
                               f"halt, so it moved backwards")
        if halt.mcycle >= written:
            self.errors.append(f"mcycle restored as {halt.mcycle:#x}, not below the value "
                               f"{written:#x} written in the discarded epoch")

        # No mcycle write survives ahead of the target and no halt came
        # between the release and this one, so the target boundary's offset
        # is zero and the restore gives the cycles since the release
        if not abs(halt.mcycle - since) <= MCYCLE_SLACK:
            self.errors.append(f"mcycle restored as {halt.mcycle} at cycle {halt.mcycle_cycle}, "
                               f"expected the {since} cycles since the release at cycle "
                               f"{release} within {MCYCLE_SLACK}, because the free-running "
                               f"count goes on through the halt at cycle {halt.halt_cycle}")

    async def lead_acks(self):
        dut = cocotb.top
        previous = 0
        while True:
            await RisingEdge(dut.clk_i)
            ack = int(dut.core0_halt_ack_i.value)
            if ack and not previous:
                self.acks.append(self.watch.cycle)
            previous = ack
