# =============================================================================
# cocotb_counterexamples.py
# Directed tests from the protocol model counterexamples
# =============================================================================

import json
import os
import re
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from cocotb_lockstep import (IDLE_CYCLES, LockstepTest, drop_abandoned_responses, env_float,
                             env_int)
from dv.tb import kun_types as kt
from dv.tb.axi_mem import DEVICE_BASE, DEVICE_SIZE, RAM_BASE, RAM_SIZE
from dv.tb.counterexamples import (ResponseLog, RollbackWatch, StoreDepth, TransientFault,
                                   WriteHold, kept_memory_errors)
from dv.tb.env import CLOCK_PERIOD_PS, TbConfig, run_seed
from dv.tb.lockstep import (ERR_REQ_FETCH, FLD_FETCH_VLD, RESTORE_DRAIN, RESTORE_HALT,
                            axi_store_beats, compare_stream, in_ranges, plain_stores)
from dv.tb.ref_model import (ERR_BUS_WRITE, ERR_INFO_VALID, FAULT_ESCALATED, FAULT_HEALTHY,
                             RESP_SLVERR, STATUS_BUS_ERR, STATUS_ESCALATED, STATUS_MODE,
                             SetModel)
from dv.tb.policy_ref import PolicyModel, PolicyRegs
from dv.tb.rollback import RollbackMonitor

DEVICE_RANGES = [(DEVICE_BASE, DEVICE_BASE + DEVICE_SIZE - 1)]

# Cycle limits
TEST_CYCLES = 400_000
RUN_CYCLES = 150_000
EVENT_CYCLES = 20_000
SLOW_LATENCY = 400
HELD_LATENCY = 1_500
RECOVERY_CYCLES = 200
READY_LOW_CYCLES = 2_000
FAST_LATENCY = 1

# RB-11: steps between the last store of the epoch and its end, and the
# result file of each run
STORE_LEAD = 6
RB11_FILE = "rb11.json"

# Escalation backlog: cycles the leading core waits for its store queue
# before the held B responses are released, the store whose held write is
# answered SLVERR, and the result file
HOLD_STALL = 40
SLVERR_STORE = 32
BACKLOG_FILE = "backlog.json"

# A threshold boundary that waits lets the core's retired stores join the
# open epoch: two in the request queue and 14 in the core (Store Gating)
EPOCH_STORE_MARGIN = 16


def counterexample(cls):
    """Registers a test with a simulation-time watchdog of TEST_CYCLES."""
    return pyuvm.test(timeout_time=TEST_CYCLES * CLOCK_PERIOD_PS, timeout_unit="ps")(cls)


def device_loads(trace):
    return [step.index for step in trace.steps
            if step.access is not None and step.trap is None and step.access.op == kt.DOP_LOAD
            and in_ranges(step.access.addr, DEVICE_RANGES)]


def store_beats(write_log):
    """AWID 0 beats in order, SLVERR ones included, as (addr, bytes,
    value, resp)."""
    beats = []
    for record in write_log:
        if record.awid != 0 or record.strb == 0:
            continue
        low = (record.strb & -record.strb).bit_length() - 1
        count = bin(record.strb).count("1")
        value = int.from_bytes(record.data, "little") >> (8 * low)
        beats.append(((record.addr & ~7) + low, count, value & ((1 << (8 * count)) - 1),
                      record.resp))
    return beats


# -----------------------------------------------------------------------------
# Base test
# -----------------------------------------------------------------------------


class CounterexampleTest(LockstepTest):
    """Shared steps: lockstep start in the chosen mode, a one-shot fault,
    the run to the end of the program and the checks after a rollback."""

    program = "device"
    mode = 2
    latency = 40
    stall = 0.3
    policy = {}

    def make_config(self):
        self.mode = env_int("KUN_MODE", self.mode)
        return TbConfig(programs=(self.program, self.program), seed=run_seed(),
                        latency=env_int("KUN_LATENCY", self.latency),
                        stall=env_float("KUN_STALL", self.stall), mode=self.mode)

    def build_phase(self):
        super().build_phase()
        self.skew = env_int("KUN_SKEW", 4)

    def setup(self):
        super().setup()
        dut = cocotb.top
        self.stores = plain_stores(self.trace)
        self.watch = RollbackWatch(dut, [self.lead, self.trail], self.stores)
        self.watch.start()
        self.rollback_monitor = RollbackMonitor(dut, self.skew)
        self.rollback_monitor.start()
        self.fault = None

    def now(self):
        return self.monitor.cycle

    def inject(self, model):
        self.fault = TransientFault(model, self.now)
        return self.fault

    async def start_lockstep(self, pc=None):
        pc = self.env.cores[0].entry if pc is None else pc
        await self.program_device_range()
        for name, value in self.policy.items():
            await self.write(name, value)
        await self.env.apb.write_pc("LOCK_PC", pc)
        await self.write("SKEW", self.skew)
        await self.write("MODE", self.mode)
        self.monitor.expect_entry(self.skew)
        await self.write("CTRL", 1)
        status = await self.wait_running()
        if status & STATUS_MODE != self.mode:
            self.errors.append(f"STATUS {status:#x} after START, expected mode {self.mode}")

    async def until(self, condition, limit, what, healthy=True):
        """Waits for condition. With healthy set, the fault pair rising
        ends the wait as a failure."""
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
        return False

    async def run_to_end(self):
        finished = await self.wait_done([self.lead, self.trail], limit=RUN_CYCLES)
        await self.wait_drained(len(self.stores) if finished else 0)
        return finished

    # Checks

    def check_phase(self):
        errors = list(self.errors)
        for axi_set in self.env.sets:
            errors += axi_set.protocol_errors()[:20]
        if not getattr(self, "watch", None) or not self.watch.halts[1:]:
            for monitor in self.env.store_monitors:
                errors += monitor.board.errors[:10]
        errors += self.extra_checks()
        if errors:
            raise AssertionError("\n".join(errors[:40]))

    def monitor_errors(self):
        monitor = self.monitor
        errors = monitor.errors[:12] + monitor.skew_summary() + monitor.set1_errors()
        watch = getattr(self, "watch", None)
        if watch is not None:
            errors += watch.errors
            errors += watch.restore_errors()
            errors += watch.gate_errors(monitor.store_aw_cycles(), monitor.exit_cycle)
            errors += self.rollback_errors()
        return errors

    def rollback_errors(self, latency=True):
        """The rollback monitor's checks, except its comparison of all
        restore traffic, which would also hold a lockstep exit's two PC
        loads to one value. The watcher compares the traffic of rollbacks."""
        monitor = self.rollback_monitor
        left_out = set(monitor.traffic_errors())
        if not latency:
            left_out |= set(monitor.latency_errors())
        errors = [error for error in monitor.errors_after() if error not in left_out]
        return errors + self.watch.traffic_errors() + self.watch.ready_errors()

    def fault_fired(self):
        if self.fault is None or self.fault.fired_cycle is None:
            self.errors.append("the fault was never injected")
            return False
        self.env.logger.info(f"fault: {self.fault.description} at cycle {self.fault.fired_cycle}")
        return True

    async def rollback_checks(self, finished, target_limit=None):
        """A single transient fault in mode 2: one rollback to an epoch that
        starts no later than the fault, fault pair 01 throughout, and the
        program's memory image, store stream and device reads as Spike
        gives them."""
        watch = self.watch
        for line in watch.rollback_summary():
            self.env.logger.info(line)
        self.fault_fired()
        watch.resolve_positions()
        rollbacks = [halt for halt in watch.rollbacks
                     if self.fault and self.fault.fired_cycle is not None
                     and halt.halt_cycle >= self.fault.fired_cycle]
        if not rollbacks:
            self.errors.append("no restore followed the fault")
        else:
            first = rollbacks[0]
            limit = target_limit
            if self.fault.fired_position is not None:
                limit = self.fault.fired_position if limit is None else min(limit, self.fault.fired_position)
            if limit is not None and first.position is not None and first.position > limit:
                self.errors.append(f"restore target starts at step {first.position}, after step "
                                   f"{limit}, which it must hold")
            if first.resume_cycle is None:
                self.errors.append("the cores were not resumed after the restore")
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            self.errors.append(f"fault_o took {sorted(self.monitor.fault_values)} after one "
                               f"transient fault, expected 01 only")
        for name, low in (("CNT_ROLLBACK", 1), ("CNT_MISMATCH", 1)):
            value = await self.read(name)
            if value < low:
                self.errors.append(f"{name} {value}, expected at least {low}")
        escalations = await self.read("CNT_ESCALATE")
        if escalations:
            self.errors.append(f"CNT_ESCALATE {escalations} after one transient fault")
        found = self.image_errors(self.trace, self.env.cores[0].segments,
                                  self.env.sets[0].image, full=finished)
        self.errors += found
        self.store_timeline(found)

    def store_timeline(self, errors):
        """Logs when each core presented the stores around the first wrong
        write, and when the writes went out, for the failure report."""
        match = next((re.search(r"set 0 stores: write (\d+)", error) for error in errors
                      if re.search(r"set 0 stores: write (\d+)", error)), None)
        if match is None:
            return
        number = int(match.group(1))
        aw = self.monitor.store_aw_cycles()
        for store in range(max(0, number - 2), min(len(self.stores), number + 4)):
            presented = [[entry[0] for entry in self.watch.presented[core] if entry[1] == store]
                         for core in range(2)]
            self.env.logger.info(f"store {store} (step {self.stores[store][0]}): presented by "
                                 f"core0 at {presented[0]}, core1 at {presented[1]}; AW beat "
                                 f"{store} at {aw[store] if store < len(aw) else None}")
        self.env.logger.info(f"halts: {self.watch.rollback_summary()}")

    # Mode change to split

    def set_split_checks(self, split):
        for axi_set in self.env.sets:
            axi_set.fetch.split = split
            axi_set.data.split = split

    async def request_exit(self, expect=True):
        """Writes MODE 0. The monitor is told to expect the exit unless a
        rollback will resume the cores first."""
        await self.env.apb.write_pc("SPLIT_PC1", self.env.cores[1].entry)
        if expect:
            self.monitor.expect_exit()
        self.exit_write = self.monitor.cycle
        await self.write("MODE", 0)

    async def trailing_resumed(self):
        restore = cocotb.top.core1_restore_o
        return await self.until(lambda: not int(restore.value) >> RESTORE_HALT & 1, EVENT_CYCLES,
                                "core1's resume after the rollback")

    async def wait_both_halted(self):
        return await self.until(lambda: all(model.state == 2 and model.halt_ack
                                            for model in (self.lead, self.trail)),
                                EVENT_CYCLES, "both cores halted for the lockstep exit")

    async def split_phase(self):
        """After the exit halt: core 1 runs the program again on set 1, core
        0 finishes it on set 0 from the shadow PC."""
        dut = cocotb.top
        core1 = self.env.cores[1]
        self.trail.set_trace(core1.trace, 0)
        self.trail.set_resume_count(0)
        self.env.store_monitors[1].board.reset()
        for _ in range(IDLE_CYCLES):
            await RisingEdge(dut.clk_i)
            if not self.monitor.armed:
                break
        else:
            self.errors.append("no resume after the lockstep exit halt")
            return False
        self.set_split_checks(True)
        self.check_exit(self.exit_write)
        status = await self.wait_running()
        if status & STATUS_MODE != 0:
            self.errors.append(f"STATUS {status:#x} after the exit, expected mode 0")
        finished = await self.wait_done([self.lead, self.trail], limit=RUN_CYCLES)
        await self.wait_drained(len(self.stores) if finished else 0)
        self.errors += self.image_errors(self.trace, self.env.cores[0].segments,
                                         self.env.sets[0].image, full=finished)
        if finished:
            image = self.env.sets[1].image
            model = SetModel(core1.trace, core1.segments, RAM_BASE, RAM_SIZE, DEVICE_BASE,
                             DEVICE_SIZE)
            self.errors += [f"set 1 memory {e}" for e in model.compare_ram(image.ram)[:10]]
            reads = dict(image.device.read_counts)
            if reads != core1.trace.device_reads():
                self.errors.append(f"set 1 device reads expected {core1.trace.device_reads()} "
                                   f"got {reads}")
        return finished

    async def slow_device_load(self, step):
        """Waits until the leading core's device load of step is on the bus
        to a slave answering after SLOW_LATENCY cycles."""
        data = self.env.sets[0].data
        if not await self.until(lambda: self.lead.position >= step, RUN_CYCLES,
                                f"leading core at the device load of step {step}"):
            return False
        data.latency = SLOW_LATENCY
        opened = len(self.watch.atomic_reads)
        found = await self.until(lambda: len(self.watch.atomic_reads) > opened, EVENT_CYCLES,
                                 f"AXI read of the device load of step {step}")
        data.latency = self.latency
        return found


# -----------------------------------------------------------------------------
# Rollback handshake counterexamples
# -----------------------------------------------------------------------------


@counterexample
class FrozenTarget(CounterexampleTest):
    """RB-1. The epoch holding a store closes at a device load, and a
    fetch fault of the leading core is caught before the trailing core
    presents that store. The epoch must not verify during the halt."""

    async def body(self):
        self.setup()
        loads = device_loads(self.trace)
        numbers = {store[0]: number for number, store in enumerate(self.stores)}
        load, store = None, None
        for index in loads:
            before = [step for step in numbers if step < index]
            if before and index - max(before) <= 8:
                load, store = index, max(before)
                break
        if load is None:
            load = loads[0]
            store = max(step for step in numbers if step < load)
        number = numbers[store]
        self.env.logger.info(f"store of step {store} ahead of the device load of step {load}")
        self.inject(self.lead).spurious_fetch(
            lambda: self.lead.position >= load
            and not any(entry[1] == number for entry in self.watch.presented[1]))
        await self.start_lockstep()
        finished = await self.run_to_end()
        await self.rollback_checks(finished, target_limit=store)


@counterexample
class LoadAfterAck(CounterexampleTest):
    """RB-2. A normal load is on the bus with 40 cycles of latency when a
    fetch mismatch is found. No beat of its response may reach a core
    after that core's halt acknowledge."""

    program = "stores"

    async def body(self):
        self.setup()
        start = len(self.trace.steps) // 3
        load = next(step.index for step in self.trace.steps[start:]
                    if step.access is not None and step.trap is None
                    and step.access.op == kt.DOP_LOAD)
        lead = self.lead
        self.inject(self.trail).spurious_fetch(
            lambda: load - lead.base in lead.data_out.values())
        self.env.logger.info(f"fault while the load of step {load} is outstanding")
        await self.start_lockstep()
        finished = await self.run_to_end()
        await self.rollback_checks(finished, target_limit=load)


@counterexample
class ReplayBeforeInterrupt(CounterexampleTest):
    """RB-3. A CRC fault in the epoch of a completed device load, with the
    external interrupt raised during the rollback. irq_o must stay 0 after
    the resume until the replayed device load has completed."""

    async def body(self):
        dut = cocotb.top
        self.setup()
        loads = device_loads(self.trace)
        load = loads[len(loads) // 4]
        self.inject(self.trail).record_flip(load)
        await self.start_lockstep()
        dut.irq0_i.value = 0
        cocotb.start_soon(self.interrupt(load))
        finished = await self.run_to_end()
        await self.rollback_checks(finished, target_limit=load)
        replays = await self.read("CNT_REPLAY")
        if replays < 1:
            self.errors.append("CNT_REPLAY 0, the device load was not answered from the replay "
                               "buffer")
        self.errors += self.irq_errors

    async def interrupt(self, load):
        dut = cocotb.top
        self.irq_errors = []
        watch = self.watch
        if not await self.until(lambda: self.fault.fired_cycle is not None, RUN_CYCLES,
                                "the CRC fault"):
            return
        halts = len(watch.halts)
        if not await self.until(lambda: len(watch.halts) > halts, EVENT_CYCLES,
                                "the rollback halt"):
            return
        dut.irq0_i.value = 0b100
        halt = watch.halts[-1]
        if not await self.until(lambda: halt.resume_cycle is not None, EVENT_CYCLES,
                                "the resume after the rollback"):
            return
        while self.lead.position <= load and not self.lead.done:
            if int(dut.core0_irq_o.value) & 0xF:
                self.irq_errors.append(f"cycle {self.now()}: core0_irq_o "
                                       f"{int(dut.core0_irq_o.value):#x} before the replayed "
                                       f"device load of step {load} completed")
                break
            await RisingEdge(dut.clk_i)
        if not await self.until(lambda: int(dut.core0_irq_o.value) & 0b100, 200,
                                "core0_irq_o[2] after the replayed device load"):
            self.irq_errors.append("the held interrupt was never delivered")
        dut.irq0_i.value = 0


@counterexample
class QuiesceOnAccess(CounterexampleTest):
    """RB-4. A fetch mismatch while a device load waits for a slow R
    response (KUN_PART=device), or while an AMO's exclusive write waits for
    a slow B response (KUN_PART=amo). The restore starts only after the
    response, which goes to the replay buffer and to no core."""

    def make_config(self):
        self.part = os.environ.get("KUN_PART", "device")
        self.program = "device" if self.part == "device" else "atomics"
        return super().make_config()

    async def body(self):
        self.setup()
        if self.part == "device":
            await self.device_part()
        else:
            await self.amo_part()

    async def device_part(self):
        loads = device_loads(self.trace)
        load = loads[len(loads) // 3]
        reads = self.watch.atomic_reads
        self.inject(self.trail).spurious_fetch(
            lambda: self.lead.position == load and reads and reads[-1][2] is None
            and self.now() > reads[-1][0] + 20)
        await self.start_lockstep()
        cocotb.start_soon(self.slow_device_load(load))
        finished = await self.run_to_end()
        await self.rollback_checks(finished, target_limit=load)
        self.order_errors(reads, "device read R")
        replays = await self.read("CNT_REPLAY")
        if replays < 1:
            self.errors.append("CNT_REPLAY 0 after a rollback over a completed device load")

    async def amo_part(self):
        amos = [step.index for step in self.trace.steps
                if step.access is not None and step.trap is None and step.access.op == kt.DOP_AMO]
        amo = amos[len(amos) // 3]
        writes = self.watch.atomic_writes
        data = self.env.sets[0].data
        self.inject(self.trail).spurious_fetch(
            lambda: self.lead.position == amo and writes and writes[-1][2] is None
            and self.now() > writes[-1][0] + 20)
        await self.start_lockstep()

        async def slow():
            if await self.until(lambda: self.lead.position >= amo, RUN_CYCLES,
                                f"leading core at the AMO of step {amo}"):
                data.latency = SLOW_LATENCY
                count = len(writes)
                await self.until(lambda: len(writes) > count, EVENT_CYCLES,
                                 f"exclusive write of the AMO of step {amo}")
                await ClockCycles(cocotb.top.clk_i, 30)
                data.latency = self.latency
        cocotb.start_soon(slow())
        finished = await self.run_to_end()
        await self.rollback_checks(finished, target_limit=amo)
        self.order_errors(writes, "exclusive write B")
        expected = len(amos) + sum(1 for step in self.trace.steps
                                   if step.access is not None and step.trap is None
                                   and step.access.op == kt.DOP_SC)
        if len(writes) > expected:
            self.errors.append(f"{len(writes)} exclusive writes on AXI for {expected} atomics, "
                               f"an atomic was performed twice")

    def order_errors(self, accesses, label):
        """The restore writes of the rollback come after the response of
        the access that was open at the fault."""
        fired = self.fault.fired_cycle if self.fault else None
        rollbacks = [halt for halt in self.watch.rollbacks
                     if fired is not None and halt.halt_cycle >= fired]
        open_at_fault = [entry for entry in accesses
                         if fired is not None and entry[0] <= fired
                         and (entry[2] is None or entry[2] > fired)]
        if not open_at_fault:
            self.errors.append(f"no access was waiting for its {label} at the fault")
            return
        if not rollbacks:
            return
        response = open_at_fault[-1][2]
        start = rollbacks[0].first_write_cycle
        if response is None or start is None or start <= response:
            self.errors.append(f"restore writes began at cycle {start}, before the {label} at "
                               f"cycle {response}")


@counterexample
class DrainDeviceLoad(CounterexampleTest):
    """RB-5. A lockstep exit requested while a device load is on the bus
    to a slow slave. Both cores complete the load before acknowledging, at
    the same retirement count, and the device sees one read."""

    async def body(self):
        self.setup()
        for core in self.env.cores:
            drop_abandoned_responses(core.model)
        loads = device_loads(self.trace)
        load = loads[len(loads) // 3]
        await self.start_lockstep()
        if not await self.slow_device_load(load):
            return
        await self.request_exit()
        if not await self.wait_both_halted():
            return
        stopped = (self.lead.position, self.trail.position)
        self.env.logger.info(f"cores halted at steps {stopped} for the exit")
        if stopped[0] <= load:
            self.errors.append(f"leading core acknowledged at step {stopped[0]} before its "
                               f"device load of step {load} completed")
        if stopped[0] != stopped[1]:
            self.errors.append(f"cores stopped at steps {stopped}, expected one retirement count")
        await self.split_phase()


@counterexample
class DrainCancel(CounterexampleTest):
    """RB-6. A lockstep exit requested while a device load waits, and a
    fetch mismatch found before the acknowledges. A CRC mismatch cannot be
    pending there, because the device load waits for every older epoch to
    verify, so the fetch compare gives the mismatch. halt_drain must fall,
    the rollback complete within the recovery budget and the acknowledge
    limit must not expire."""

    async def body(self):
        dut = cocotb.top
        self.setup()
        for core in self.env.cores:
            drop_abandoned_responses(core.model)
        loads = device_loads(self.trace)
        load = loads[len(loads) // 3]
        lead, trail = self.lead, self.trail
        self.inject(trail).spurious_fetch(
            lambda: lead.state == 1 and lead.halt_drain and trail.state == 1
            and not lead.halt_ack)
        await self.start_lockstep()
        if not await self.slow_device_load(load):
            return
        await self.request_exit(expect=False)
        if not await self.until(lambda: self.fault.fired_cycle is not None, EVENT_CYCLES,
                                "the fetch mismatch during the draining halt"):
            return
        fired = self.fault.fired_cycle

        # halt_drain falls with halt_req held
        cleared = False
        for _ in range(EVENT_CYCLES):
            restore = int(dut.core0_restore_o.value)
            if restore >> RESTORE_HALT & 1 and not restore >> RESTORE_DRAIN & 1:
                cleared = True
                break
            await RisingEdge(dut.clk_i)
        if not cleared:
            self.errors.append("core0 halt_drain did not fall after the mismatch")
        if not await self.until(lambda: any(halt.halt_cycle >= fired - 2 * self.skew
                                            and halt.first_fetch_cycle is not None
                                            for halt in self.watch.halts
                                            if halt.first_write_cycle is not None),
                                EVENT_CYCLES, "a restore and the first fetch after it"):
            self.errors.append(f"halts {self.watch.rollback_summary()}")
            return
        rollback = [halt for halt in self.watch.rollbacks if halt.first_fetch_cycle is not None][-1]
        recovery = rollback.recovery_from(fired)
        self.env.logger.info(f"recovery {recovery} cycles without AXI waits")
        if recovery > RECOVERY_CYCLES:
            self.errors.append(f"recovery took {recovery} cycles without AXI waits, the budget "
                               f"is {RECOVERY_CYCLES}")

        # The mode change still takes effect. The monitor expects the exit
        # only now, because the rollback's resume came first, and the exit
        # is checked from the trailing core's resume on.
        self.monitor.expect_exit()
        if not await self.trailing_resumed():
            return
        self.exit_write = self.monitor.cycle
        if not await self.wait_both_halted():
            return
        await self.split_phase()
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            self.errors.append(f"fault_o took {sorted(self.monitor.fault_values)}, the acknowledge "
                               f"limit must not expire")
        if await self.read("CNT_ROLLBACK") < 1:
            self.errors.append("CNT_ROLLBACK 0 after the mismatch in the draining halt")


@counterexample
class BroadcastFirst(CounterexampleTest):
    """RB-7. Epochs of one store each, a rollback, then a boundary after
    every instruction, so slots are reopened as soon as they are freed. No
    store may reach AXI before its own epoch verified."""

    program = "stores"
    policy = {"DIST_MIN": 1, "DIST_MAX": 1, "STORE_THRESH": 1}

    async def body(self):
        self.setup()
        start = len(self.trace.steps) // 3
        self.inject(self.trail).spurious_fetch(lambda: self.trail.position >= start)
        await self.start_lockstep()
        finished = await self.run_to_end()
        await self.rollback_checks(finished)


@counterexample
class ModeAfterReplay(CounterexampleTest):
    """RB-8. A CRC fault in a device load's epoch after the read
    completed, and a lockstep exit requested at the resume. The draining
    halt must wait for the replayed device load, and the device sees one
    read."""

    async def body(self):
        self.setup()
        for core in self.env.cores:
            drop_abandoned_responses(core.model)
        loads = device_loads(self.trace)
        load = loads[len(loads) // 4]
        self.inject(self.trail).record_flip(load)
        await self.start_lockstep()
        await self.env.apb.write_pc("SPLIT_PC1", self.env.cores[1].entry)
        if not await self.until(lambda: self.fault.fired_cycle is not None, RUN_CYCLES,
                                "the CRC fault"):
            return
        fired = self.fault.fired_cycle
        if not await self.until(lambda: any(halt.halt_cycle >= fired and halt.resume_cycle
                                            and halt.first_write_cycle is not None
                                            for halt in self.watch.halts),
                                EVENT_CYCLES, "the resume after the rollback"):
            return
        self.monitor.expect_exit()
        await self.write("MODE", 0)
        if not await self.trailing_resumed():
            return
        self.exit_write = self.monitor.cycle
        if not await self.wait_both_halted():
            return
        stopped = (self.lead.position, self.trail.position)
        if stopped[0] <= load:
            self.errors.append(f"cores stopped for the exit at step {stopped[0]}, before the "
                               f"replayed device load of step {load}")
        if await self.read("CNT_REPLAY") < 1:
            self.errors.append("CNT_REPLAY 0 after the rollback into the device load's epoch")
        await self.split_phase()
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            self.errors.append(f"fault_o took {sorted(self.monitor.fault_values)}")


@counterexample
class SquashFirst(CounterexampleTest):
    """RB-9. A data mismatch on a store that starts its epoch. The squash
    must be applied before the first resume, so the re-executed store is
    written once."""

    program = "stores"
    policy = {"DIST_MIN": 1, "DIST_MAX": 1}

    async def body(self):
        self.setup()
        store = next(entry[0] for entry in self.stores
                     if entry[0] >= len(self.trace.steps) // 3)
        self.inject(self.trail).dreq_field(store, "data", 1)
        await self.start_lockstep()
        finished = await self.run_to_end()
        await self.rollback_checks(finished, target_limit=store)


@counterexample
class TrailLine(CounterexampleTest):
    """RB-10. A CRC fault rolls back to an epoch that starts with a normal
    load, and the set 0 memory then answers in FAST_LATENCY cycles without
    stalls. A lockstep exit is requested during the rollback
    (KUN_PART=rollback), or in the cycle in which the re-executed load's
    data reaches the leading core, so that the draining halt meets the
    data in the delay line toward the trailing core (KUN_PART=load).
    Every response to the leading core between its resume and the trailing
    core's must reach the trailing core SKEW cycles later, both cores must
    stop for the exit at one retirement count, past the load when the
    leading core completed it, and the exit must complete."""

    program = "stores"
    policy = {"DIST_MIN": 29, "DIST_MAX": 58, "STORE_THRESH": 48, "STORE_AGE": 400}

    def make_config(self):
        self.part = os.environ.get("KUN_PART", "rollback")
        return super().make_config()

    def setup(self):
        super().setup()
        self.responses = ResponseLog(cocotb.top)
        self.responses.start()
        for core in self.env.cores:
            drop_abandoned_responses(core.model)

    def load_epoch(self):
        """The model's first epoch from a third of the program on that
        starts with a normal load to RAM."""
        regs = PolicyRegs.from_writes(self.policy)
        model = PolicyModel(self.trace, regs, DEVICE_RANGES)
        model.finish()
        for epoch in model.closed():
            step = self.trace.steps[epoch.start] if epoch.start < len(self.trace.steps) else None
            if epoch.start < len(self.trace.steps) // 3 or step is None or step.trap is not None:
                continue
            access = step.access
            if access is not None and access.op == kt.DOP_LOAD \
                    and not in_ranges(access.addr, DEVICE_RANGES):
                return epoch
        return None

    def fast_memory(self, fast):
        for port in (self.env.sets[0].data, self.env.sets[0].fetch):
            port.latency = FAST_LATENCY if fast else self.latency
            port.stall = 0.0 if fast else self.stall

    async def body(self):
        self.setup()
        log = self.responses
        epoch = self.load_epoch()
        if epoch is None:
            self.errors.append("no epoch of the model starts with a normal load")
            return
        load = epoch.start
        fault = min(load + 6, epoch.end - 1)
        self.env.logger.info(f"model epoch [{epoch.start}, {epoch.end}) starts with the load of "
                             f"step {load} at {self.trace.steps[load].access.addr:#x}, record "
                             f"fault at step {fault}")
        self.inject(self.trail).record_flip(fault)
        await self.start_lockstep()
        await self.env.apb.write_pc("SPLIT_PC1", self.env.cores[1].entry)
        if not await self.until(lambda: self.fault.fired_cycle is not None, RUN_CYCLES,
                                "the record fault"):
            return
        halts = len(self.watch.halts)
        if not await self.until(lambda: len(self.watch.halts) > halts, EVENT_CYCLES,
                                "the rollback halt"):
            return
        halt = self.watch.halts[-1]
        halted_at = log.cycle
        self.fast_memory(True)
        self.mode_write = None
        if self.part == "rollback":
            self.mode_write = log.cycle
            await self.write("MODE", 0)
            if halt.resume_cycle is not None:
                self.errors.append("MODE was written after the resume, not during the rollback")
        if not await self.until(lambda: log.fall_after(0, halted_at) is not None, EVENT_CYCLES,
                                "the resume after the rollback"):
            return
        lead_resume = log.fall_after(0, halted_at)
        if self.part == "load":
            if not await self.until(lambda: any(entry[1] == "data" for entry
                                                in log.between(0, lead_resume, log.cycle + 1)),
                                    EVENT_CYCLES, f"the data of the re-executed load of step "
                                    f"{load} at the leading core"):
                return
            self.mode_write = log.cycle
            await self.write("MODE", 0)
        self.monitor.expect_exit()
        if not await self.trailing_resumed():
            return
        self.exit_write = self.monitor.cycle
        if not await self.wait_both_halted():
            return
        stopped = (self.lead.position, self.trail.position)
        self.fast_memory(False)
        self.window_checks(load, lead_resume, stopped)
        restores = [entry for entry in self.lead.restores if entry["kind"] == "rollback"]
        if not restores or restores[0]["count"] != load:
            self.errors.append(f"restored counts {[entry['count'] for entry in restores]}, the "
                               f"model's epoch of the fault starts at {load}")
        await self.split_phase()
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            self.errors.append(f"fault_o took {sorted(self.monitor.fault_values)}")
        if await self.read("CNT_ROLLBACK") != 1:
            self.errors.append("CNT_ROLLBACK is not 1 after one record fault")

    def window_checks(self, load, lead_resume, stopped):
        """Responses between the two resumes, and the stop counts."""
        log = self.responses
        trail_resume = log.fall_after(1, lead_resume)
        window = log.between(0, lead_resume, trail_resume or log.cycle)
        later = set(log.responses[1])
        missing = [(cycle, kind) for cycle, kind, raw in window
                   if (cycle + self.skew, kind, raw) not in later]
        first = {kind: next((entry[0] for entry in log.responses[0]
                             if entry[0] >= lead_resume and entry[1] == kind), None)
                 for kind in ("fetch", "data")}
        trail_data = next((entry[0] for entry in log.responses[1]
                           if trail_resume is not None and entry[0] >= trail_resume
                           and entry[1] == "data"), None)
        drain = log.rise_after(0, lead_resume)
        self.env.logger.info(
            f"RB-10 {self.part} skew {self.skew}: leading core resumed at {lead_resume}, trailing "
            f"at {trail_resume}, {len(window)} responses to the leading core between them, first "
            f"fetch beat to it at {first['fetch']}, first data at {first['data']} (trailing core "
            f"{trail_data}), MODE write at {self.mode_write}, exit halt at {drain}, cores stopped "
            f"at steps {stopped}, load at step {load}")
        if trail_resume is None or trail_resume - lead_resume != self.skew:
            self.errors.append(f"trailing core resumed at {trail_resume}, the leading core at "
                               f"{lead_resume}, SKEW is {self.skew}")
        if missing:
            self.errors.append(f"responses to the leading core at {missing[:4]} between the two "
                               f"resumes did not reach the trailing core {self.skew} cycles later")
        if stopped[0] != stopped[1]:
            self.errors.append(f"cores stopped for the exit at steps {stopped}, expected one "
                               f"retirement count")
        if self.part == "load":
            if stopped[0] <= load:
                self.errors.append(f"the load's data reached the leading core at {first['data']} "
                                   f"before the exit halt at {drain}, but it stopped at step "
                                   f"{stopped[0]} without completing the load of step {load}")
            if trail_data is None or first["data"] is None \
                    or trail_data != first["data"] + self.skew:
                self.errors.append(f"the load's data reached the leading core at {first['data']} "
                                   f"and the trailing core at {trail_data}, SKEW is {self.skew}")


@counterexample
class VerifyAtDetection(CounterexampleTest):
    """RB-11. A spurious fetch of the trailing core is injected KUN_OFFSET
    cycles after the leading core completes the last instruction of the
    model's epoch E, which holds stores and whose last store comes well
    before its end, so that E's CRC compare is the last part of its verify
    condition. The younger epoch is open. The restore must return to the
    start of E when E had not verified, or else to the start of the next
    epoch, and E's stores are then written exactly once. Each run writes
    its detection cycle and restored count to RB11_FILE, and the sweep over
    the offsets is checked by test_counterexamples.py."""

    program = "stores"
    latency = 10
    policy = {"DIST_MIN": 24, "DIST_MAX": 48, "STORE_THRESH": 48, "STORE_AGE": 400}

    def store_epoch(self):
        """The model's first epoch from 40% of the program on with a store at
        least STORE_LEAD steps before its end and a store in the epoch after
        it, and the epoch after it."""
        regs = PolicyRegs.from_writes(self.policy)
        model = PolicyModel(self.trace, regs, DEVICE_RANGES)
        model.finish()
        numbers = [store[0] for store in self.stores]
        closed = model.closed()
        for epoch, following in zip(closed, closed[1:]):
            if epoch.start < len(self.trace.steps) * 2 // 5:
                continue
            own = [step for step in numbers if epoch.start <= step < epoch.end]
            younger = [step for step in numbers if following.start <= step < following.end]
            if own and younger and epoch.end - 1 - own[-1] >= STORE_LEAD:
                return epoch, following
        return None, None

    async def body(self):
        dut = cocotb.top
        self.setup()
        self.responses = ResponseLog(dut)
        self.responses.start()
        offset = env_int("KUN_OFFSET", 6)
        epoch, following = self.store_epoch()
        if epoch is None:
            self.errors.append("no epoch of the model fits RB-11")
            return
        self.completed = None
        lead = self.lead
        clock = self.responses

        async def completion():
            while lead.count < epoch.end:
                await RisingEdge(dut.clk_i)
            self.completed = clock.cycle
        cocotb.start_soon(completion())
        self.fault = TransientFault(self.trail, lambda: clock.cycle)
        self.fault.spurious_fetch(lambda: self.completed is not None
                                  and clock.cycle >= self.completed + offset)
        own = [number for number, store in enumerate(self.stores)
               if epoch.start <= store[0] < epoch.end]
        self.env.logger.info(f"model epoch E [{epoch.start}, {epoch.end}) with stores {own}, "
                             f"next [{following.start}, {following.end}), fetch fault {offset} "
                             f"cycles after the leading core completes E")
        await self.start_lockstep()
        finished = await self.run_to_end()
        # A spurious fetch is no step of the program, so the step it fired
        # at does not bound the target. The rule below does.
        self.fault.fired_position = None
        await self.rollback_checks(finished)

        # Restore target against the rule
        restores = [entry["count"] for entry in lead.restores if entry["kind"] == "rollback"]
        fired = self.fault.fired_cycle
        rise = clock.rise_after(0, fired) if fired is not None else None
        detection = rise - 1 if rise is not None else None
        restored = restores[0] if restores else None
        record = {"offset": offset, "completed": self.completed, "fired": fired,
                  "detection": detection, "restored": restored, "start": epoch.start,
                  "end": epoch.end, "stores": own,
                  "verified": restored == epoch.end}
        if self.completed is not None and detection is not None:
            record["after"] = detection - self.completed
        self.env.logger.info(f"RB-11 {record}")
        folder = os.environ.get("KUN_RUN_DIR")
        if folder:
            Path(folder, RB11_FILE).write_text(json.dumps(record, indent=1) + "\n")
        if len(restores) != 1:
            self.errors.append(f"restored counts {restores}, expected one rollback")
        elif restored not in (epoch.start, epoch.end):
            self.errors.append(f"restored count {restored}: with E [{epoch.start}, {epoch.end}) the "
                               f"bottom epoch at detection, the oldest unverified epoch starts at "
                               f"{epoch.start} or, once E verified, at {epoch.end}")
        # No store of the target or a younger epoch reaches AXI before the
        # restore
        younger = [number for number, store in enumerate(self.stores)
                   if restored is not None and store[0] >= restored]
        aw = self.monitor.store_aw_cycles()
        rises = [cycle for cycle in self.monitor.halt_rises[0] if cycle > 1]
        falls = [cycle for cycle in self.monitor.halt_falls[0] if rises and cycle > rises[-1]]
        early = [(number, aw[number]) for number in younger
                 if falls and number < len(aw) and aw[number] < falls[0]]
        if early:
            self.errors.append(f"stores {early[:4]} (number, AW cycle) of the restored count "
                               f"{restored} on or after it reached AXI before the resume at "
                               f"cycle {falls[0]}")
        if fired is not None and self.completed is not None and fired < self.completed + offset:
            self.errors.append(f"fault fired at {fired}, before the aimed cycle "
                               f"{self.completed + offset}")


# -----------------------------------------------------------------------------
# Stores written after an escalation
# -----------------------------------------------------------------------------


@counterexample
class EscalationBacklog(CounterexampleTest):
    """Interface 5.7. Every B response of the backlog program's stores is
    held, so its burst fills the store buffer and the request queue, and
    the core keeps up to 14 retired stores. The register-only gap then
    closes two epochs without stores, and the spaced stores one epoch each,
    before the tail stops retirement. The hold is released once the core
    has waited HOLD_STALL cycles for its store queue, and the waiting
    stores are then presented one per cycle. The epochs of the spaced
    stores meet their verify condition one cycle after another but wait
    behind the two gap epochs.

    KUN_PART=fetch escalates in mode 1 by a spurious fetch of the trailing
    core KUN_OFFSET cycles after the release. KUN_PART=slverr escalates in
    mode 2 by an SLVERR on the held write that carries store SLVERR_STORE,
    whose B is kept back until KUN_OFFSET cycles after the release. Each run
    writes what it saw to BACKLOG_FILE, and test_counterexamples.py checks
    the sweep."""

    program = "backlog"
    mode = 1
    latency = 10

    def make_config(self):
        self.part = os.environ.get("KUN_PART", "fetch")
        if self.part == "slverr":
            self.mode = 2
        return super().make_config()
    policy = {"DIST_MIN": 16, "DIST_MAX": 32, "MARK1": 0xFFFF_FFFF, "MARK2": 0xFFFF_FFFF,
              "STORE_THRESH": 48, "STORE_AGE": 2048}

    def model_epochs(self):
        regs = PolicyRegs.from_writes(self.policy)
        model = PolicyModel(self.trace, regs, DEVICE_RANGES)
        model.finish()
        return model.closed()

    async def trail_counts(self, log):
        """The trailing core's retirement count at each change."""
        trail = self.trail
        self.counts = [(0, 0)]
        while True:
            await RisingEdge(cocotb.top.clk_i)
            if trail.count != self.counts[-1][1]:
                self.counts.append((log.cycle, trail.count))

    def reached(self, count):
        return next((cycle for cycle, value in self.counts if value >= count), None)

    async def body(self):
        dut = cocotb.top
        self.setup()
        log = ResponseLog(dut)
        log.start()
        cocotb.start_soon(self.trail_counts(log))
        offset = env_int("KUN_OFFSET", 0)
        epochs = self.model_epochs()
        port = self.env.sets[0].data
        hold = WriteHold(port)
        hold.hold(-1)
        self.released = None
        self.fault = TransientFault(self.trail, lambda: log.cycle)
        if self.part == "fetch":
            self.fault.spurious_fetch(lambda: self.released is not None
                                      and log.cycle >= self.released + offset)
        else:
            self.failing = self.stores[SLVERR_STORE][1] & ~7
            self.env.sets[0].image.fail_next_write(self.stores[SLVERR_STORE][1])
            port.b_gate[self.failing] = None
        await self.start_lockstep()
        lead = self.lead
        if not await self.until(lambda: lead.stalls["store_queue"] > HOLD_STALL, RUN_CYCLES,
                                "the leading core waiting for its store queue"):
            hold.release()
            return
        self.released = log.cycle
        if self.part == "slverr":
            # The gate starts the B of the failing write in its cycle once
            # that write heads the queue, so the handshake lands one later.
            # The writes behind it wait, as AXI orders the B of one ID.
            port.b_gate[self.failing] = port.cycle + offset - 1
        self.released_at_port = port.cycle
        hold.release()
        if not await self.until(lambda: self.monitor.escalation.cycle is not None, EVENT_CYCLES,
                                "the escalation", healthy=False):
            return
        await ClockCycles(dut.clk_i, 500)
        await self.wait_idle()
        await self.backlog_checks(log, epochs, offset)

    async def backlog_checks(self, log, epochs, offset):
        """The stores written form whole epochs of the model, in order and
        once, and every written store's epoch and every older one met the
        verify condition no later than the cycle after detection, as far as
        the ports show it."""
        beats = store_beats(self.env.sets[0].image.write_log)
        if self.part == "fetch":
            fired = self.fault.fired_cycle
            cause = ERR_REQ_FETCH
        else:
            # The store buffer merges stores into bursts, and the whole burst
            # that carries store SLVERR_STORE is answered SLVERR
            failed = [number for number, beat in enumerate(beats) if beat[3] == RESP_SLVERR]
            fired = self.released
            cause = ERR_BUS_WRITE
            if SLVERR_STORE not in failed or failed != list(range(failed[0], failed[-1] + 1)):
                self.errors.append(f"store writes {failed} answered SLVERR, expected one burst "
                                   f"with store {SLVERR_STORE}")
            answered = self.env.sets[0].data.b_cycles.get(self.failing)
            if answered is not None:
                answered -= self.released_at_port
            if answered != offset:
                self.errors.append(f"the SLVERR B handshake came {answered} cycles after the "
                                   f"release, aimed at {offset}")
        rise = log.rise_after(0, fired) if fired is not None else None
        if rise is None:
            self.errors.append("no escalation halt after the fault")
            return
        detection = rise - 1
        last = detection + 1
        info = await self.read("ERR_INFO")
        if info & 0x8000_000F != ERR_INFO_VALID | cause:
            self.errors.append(f"ERR_INFO {info:#010x}, expected cause {cause}")
        if await self.read("CNT_ROLLBACK"):
            self.errors.append("CNT_ROLLBACK is not 0 after an escalation")
        errors, written = compare_stream([store[1:] for store in self.stores],
                                         [beat[:3] for beat in beats], "set 0 stores")
        self.errors += errors

        # Whole epochs
        steps = [store[0] for store in self.stores]
        ends = {}
        for index, epoch in enumerate(epochs):
            count = sum(1 for step in steps if step < epoch.end)
            ends.setdefault(count, index)
        youngest = ends.get(written)
        if youngest is None:
            self.errors.append(f"{written} stores written, which ends inside an epoch of the model "
                               f"(whole epochs end after {sorted(ends)[:40]} stores)")

        # Verify condition by the cycle after detection
        late = []
        presented, taken = ([cycle for cycle, op in log.taken[core] if op == kt.DOP_STORE]
                            for core in (1, 0))
        if youngest is not None and written:
            epoch = epochs[youngest]
            completed = self.reached(epoch.end)
            trail_cycle = presented[written - 1] if len(presented) >= written else None
            lead_cycle = taken[written - 1] if len(taken) >= written else None
            for what, cycle in (("the trailing core completed", completed),
                                ("the trailing core presented the last store of", trail_cycle),
                                ("the leading core's port took the last store of", lead_cycle)):
                if cycle is None or cycle > last:
                    late.append(f"{what} epoch {youngest} [{epoch.start}, {epoch.end}) at "
                                f"{cycle}, after cycle {last}")
        self.errors += [f"{written} stores written, but {text}" for text in late]
        record = {"offset": offset, "released": self.released, "fired": fired,
                  "detection": detection, "written": written, "youngest": youngest,
                  "store_of": [next((index for index, epoch in enumerate(epochs)
                                     if epoch.start <= step < epoch.end), None)
                               for step in steps],
                  "presented": len([cycle for cycle in presented if cycle <= last]),
                  "trail_stores": {number: cycle - self.released
                                   for number, cycle in enumerate(presented)
                                   if cycle >= self.released}}
        self.env.logger.info(f"BACKLOG {record}")
        folder = os.environ.get("KUN_RUN_DIR")
        if folder:
            Path(folder, BACKLOG_FILE).write_text(json.dumps(record, indent=1) + "\n")


# -----------------------------------------------------------------------------
# Store gate counterexamples
# -----------------------------------------------------------------------------


@counterexample
class KillInflight(CounterexampleTest):
    """SG-1. A mismatch in the cycle in which the trailing core presents
    the last store of the bottom epoch. The epoch must not commit."""

    program = "stores"
    policy = {"DIST_MIN": 1, "DIST_MAX": 1}

    async def body(self):
        self.setup()
        store = next(entry[0] for entry in self.stores
                     if entry[0] >= len(self.trace.steps) // 3)
        trail = self.trail
        self.inject(trail).spurious_fetch(
            lambda: trail.dreq is not None and trail.base + trail.dreq_step == store)
        await self.start_lockstep()
        finished = await self.run_to_end()
        await self.rollback_checks(finished, target_limit=store)


@counterexample
class VerifiedBit(CounterexampleTest):
    """SG-2. A verified store held on AXI by a slow B response, a rollback,
    boundaries after every instruction, then an SLVERR. The held store is
    written exactly once, the drain stays in order, and the fault pair
    rises only at the write error."""

    program = "stores"
    policy = {"DIST_MIN": 1, "DIST_MAX": 1}

    async def body(self):
        dut = cocotb.top
        self.setup()
        data = self.env.sets[0].data
        image = self.env.sets[0].image
        held = len(self.stores) // 3
        failing = held + 6
        addr = self.stores[failing][1]
        earlier = sum(1 for store in self.stores[:failing] if store[1] & ~7 == addr & ~7)
        image.fail_next_write(addr, skip=earlier)
        aw = self.monitor.store_aw_cycles
        self.inject(self.trail).spurious_fetch(lambda: len(aw()) > held)
        await self.start_lockstep()
        if not await self.until(lambda: len(self.watch.presented[0]) >= held, RUN_CYCLES,
                                f"store {held} presented"):
            return
        data.latency = HELD_LATENCY
        if not await self.until(lambda: self.fault.fired_cycle is not None, EVENT_CYCLES,
                                f"store {held} on AXI"):
            return
        fired = self.fault.fired_cycle
        await ClockCycles(dut.clk_i, 200)
        data.latency = self.latency
        if not await self.until(lambda: self.monitor.escalation.cycle is not None, RUN_CYCLES,
                                "the escalation after the write error", healthy=False):
            return
        await ClockCycles(dut.clk_i, 1000)
        await self.wait_idle()

        # Rollback first, escalation at the write error
        errors = self.errors
        beats = store_beats(image.write_log)
        failed = [number for number, beat in enumerate(beats) if beat[3] == RESP_SLVERR]
        if not any(halt.halt_cycle >= fired and halt.first_write_cycle is not None
                   for halt in self.watch.halts):
            errors.append("no rollback after the fetch mismatch")
        if not failed:
            errors.append("no store write was answered SLVERR")
        status = await self.read("STATUS")
        if not status & STATUS_ESCALATED or not status & STATUS_BUS_ERR:
            errors.append(f"STATUS {status:#x}, expected ESCALATED and BUS_ERR")
        if await self.read("CNT_ESCALATE") != 1:
            errors.append("CNT_ESCALATE is not 1")
        errors += self.stream_errors(beats, held + 1)
        errors += self.watch.gate_errors(self.monitor.store_aw_cycles())

    def stream_errors(self, beats, least):
        expected = [store[1:] for store in self.stores]
        observed = [beat[:3] for beat in beats]
        errors, length = compare_stream(expected, observed, "set 0 stores")
        if length < least:
            errors.append(f"{length} stores written, the first {least} were verified")
        return errors


@counterexample
class StoreThreshold(CounterexampleTest):
    """SG-3. A store-heavy program with the store threshold at 48, the
    largest skew and slow write responses. Threshold boundaries close the
    epochs, the stores drain and dreq_ready_o is never held low for long."""

    program = "stores"
    latency = 100
    stall = 0.5
    policy = {"DIST_MIN": 1024, "DIST_MAX": 1024, "STORE_THRESH": 48, "STORE_AGE": 2048}

    async def body(self):
        self.setup()
        self.longest = 0
        cocotb.start_soon(self.ready_watch())
        await self.start_lockstep()
        finished = await self.run_to_end()
        self.errors += self.image_errors(self.trace, self.env.cores[0].segments,
                                         self.env.sets[0].image, full=finished)
        self.errors += await self.register_errors()
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            self.errors.append(f"fault_o took {sorted(self.monitor.fault_values)}")
        epochs = await self.read("CNT_EPOCHS")
        least = -(-len(self.stores) // 48)
        self.env.logger.info(f"CNT_EPOCHS {epochs}, longest dreq_ready low {self.longest} cycles")
        if epochs < least:
            self.errors.append(f"CNT_EPOCHS {epochs} for {len(self.stores)} stores with a "
                               f"threshold of 48")
        if self.longest > READY_LOW_CYCLES:
            self.errors.append(f"dreq_ready_o held a store for {self.longest} cycles")

    async def ready_watch(self):
        dut = cocotb.top
        run = 0
        while True:
            await RisingEdge(dut.clk_i)
            if int(dut.core0_dreq_valid_i.value) and not int(dut.core0_dreq_ready_o.value):
                run += 1
                self.longest = max(self.longest, run)
            else:
                run = 0


@counterexample
class ThresholdStall(CounterexampleTest):
    """SG-4. A store threshold of 1 with slots scarce, so stores meet a
    threshold boundary waiting for a slot (KUN_PART=slot), and a mismatch
    in the cycle the trailing core presents a store in mode 1
    (KUN_PART=mismatch). A store that retires while the threshold boundary
    waits joins the open epoch, so an epoch can hold up to St + 16 stores
    (Store Gating). The hold must still stall the data port, and the port
    never holds more than 66 stores without a B response."""

    program = "stores"
    latency = 100
    threshold = 1
    policy = {"DIST_MIN": 1024, "DIST_MAX": 1024, "STORE_THRESH": threshold, "STORE_AGE": 512}

    def make_config(self):
        self.part = os.environ.get("KUN_PART", "slot")
        if self.part == "mismatch":
            self.mode = 1
        return super().make_config()

    async def body(self):
        self.setup()
        if self.part == "slot":
            await self.slot_part()
        else:
            await self.mismatch_part()

    async def slot_part(self):
        depth = StoreDepth(cocotb.top)
        depth.start()
        await self.start_lockstep()
        finished = await self.run_to_end()
        self.errors += self.image_errors(self.trace, self.env.cores[0].segments,
                                         self.env.sets[0].image, full=finished)
        self.errors += await self.register_errors()
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            self.errors.append(f"fault_o took {sorted(self.monitor.fault_values)}")
        epochs = await self.read("CNT_EPOCHS")
        held = await self.read("CNT_STALL2")
        least = -(-len(self.stores) // (self.threshold + EPOCH_STORE_MARGIN))
        self.env.logger.info(f"CNT_EPOCHS {epochs} for {len(self.stores)} stores, CNT_STALL2 "
                             f"{held}, at most {depth.deepest} stores without a B response")
        if finished and epochs < least:
            self.errors.append(f"CNT_EPOCHS {epochs} for {len(self.stores)} stores: an epoch held "
                               f"more than {self.threshold + EPOCH_STORE_MARGIN} stores")
        if not held:
            self.errors.append("CNT_STALL2 0: the store-threshold hold never stalled the port")
        if depth.deepest > StoreDepth.LIMIT:
            self.errors.append(f"{depth.deepest} stores taken without a B response, the limit is "
                               f"{StoreDepth.LIMIT}")

    async def mismatch_part(self):
        store = next(entry[0] for entry in self.stores
                     if entry[0] >= len(self.trace.steps) // 3)
        number = next(n for n, entry in enumerate(self.stores) if entry[0] == store)
        trail = self.trail
        self.inject(trail).spurious_fetch(
            lambda: trail.dreq is not None and trail.base + trail.dreq_step == store)
        await self.start_lockstep()
        if not await self.until(lambda: self.monitor.escalation.cycle is not None, RUN_CYCLES,
                                "the escalation", healthy=False):
            return
        self.fault_fired()
        escalation = self.monitor.escalation.cycle
        await ClockCycles(cocotb.top.clk_i, 1000)
        await self.wait_idle()

        # The mismatch came with store number, so no younger store can have
        # compared equal. Store number itself may drain if its epoch's CRC
        # pair compared by the detection cycle (Detection and Escalation).
        info = await self.read("ERR_INFO")
        want = ERR_INFO_VALID | ERR_REQ_FETCH | FLD_FETCH_VLD << 4
        if info & 0x8000_00FF != want:
            self.errors.append(f"ERR_INFO {info:#010x}, expected cause {ERR_REQ_FETCH} field "
                               f"{FLD_FETCH_VLD}")
        observed = axi_store_beats(self.env.sets[0].image.write_log)
        errors, written = compare_stream([entry[1:] for entry in self.stores], observed,
                                         "set 0 stores")
        self.errors += errors
        trail_cycles = [entry[0] for entry in self.monitor.stores[1]]
        presented = sum(1 for cycle in trail_cycles if cycle < escalation)
        self.env.logger.info(f"{written} stores written, fault with store {number}, trailing "
                             f"core presented {presented} before the escalation")
        if written > min(number + 1, presented):
            self.errors.append(f"{written} stores written, but store {number} came with the "
                               f"mismatch and the trailing core presented {presented}")


@counterexample
class SquashWait(CounterexampleTest):
    """SG-5. An AMO's exclusive read is issued only once every older epoch
    has verified, which the ports show. The store writes after the last
    store to the AMO's word are held on B, so verified stores wait in the
    buffer, and at the AMO's read the oldest held write is answered SLVERR.
    Every store older than the AMO is verified and must be written, and no
    store the trailing core had not presented may be."""

    program = "atomics"
    policy = {"DIST_MIN": 1024, "DIST_MAX": 1024, "STORE_THRESH": 3, "STORE_AGE": 512}

    async def body(self):
        dut = cocotb.top
        self.setup()
        image = self.env.sets[0].image
        port = self.env.sets[0].data
        hold = WriteHold(port)
        amos = [step for step in self.trace.steps
                if step.access is not None and step.trap is None and step.access.op == kt.DOP_AMO
                and not step.access.rl]
        amo = amos[0]
        word = amo.access.addr & ~7
        older = [n for n, store in enumerate(self.stores) if store[0] < amo.index]
        last = max(n for n in older if self.stores[n][1] & ~7 == word)
        await self.start_lockstep()

        # Hold the writes after the AMO's own word is written
        if not await self.until(lambda: hold.beats > last, RUN_CYCLES,
                                f"the write of store {last} to the AMO's word"):
            return
        hold.hold(last)
        reads = self.watch.atomic_reads
        if not await self.until(lambda: reads, RUN_CYCLES,
                                f"the exclusive read of the AMO of step {amo.index}"):
            return
        held = hold.held()
        waiting = len(older) - hold.beats
        if not held:
            self.errors.append("no store write was held at the AMO's read")
            hold.release()
            return
        first = held[0]
        skip = sum(1 for write in port.b_queue
                   if write is not first and port.b_queue.index(write) < port.b_queue.index(first)
                   and write.addr & ~7 == first.addr & ~7)
        image.fail_next_write(first.addr, skip=skip)
        hold.release()
        self.env.logger.info(f"AMO read at cycle {reads[0][0]}, {len(held)} writes held, "
                             f"{waiting} stores older than the AMO not yet on AXI, SLVERR on "
                             f"store {first.first_beat}")
        if waiting < 1:
            self.errors.append("every store older than the AMO was on AXI at its read, so no "
                               "verified store waited in the buffer")
        if not await self.until(lambda: self.monitor.escalation.cycle is not None, EVENT_CYCLES,
                                "the escalation after the write error", healthy=False):
            return
        escalation = self.monitor.escalation.cycle
        await ClockCycles(dut.clk_i, 1000)
        await self.wait_idle()

        info = await self.read("ERR_INFO")
        status = await self.read("STATUS")
        if info & 0xF != ERR_BUS_WRITE:
            self.errors.append(f"ERR_INFO {info:#010x}, expected cause {ERR_BUS_WRITE}")
        if not status & STATUS_ESCALATED or not status & STATUS_BUS_ERR:
            self.errors.append(f"STATUS {status:#x}, expected ESCALATED and BUS_ERR")
        if int(dut.fault_o.value) != FAULT_ESCALATED:
            self.errors.append(f"fault_o {dut.fault_o.value}, expected 10")
        beats = store_beats(image.write_log)
        errors, length = compare_stream([store[1:] for store in self.stores],
                                        [beat[:3] for beat in beats], "set 0 stores")
        self.errors += errors
        presented = sum(1 for entry in self.monitor.stores[1] if entry[0] < escalation)
        self.env.logger.info(f"{length} stores written, {len(older)} older than the AMO, the "
                             f"trailing core presented {presented} before the escalation")
        if length < len(older):
            self.errors.append(f"{length} stores written, but the {len(older)} stores older than "
                               f"the AMO were verified at its read")
        if length > presented:
            self.errors.append(f"{length} stores written, the trailing core presented only "
                               f"{presented} before the escalation")
        kept = [beat[:3] for beat in beats if beat[3] != RESP_SLVERR]
        self.errors += kept_memory_errors(self.trace, self.env.cores[0].segments, image, kept)
