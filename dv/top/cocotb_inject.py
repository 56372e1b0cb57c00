# =============================================================================
# cocotb_inject.py
# Single transient injections in lockstep with rollback
# =============================================================================

import json
import os
import random
import re
from collections import deque
from pathlib import Path
from types import SimpleNamespace

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge

from cocotb_lockstep import (DEVICE_RANGES, ERR_INFO_CHECKED, PROGRESS_CYCLES,
                             allow_device_loads, env_int)
from cocotb_targets import ModeProgram
from dv.tb import kun_types as kt
from dv.tb.axi_mem import DEVICE_BASE, DEVICE_SIZE, RAM_BASE, RAM_SIZE
from dv.tb.env import CLOCK_PERIOD_PS, RESET_CYCLES, assert_reset, release_reset
from dv.tb.inject import (DATA_REQUEST, ESCALATED, FETCH_REQUEST, MASKED, NOT_FIRED,
                          PORT_FIELDS, RECORD, RECOVERED, SB_ADDRESS, SB_ADDRESS_BITS, SB_ENTRIES, SB_LANE,
                          SB_LANE_BITS, SB_LANES, SHADOW, STATE, UNDO, UNDO_BANKS,
                          UNDO_CODE_BITS, UNDO_LANES, UNDO_WORDS, PortFaults, classify,
                          now_cycle, record_errors, schedule, summary_line)
from dv.tb.lockstep import (ERR_CRC, FLD_NONE, FLD_SIGNATURE, SRC_SIGNATURE, LockstepMonitor,
                            axi_store_beats, compare_stream, drain_steps, in_ranges, plain_stores)
from dv.tb.ref_model import CTRL_ERR_CLR, ERR_INFO_VALID, RESP_DECERR, RESP_SLVERR, SetModel
from dv.tb.rollback import (RECOVERY_LIMIT, RollbackMonitor, store_errors, summary,
                            target_errors)
from dv.tb.rollback_corners import resolve
from dv.tb.shadow_words import SHADOW_CODE_BITS, SHADOW_ENTRIES, ShadowWords

INJECT_FILE = "inject.json"

# A core model's report of an SC that failed where Spike's succeeded
FAILED_SC = re.compile(r"SC at 0x[0-9a-f]+ returned 0x1, Spike has 0x0")
EVIDENCE_CYCLE = re.compile(r"cycle (\d+): ")

# Cycle limits and settings of the windows
POLL_CYCLES = 16
FIRE_DELAY = 64
FIRE_CYCLES = 60_000
WINDOW_CYCLES = 60_000
STORE_PROMPT_CYCLES = 32
DRAIN_LIMIT = 5_000
END_GRACE = 4
SHADOW_SETTLE = 2_000
END_SETTLE = 1_000
ESCALATION_HOLD = 64
MAX_TRIES = 2
MAX_SEGMENTS = 200
TEST_CYCLES = 3_000_000

# Epochs that verify after a resume before the next injection: the forced
# epoch after the resume and one opened after it, which clears the retry
# counter. With no rollback, eight more verified epochs prove that the
# epoch open at the fault has verified, because at most eight are live.
RESUME_EPOCHS = 2
LIVE_EPOCHS = 8

STORE_NUMBER = re.compile(r"store (\d+) \(step")

DRAIN_OPS = (kt.DOP_AMO, kt.DOP_LR, kt.DOP_SC, kt.DOP_FENCE, kt.DOP_FENCE_I)


def inject_test(cls):
    """Registers a test with a simulation-time watchdog of TEST_CYCLES."""
    return pyuvm.test(timeout_time=TEST_CYCLES * CLOCK_PERIOD_PS, timeout_unit="ps")(cls)


def internal(name, **where):
    return resolve(cocotb.top, STATE[name].format(**where))


def word_of(handle, index, width):
    return int(handle.value) >> (index * width) & ((1 << width) - 1)


def shadow_words():
    return ShadowWords(internal(SHADOW), STATE[SHADOW])


def beats_with_cycles(write_log):
    """Performed AWID 0 beats as (cycle, addr, bytes, value)."""
    beats = []
    for record in write_log:
        if record.awid != 0 or record.resp in (RESP_SLVERR, RESP_DECERR) or record.strb == 0:
            continue
        low = (record.strb & -record.strb).bit_length() - 1
        count = bin(record.strb).count("1")
        value = int.from_bytes(record.data, "little") >> (8 * low)
        beats.append((int(record.time * 1000) // CLOCK_PERIOD_PS, (record.addr & ~7) + low,
                      count, value & ((1 << (8 * count)) - 1)))
    return beats


# -----------------------------------------------------------------------------
# Drain points of the leading core
# -----------------------------------------------------------------------------


class DrainWatch:
    """Cycles of each drain-point request of the leading core and of its
    response. A response proves that every epoch older than the drain
    point has verified."""

    def __init__(self, dut, now):
        self.dut = dut
        self.now = now
        self.open = {}
        self.answered = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()

    def answered_after(self, cycle):
        return any(request > cycle for request, _ in self.answered)

    async def _run(self):
        dut = self.dut
        valid = dut.core0_dreq_valid_i
        ready = dut.core0_dreq_ready_o
        request = dut.core0_dreq_i
        response = dut.core0_drsp_o
        while True:
            await RisingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                self.open.clear()
                continue
            answer = kt.DRSP.unpack(int(response.value))
            if answer["valid"] and answer["id"] in self.open:
                self.answered.append((self.open.pop(answer["id"]), self.now()))
            if int(valid.value) and int(ready.value):
                fields = kt.DREQ.unpack(int(request.value))
                if fields["op"] in DRAIN_OPS or fields["op"] == kt.DOP_LOAD \
                        and in_ranges(fields["addr"], DEVICE_RANGES):
                    self.open[fields["id"]] = self.now()


class SkewMonitor(LockstepMonitor):
    """The lockstep monitor with every break of the skew rule kept by
    cycle. At a rollback the responses still in the delay line toward the
    trailing core are dropped (Ordering and Conflicts, Rollback and
    Escalation), so the trailing core misses what the leading core got in
    the SKEW cycles before detection. Breaks next to a halt are set apart
    after the run."""

    def __init__(self, dut, skew):
        super().__init__(dut, skew)
        self.breaks = []

    def _skew_rule(self, now):
        count, messages = self.skew_errors, len(self.errors)
        super()._skew_rule(now)
        if self.skew_errors > count:
            self.breaks.append((self.cycle, self.errors[messages:]))
            del self.errors[messages:]

    def break_errors(self, halts):
        """Breaks that no halt of a rollback or escalation explains."""
        errors = []
        for cycle, messages in self.breaks:
            if any(halt - 2 <= cycle <= halt + self.skew + 1 for halt in halts):
                continue
            errors += messages or [f"cycle {cycle}: core1 inputs differ from core0's {self.skew} "
                                   f"cycles earlier"]
        return errors[:12]


class ProtocolWatch:
    """Moves each message of the AXI slave models' checks into a list, with
    the cycle in which it was raised, so that one caused by a fault can be
    told from one that is not."""

    def __init__(self, dut, ports, now):
        self.dut = dut
        self.ports = ports
        self.now = now
        self.found = []

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            for port in self.ports:
                while port.protocol_errors:
                    self.found.append((self.now(), port.protocol_errors.pop(0)))


# -----------------------------------------------------------------------------
# Campaign run
# -----------------------------------------------------------------------------


@inject_test
class InjectCampaign(ModeProgram):
    """One program in mode 2 with KUN_INJECTIONS single transient faults
    drawn from the seed. Each fault fires at its share of the program and
    its window closes only when its outcome is settled: after an
    escalation, after a rollback whose resume is followed by two verified
    epochs, or, with no rollback, once the epoch open at the fault has
    verified. The next fault is armed only after that, so each outcome is
    classified alone. An escalation ends the segment, and the block is
    reset and the program started again for the faults left. Expected
    values are Spike's: load values and restored state in the core models,
    the store stream, memory and device reads on AXI set 0."""

    def make_config(self):
        cfg = super().make_config()
        self.count = env_int("KUN_INJECTIONS", 12)

        # KUN_INJECT_ONLY=n,m runs only those faults of the plan, to repeat a case
        only = os.environ.get("KUN_INJECT_ONLY")
        self.only = None if not only else {int(number) for number in only.split(",")}

        # With KUN_INJECT_STRICT=1 every fault neither recovered nor masked
        # fails the run, for a case kept as a regression test
        self.strict = os.environ.get("KUN_INJECT_STRICT") == "1"

        # KUN_INJECT_DETECT=n with KUN_INJECT_CAUSE=c also needs fault n to be
        # detected by the signature unit with cause c and rolled back. The
        # error log is cleared once the fault has fired, not before, because
        # a register access before it would move the fault to another
        # instruction than the campaign's. A cause that is logged within the
        # few cycles of that write is therefore missed.
        detect = os.environ.get("KUN_INJECT_DETECT")
        self.detect = None if not detect else int(detect)
        self.cause = env_int("KUN_INJECT_CAUSE", 0)
        return cfg

    def now(self):
        return now_cycle(CLOCK_PERIOD_PS)

    async def body(self):
        dut = cocotb.top
        self.plan = schedule(self.cfg.seed, self.count, self.cfg.programs[0], self.skew)
        self.stores = plain_stores(self.trace)
        self.model_log = []
        self.run_errors = []
        self.segments = []
        models = (self.lead, self.trail)
        self.drain_points = drain_steps(self.trace, DEVICE_RANGES)
        for model in models:
            record_errors(model, self.model_log, self.now)
        self.faults = [PortFaults(model, self.now) for model in models]
        for axi_set in self.env.sets:
            axi_set.fetch.split = False
            axi_set.data.split = False
        allow_device_loads(self.env.sets[0].data)
        self.protocol = ProtocolWatch(dut, [port for axi_set in self.env.sets
                                            for port in (axi_set.fetch, axi_set.data)], self.now)
        self.protocol.start()

        if self.only is not None:
            self.plan = [injection for injection in self.plan if injection.number in self.only]
        pending = deque(self.plan)
        while pending and len(self.segments) < MAX_SEGMENTS:
            if self.segments:
                await self.restart()
            self.new_watchers()
            segment = {"start": self.now(), "injections": []}
            self.segments.append(segment)
            await self.start_lockstep()
            await self.run_segment(pending, segment)
            await self.finish_segment(segment)
        for injection in pending:
            injection.outcome = NOT_FIRED
        self.run_errors += [f"cycle {cycle}: {text}" for cycle, text in self.protocol.found]
        self.retire_watchers()
        self.report()

    # Watchers of one segment

    def new_watchers(self):
        dut = cocotb.top
        self.hung = None
        self.monitor_base = self.now()
        self.monitor = SkewMonitor(dut, self.skew)
        self.monitor.start()
        self.watch = RollbackMonitor(dut, self.skew)
        self.watch.start()
        self.drains = DrainWatch(dut, self.now)
        self.drains.start()

    def retire_watchers(self):
        monitor = self.monitor
        watch = self.watch
        halts = [rollback.halt_cycle for rollback in watch.rollbacks]
        self.run_errors += monitor.errors[:12] + monitor.break_errors(halts) + monitor.set1_errors()
        self.run_errors += watch.errors + watch.halt_errors() + watch.traffic_errors()
        self.run_errors += self.recovery_errors()
        monitor._task.cancel()
        watch._task.cancel()
        self.drains.stop()

    def recovery_errors(self):
        """The recovery time of every rollback that resumed. A core model
        resumed at the end of its trace has nothing left to fetch, so such a
        rollback has no recovery time."""
        errors = []
        for number, rollback in enumerate(self.watch.rollbacks):
            if rollback.resume_cycles[0] is None:
                continue
            if rollback.latency is None:
                ends = [entry for entry in self.lead.restores if entry["kind"] == "rollback"
                        and abs(entry["time"] - rollback.resume_time) <= END_GRACE * CLOCK_PERIOD_PS
                        and entry["position"] >= len(self.trace.steps)]
                if not ends:
                    errors.append(f"rollback {number}: no fetch request after the resume "
                                  f"({summary(rollback)})")
            elif rollback.latency > RECOVERY_LIMIT:
                errors.append(f"rollback {number}: recovery took {rollback.latency} cycles, more "
                              f"than {RECOVERY_LIMIT} ({summary(rollback)})")
        return errors

    async def restart(self):
        """Reset with the memories loaded again, as after a system reset."""
        dut = cocotb.top
        self.retire_watchers()
        for faults in self.faults:
            faults.disarm()
        await assert_reset(dut)
        await ClockCycles(dut.clk_i, RESET_CYCLES)

        # The store buffer's code words are not reset. They are given new
        # random contents, as at power-up, so that a store replayed into the
        # same entry still changes it and the entry can be found.
        internal(SB_LANE).value = self.random.getrandbits(SB_ENTRIES * SB_LANES * SB_LANE_BITS)
        internal(SB_ADDRESS).value = self.random.getrandbits(SB_ENTRIES * SB_ADDRESS_BITS)
        for index, axi_set in enumerate(self.env.sets):
            axi_set.reset()
            image = axi_set.image
            image.ram[:] = bytes(len(image.ram))
            image.device.store[:] = bytes(len(image.device.store))
            image.device.read_counts.clear()
            image.device.read_log.clear()
            image.write_log.clear()
            image.read_log.clear()
            image.reservations.clear()
            self.env.cores[index].load(image)
        self.env.regs.reset()
        await release_reset(dut)

    # Firing

    async def run_segment(self, pending, segment):
        while pending:
            injection = pending[0]
            if not await self.fire(injection):
                if injection.cycle is not None:
                    # Fired as the program stopped retiring
                    pending.popleft()
                    segment["injections"].append(injection)
                    return
                if self.hung is not None:
                    return
                injection.tries += 1
                if injection.tries >= MAX_TRIES:
                    pending.popleft()
                    injection.outcome = NOT_FIRED
                    self.env.logger.info(f"not fired: {injection.where()}")
                    if not self.lead.done and self.monitor.escalation.cycle is None:
                        continue
                return
            pending.popleft()
            segment["injections"].append(injection)
            if injection.number == self.detect:
                await self.write("CTRL", CTRL_ERR_CLR)
            await self.observe(injection)
            if injection.number == self.detect:
                self.run_errors += await self.detection_errors(injection)
            if injection.outcome == ESCALATED:
                return

    async def fire(self, injection):
        """Waits for the core of the fault (the leading core for internal
        state) to reach the injection's share of the program, then arms the
        fault and waits for it to fire."""
        dut = cocotb.top
        target = int(injection.fraction * self.last_step(injection))
        model = self.trail if injection.core == 1 else self.lead
        if not await self.reach(lambda: model.position >= target, ended=self.both_done):
            return False
        if not injection.tries:
            await ClockCycles(dut.clk_i, random.Random(injection.seed).randrange(1, FIRE_DELAY))
        injection.mismatch_before = await self.read("CNT_MISMATCH")
        injection.halts_before = len(self.watch.rollbacks)
        fired = Event()

        def on_fire(text, step):
            injection.cycle = self.now()
            injection.position = step
            injection.detail = text
            fired.set()

        task = None
        if injection.group in PORT_FIELDS:
            self.faults[injection.core].arm(injection, on_fire)
        else:
            task = cocotb.start_soon(self.upset(injection, on_fire))
        ok = await self.reach(lambda: fired.is_set(), FIRE_CYCLES, self.both_done)
        if not fired.is_set():
            ok = False
            for faults in self.faults:
                faults.disarm()
            if task is not None:
                task.cancel()
        return ok

    def last_step(self, injection):
        """The program's length, or on a second try the step of the last
        request that the site needs, so that a fetch or store fault whose
        share falls after the program's last fetch or store still fires."""
        if not injection.tries or injection.group in (SHADOW, UNDO, RECORD):
            return len(self.trace.steps)
        core = 0 if injection.core is None else injection.core
        group = FETCH_REQUEST if injection.group == FETCH_REQUEST else DATA_REQUEST
        return self.faults[core].last_request[group]

    async def reach(self, condition, limit=FIRE_CYCLES, ended=None):
        """Waits for condition while the program runs healthy. The end of
        the program (ended, the leading core's end by default), an
        escalation or a hang ends the wait."""
        dut = cocotb.top
        ended = ended or (lambda: self.lead.done)
        last, quiet = self.lead.position, 0
        for _ in range(limit):
            if condition():
                return True
            if ended() or self.monitor.escalation.cycle is not None:
                await ClockCycles(dut.clk_i, END_GRACE)
                return condition()
            await RisingEdge(dut.clk_i)
            quiet = 0 if self.lead.position != last else quiet + 1
            last = self.lead.position
            if quiet >= PROGRESS_CYCLES:
                self.hung = self.now()
                return False
        return condition()

    async def run_out(self):
        """Waits for both models to finish. An escalation or a hang ends the
        wait with False."""
        dut = cocotb.top
        last, quiet = self.lead.position, 0
        while not self.both_done():
            await ClockCycles(dut.clk_i, POLL_CYCLES)
            if self.monitor.escalation.cycle is not None:
                return False
            quiet = 0 if self.lead.position != last else quiet + POLL_CYCLES
            last = self.lead.position
            if quiet >= PROGRESS_CYCLES:
                self.hung = self.now()
                return False
        return True

    async def upset(self, injection, on_fire):
        rng = random.Random(injection.seed)
        if injection.group == SHADOW:
            entry = rng.randrange(SHADOW_ENTRIES)
            bit = rng.randrange(SHADOW_CODE_BITS)
            await FallingEdge(cocotb.top.clk_i)
            words = shadow_words()
            injection.upset_word = (STATE[SHADOW], entry, words.flip(entry, 1 << bit))
            on_fire(f"shadow entry {entry} code bit {bit}", None)
            return
        if injection.group == UNDO:
            bank, lane, entry = await self.next_undo_word()
            bit = rng.randrange(UNDO_CODE_BITS)
            words = internal(UNDO, bank=bank, lane=lane)
            words.value = int(words.value) ^ 1 << (entry * UNDO_CODE_BITS + bit)

            # The deposit lands in the next ReadWrite phase, so a read now
            # still gives the old word. The upset word is worked out instead.
            path = STATE[UNDO].format(bank=bank, lane=lane)
            upset = word_of(words, entry, UNDO_CODE_BITS) ^ 1 << bit
            injection.upset_word = (path, entry, upset)
            on_fire(f"undo bank {bank} lane {lane} word {entry} code bit {bit}", None)
            return
        while True:
            taken = await self.next_store_entry()
            if taken is None:
                continue
            entry, fields = taken
            if injection.group == SB_ADDRESS:
                bit = rng.randrange(SB_ADDRESS_BITS)
                offset = entry * SB_ADDRESS_BITS + bit
                text = f"store buffer entry {entry} address code bit {bit}"
            else:
                lane = fields["addr"] % SB_LANES + rng.randrange(1 << fields["size"])
                bit = rng.randrange(SB_LANE_BITS)
                offset = (entry * SB_LANES + lane) * SB_LANE_BITS + bit
                text = f"store buffer entry {entry} byte lane {lane} code bit {bit}"
            words = internal(injection.group)
            words.value = int(words.value) ^ 1 << offset
            injection.upset_store = fields["addr"]
            on_fire(f"{text}, store to {fields['addr']:#x} size {fields['size']}", None)
            return

    async def next_undo_word(self):
        """The next undo word to be written: the first word of any bank and
        lane that changes, so that the upset sits in a word that a restore
        from that slot would read."""
        dut = cocotb.top
        handles = [(bank, lane, internal(UNDO, bank=bank, lane=lane))
                   for bank in range(UNDO_BANKS) for lane in range(UNDO_LANES)]
        await FallingEdge(dut.clk_i)
        before = [int(handle.value) for _, _, handle in handles]
        while True:
            await FallingEdge(dut.clk_i)
            for (bank, lane, handle), old in zip(handles, before):
                difference = int(handle.value) ^ old
                if difference:
                    low = (difference & -difference).bit_length() - 1
                    return bank, lane, min(low // UNDO_CODE_BITS, UNDO_WORDS - 1)

    async def next_store_entry(self):
        """The entry that the leading core's next store takes: the only
        entry whose byte code words change within STORE_PROMPT_CYCLES of
        the store's presentation."""
        dut = cocotb.top
        valid = dut.core0_dreq_valid_i
        request = dut.core0_dreq_i
        while True:
            await FallingEdge(dut.clk_i)
            if int(valid.value):
                fields = kt.DREQ.unpack(int(request.value))
                if fields["op"] == kt.DOP_STORE:
                    break
        codes = internal(SB_LANE)
        before = int(codes.value)
        entry_bits = SB_LANES * SB_LANE_BITS
        for _ in range(STORE_PROMPT_CYCLES):
            await FallingEdge(dut.clk_i)
            now = int(codes.value)
            difference = now ^ before
            if difference:
                changed = [entry for entry in range(SB_ENTRIES)
                           if difference >> (entry * entry_bits) & ((1 << entry_bits) - 1)]
                return (changed[0], fields) if len(changed) == 1 else None
        return None

    # Window of one injection

    async def observe(self, injection):
        """Follows the fault until its outcome is settled and records the
        rollback, the mismatch count and the recovery time."""
        dut = cocotb.top
        epochs_at_fire = await self.read("CNT_EPOCHS")
        resume_epochs = None
        done_since = drained_since = None
        last, quiet = self.lead.position, 0
        for _ in range(WINDOW_CYCLES // POLL_CYCLES):
            await ClockCycles(dut.clk_i, POLL_CYCLES)
            if self.monitor.escalation.cycle is not None:
                injection.closed = "escalation"
                break
            halts = self.watch.rollbacks[injection.halts_before:]
            epochs = await self.read("CNT_EPOCHS")
            if halts:
                injection.rollback = True
                injection.halt_cycle = halts[0].halt_time // CLOCK_PERIOD_PS
                if halts[-1].resume_cycles[0] is None:
                    continue
                if resume_epochs is None:
                    resume_epochs = epochs
                if epochs >= resume_epochs + RESUME_EPOCHS:
                    injection.closed = "epochs after the resume"
                    break
            elif self.upset_pending(injection):
                pass
            elif epochs >= epochs_at_fire + LIVE_EPOCHS:
                injection.closed = "epochs after the fault"
                break
            elif self.drains.answered_after(injection.cycle):
                injection.closed = "drain point answered"
                break
            # At the end of the program the fault's epoch can be younger than
            # the last store, so the window stays open for END_SETTLE cycles
            # after the stores have drained, longer than the store age limit
            # and the CRC watchdog at their reset values.
            if self.both_done():
                done_since = self.now() if done_since is None else done_since
                if self.drained():
                    drained_since = self.now() if drained_since is None else drained_since
                    if self.now() - drained_since >= END_SETTLE:
                        injection.closed = injection.closed or "end of the program"
                        break
                    continue
                if self.now() - done_since > DRAIN_LIMIT:
                    injection.hang = True
                    injection.closed = "stores not drained"
                    injection.notes.append(f"stores not all written {DRAIN_LIMIT} cycles after "
                                           f"the program ended")
                    break
                continue
            quiet = 0 if self.lead.position != last else quiet + POLL_CYCLES
            last = self.lead.position
            if quiet >= PROGRESS_CYCLES and not halts:
                injection.hang = True
                injection.closed = "hang"
                injection.notes.append(f"no retirement for {quiet} cycles, core 0 at step {last}")
                break
        else:
            injection.hang = True
            injection.closed = "time limit"
            injection.notes.append(f"outcome not settled within {WINDOW_CYCLES} cycles")
        injection.window_end = self.now()
        if self.monitor.escalation.cycle is not None:
            injection.outcome = ESCALATED
            injection.notes.append(await self.cause())
        else:
            injection.mismatch = await self.read("CNT_MISMATCH") > injection.mismatch_before
        halts = self.watch.rollbacks[injection.halts_before:]
        if len(halts) > 1:
            injection.notes.append(f"{len(halts)} halts after the fault")
        for halt in halts:
            injection.notes.append(f"rollback: {summary(halt)}")
        if halts and halts[0].latency is not None:
            injection.recovery = halts[0].latency

    async def detection_errors(self, injection):
        """The fault's detection as KUN_INJECT_CAUSE names it: the first
        error logged since the ERR_CLR written as the fault fired, from the
        signature unit with FLD_SIGNATURE for ERR_CRC and no field for any
        other cause, and a rollback that took its target (Error Logs)."""
        where = injection.where()
        if injection.outcome == ESCALATED:
            return [f"{where}: escalated, expected a rollback with cause {self.cause}"]
        errors = []
        field = FLD_SIGNATURE if self.cause == ERR_CRC else FLD_NONE
        want = ERR_INFO_VALID | self.cause | field << 4 | SRC_SIGNATURE << 12
        info = await self.read("ERR_INFO")
        if info & ERR_INFO_CHECKED != want:
            errors.append(f"{where}: ERR_INFO {info:#010x} (valid {info >> 31}, cause "
                          f"{info & 0xF}, field {info >> 4 & 0xF}, source {info >> 12 & 0xF}) "
                          f"at cycle {self.now()}, expected valid 1, cause {self.cause}, field "
                          f"{field}, source {SRC_SIGNATURE}")
        if not injection.rollback:
            errors.append(f"{where}: no rollback by cycle {self.now()} ({injection.closed})")
        elif not await self.read("ROLLBACK_LOG") >> 31:
            errors.append(f"{where}: ROLLBACK_LOG not valid after the rollback")
        return errors

    def upset_pending(self, injection):
        """An upset store buffer entry stays pending until its store has
        been written, and an upset shadow entry or undo word until the word
        has changed (corrected by the scrub, written again or freed) or
        SHADOW_SETTLE cycles have passed, so that what it leads to falls in
        its own window."""
        if injection.upset_store is not None:
            return not any(cycle > injection.cycle and addr == injection.upset_store
                           for cycle, addr, _, _ in beats_with_cycles(
                               self.env.sets[0].image.write_log))
        if injection.upset_word is not None:
            path, entry, value = injection.upset_word
            if injection.group == SHADOW:
                current, word = shadow_words().read(entry), f"entry {entry} of {path}"
            else:
                current = word_of(resolve(cocotb.top, path), entry, UNDO_CODE_BITS)
                word = f"word {entry} of {path}"
            if current != value:
                return False
            if self.now() - injection.cycle < SHADOW_SETTLE:
                return True
            injection.notes.append(f"{word} still upset after {SHADOW_SETTLE} cycles")
            injection.upset_word = None
        return False

    def drained(self):
        return len(axi_store_beats(self.env.sets[0].image.write_log)) >= len(self.stores)

    async def cause(self):
        info = await self.read("ERR_INFO")
        return (f"ERR_INFO cause {info & 0xF} field {info >> 4 & 0xF} source "
                f"{info >> 12 & 0xF}")

    def both_done(self):
        return self.lead.done and self.trail.done

    # End of a segment and classification

    async def finish_segment(self, segment):
        dut = cocotb.top
        escalated = self.monitor.escalation.cycle is not None
        if escalated:
            await ClockCycles(dut.clk_i, ESCALATION_HOLD)
            await self.wait_idle(settle=ESCALATION_HOLD)
        elif self.hung is None and await self.run_out():
            await self.wait_drained(len(self.stores), limit=DRAIN_LIMIT)
        else:
            await self.wait_idle()
        segment["escalation"] = None
        if self.monitor.escalation.cycle is not None:
            segment["escalation"] = self.monitor_base + self.monitor.escalation.cycle
            segment["cause"] = await self.cause()
        segment["end"] = self.now()
        segment["finished"] = segment["escalation"] is None and self.both_done()
        self.classify_segment(segment)

    def classify_segment(self, segment):
        """Each piece of evidence against Spike is given to the latest
        injection that fired no later than it. Model messages between a
        fault and the halt of its rollback belong to the discarded epochs
        and are kept as notes only."""
        injections = segment["injections"]
        evidence = {id(injection): [] for injection in injections}

        def blame(cycle, text):
            owner = self.owner(injections, cycle)
            if owner is None:
                self.run_errors.append(f"cycle {cycle}, before any injection of the segment: "
                                       f"{text}")
            elif owner.outcome == ESCALATED:
                owner.notes.append(f"after the escalation: {text}")
            else:
                evidence[id(owner)].append(f"cycle {cycle}: {text}")
            return owner

        # Core models
        for cycle, name, text in self.model_log:
            if cycle < segment["start"] or cycle > segment["end"]:
                continue
            owner = self.owner(injections, cycle)
            if owner is not None and owner.halt_cycle is not None \
                    and cycle < owner.halt_cycle and owner.outcome != ESCALATED:
                owner.notes.append(f"discarded epoch: {text}")
                continue
            blame(cycle, text)

        # AXI requests that the slave models reject, caused by a fault that
        # reached AXI before it was compared
        raised = [item for item in self.protocol.found if item[0] <= segment["end"]]
        del self.protocol.found[:len(raised)]
        for cycle, text in raised:
            owner = self.owner(injections, cycle)
            if owner is not None and (owner.outcome == ESCALATED or owner.window_end is None
                                      or cycle <= owner.window_end):
                owner.notes.append(f"cycle {cycle}: AXI slave model check: {text}")
            else:
                self.run_errors.append(f"cycle {cycle}: {text}")

        # Store stream on AXI set 0
        image = self.env.sets[0].image
        beats = beats_with_cycles(image.write_log)
        expected = [store[1:] for store in self.stores]
        found, length = compare_stream(expected, [beat[1:] for beat in beats], "set 0 stores")
        if found:
            position = min(len(beats) - 1, next(
                (number for number, (want, got) in enumerate(zip(expected, beats))
                 if want != got[1:]), len(expected)))
            missing = [store for store in expected if store not in [beat[1:] for beat in beats]]
            blame(beats[position][0], f"{found[0]} ({len(beats)} beats written for "
                                      f"{len(expected)} stores, {len(missing)} stores never "
                                      f"written, first {missing[:1]})")

        # Store gating across rollbacks, and the restore targets
        period = CLOCK_PERIOD_PS
        first, last = segment["start"] * period, segment["end"] * period
        logs = [SimpleNamespace(store_log=[entry for entry in model.store_log
                                           if first <= entry[0] <= last])
                for model in (self.lead, self.trail)]
        for error in store_errors(self.stores, self.watch, logs, [beat[1:] for beat in beats],
                                  False):
            number = STORE_NUMBER.match(error)
            if number and int(number.group(1)) < len(self.watch.aw_stores):
                blame(self.watch.aw_stores[int(number.group(1))][1] // period, error)
            elif not error.startswith("set 0 stores"):
                blame(segment["end"], error)
        for injection in injections:
            if not injection.rollback or injection.window_end is None:
                continue
            start, end = injection.cycle * period, injection.window_end * period
            restores = [entry for entry in self.lead.restores if start <= entry["time"] <= end]
            for error in target_errors(restores, injection.position, self.drain_points):
                evidence[id(injection)].append(error)

        # Device reads, each address no more often than in Spike
        spike = self.trace.device_reads()
        reads, extra = {}, None
        for time, addr, _, _ in image.device.read_log:
            reads[addr] = reads.get(addr, 0) + 1
            if extra is None and reads[addr] > spike.get(addr, 0):
                extra = (int(time * 1000) // CLOCK_PERIOD_PS, addr, reads[addr])
        if extra is not None:
            cycle, addr, count = extra
            blame(cycle, f"device address {addr:#x} read {count} times, Spike reads it "
                         f"{spike.get(addr, 0)} times")

        # Whole image at the end of a finished program
        if segment["finished"]:
            errors = []
            if length != len(expected) and not found:
                errors.append(f"{length} of {len(expected)} stores written")
            model = SetModel(self.trace, self.env.cores[0].segments, RAM_BASE, RAM_SIZE,
                             DEVICE_BASE, DEVICE_SIZE)
            errors += model.compare_ram(image.ram)[:4]
            for addr, value in sorted(model.final_device().items()):
                if image.device.store[addr - DEVICE_BASE] != value:
                    errors.append(f"device byte {addr:#x} differs from Spike's")
                    break
            if reads != spike and extra is None:
                errors.append(f"device reads expected {spike} got {reads}")
            if errors:
                hit = [item for item in injections if evidence[id(item)]]
                if hit:
                    evidence[id(hit[0])].append(f"cycle {segment['end']}: " + "; ".join(errors))
                else:
                    blame(segment["end"], "; ".join(errors))

        # An escalation after a window closed, and a hang
        late = segment["escalation"]
        if late is not None and not any(item.outcome == ESCALATED for item in injections):
            owner = self.owner(injections, late)
            if owner is None:
                self.run_errors.append(f"fault pair rose at cycle {late} before any injection, "
                                       f"{segment['cause']}")
            else:
                owner.outcome = ESCALATED
                owner.notes.append(f"fault pair rose at cycle {late}, after its window closed "
                                   f"({owner.closed}), {segment['cause']}")
        if self.hung is not None:
            owner = self.owner(injections, self.hung)
            if owner is None:
                self.run_errors.append(f"no retirement for {PROGRESS_CYCLES} cycles up to cycle "
                                       f"{self.hung}, before any injection")
            elif owner.outcome != ESCALATED:
                owner.hang = True
                owner.notes.append(f"no retirement for {PROGRESS_CYCLES} cycles up to cycle "
                                   f"{self.hung} with the fault pair at 01")

        left_trace = None
        for injection in injections:
            found = evidence[id(injection)]
            corrupted = bool(found) or injection.hang
            injection.notes += found
            failed_sc = next((text for text in found if FAILED_SC.search(text)), None)
            if left_trace is None and injection.rollback and injection.outcome != ESCALATED \
                    and failed_sc is not None and not self.before(found, failed_sc):
                left_trace = injection
                injection.notes.remove(failed_sc)
                injection.notes.insert(0, failed_sc)
            if left_trace is not None and injection.outcome != NOT_FIRED:
                if injection is not left_trace:
                    injection.notes.insert(0, f"after the failed SC of injection "
                                              f"{left_trace.number}")
                injection.unchecked = True
                injection.outcome = classify(injection.outcome == ESCALATED, injection.mismatch,
                                             injection.hang)
                continue
            injection.outcome = classify(injection.outcome == ESCALATED, injection.mismatch,
                                         corrupted)

    @staticmethod
    def before(found, failed_sc):
        """Evidence that is not dated after the failed SC. A restore target
        error carries no cycle and counts."""
        sc_cycle = int(EVIDENCE_CYCLE.match(failed_sc).group(1))
        dated = [EVIDENCE_CYCLE.match(text) for text in found if text is not failed_sc]
        return [match for match in dated if match is None or int(match.group(1)) < sc_cycle]

    @staticmethod
    def owner(injections, cycle):
        """The latest injection that fired no later than cycle."""
        found = None
        for injection in injections:
            if injection.cycle <= cycle:
                found = injection
        return found

    # Results

    def report(self):
        log = self.env.logger
        for injection in self.plan:
            line = f"{injection.outcome}: {injection.where()}, {injection.detail}"
            if injection.outcome in (RECOVERED, MASKED) and not injection.unchecked:
                log.info(line)
            elif injection.outcome in (RECOVERED, MASKED):
                log.warning(f"NOT CHECKED AGAINST SPIKE {line}; "
                            + "; ".join(injection.notes[:4]))
            else:
                mark = ", not checked against Spike" if injection.unchecked else ""
                log.warning(f"MISS {line}{mark}; " + "; ".join(injection.notes[:4]))
        log.info(summary_line(self.plan, f"{self.cfg.programs[0]} skew {self.skew} seed "
                              f"{self.cfg.seed}", 1))
        if self.strict:
            self.run_errors += [f"{injection.outcome}: {injection.where()}, {injection.detail}; "
                                + "; ".join(injection.notes[:4]) for injection in self.plan
                                if injection.outcome not in (RECOVERED, MASKED)]
        folder = os.environ.get("KUN_RUN_DIR")
        if folder:
            result = {"program": self.cfg.programs[0], "skew": self.skew, "seed": self.cfg.seed,
                      "segments": len(self.segments), "cycles": self.now(),
                      "errors": self.run_errors[:40],
                      "injections": [self.entry(injection) for injection in self.plan]}
            Path(folder, INJECT_FILE).write_text(json.dumps(result, indent=1) + "\n")

    @staticmethod
    def entry(injection):
        result = injection.to_dict()
        result["site"] = injection.site
        return result

    def extra_checks(self):
        return list(self.run_errors)

    def check_phase(self):
        """The store scoreboards pair each store taken at the core port with
        the next write, which no longer holds once a rollback presents
        stores again or a reset drops them, so they are not used. The
        campaign's own stream check covers the writes."""
        errors = list(self.errors)
        for axi_set in self.env.sets:
            errors += axi_set.protocol_errors()[:20]
        errors += self.extra_checks()
        if errors:
            raise AssertionError("\n".join(errors[:40]))
