# =============================================================================
# cocotb_rollback_corners.py
# Rollback corner cases, retries and resets in mode 2
# =============================================================================

import os

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from cocotb_counterexamples import (EVENT_CYCLES, RUN_CYCLES, SLOW_LATENCY, CounterexampleTest,
                                    device_loads, store_beats)
from cocotb_errors import (AXI_READY_OUTPUTS, ERR_INFO_CHECKED, READY_OUTPUTS, RESET_REGISTERS,
                           SRC_SEQUENCER, InterruptAtBoundary, IrqWatch)
from cocotb_lockstep import IDLE_CYCLES, drop_abandoned_responses, env_int
from cocotb_reset import release_reset_checked, reset_violations
from dv.tb import kun_types as kt
from dv.tb.axi_mem import DEVICE_BASE, DEVICE_SIZE
from dv.tb.counterexamples import (RollbackWatch, TransientFault, WriteHold,
                                   kept_memory_errors)
from dv.tb.env import CLOCK_PERIOD_PS, PROGRAM_DIR, TbConfig, assert_reset, run_seed
from dv.tb.lockstep import (FLD_FETCH_VLD, RESTORE_DRAIN, RESTORE_HALT, LockstepMonitor,
                            axi_store_beats, compare_stream, drain_steps, plain_stores)
from dv.tb.ref_model import (CTRL_ERR_CLR, ERR_BUS_WRITE, ERR_INFO_VALID, FAULT_ESCALATED,
                             FAULT_HEALTHY, REG_BY_NAME, RESP_SLVERR, STATUS_BUS_ERR,
                             STATUS_ESCALATED, STATUS_MODE)
from dv.tb.rollback import RollbackMonitor
from dv.tb.rollback_corners import BANK_RETENTION, BankPoll, RepeatedFault, flip_undo_words
from dv.tb.spike_trace import build_program, load_elf

DEVICE_RANGES = [(DEVICE_BASE, DEVICE_BASE + DEVICE_SIZE - 1)]
MODE_ROLLBACK = 2
TEST_CYCLES = 400_000

# Causes and counters of the error log
ERR_UNDO_ECC = 8
ERR_ACK_TIMEOUT = 11
ERR_RETRY_LIMIT = 12
ERR_INFO_CAUSE = 0x8000_000F

# Stimulus limits
IRQ_DELIVERY_CYCLES = 200
PROGRESS_EPOCHS = 2
RESTORE_WRITES_BEFORE_RESET = 10
RESET_CYCLES = 8
SLOW_LEAD_STEPS = 8
REPEAT_DELAY = 2

# The halt step is reset this many cycles after halt_req rises, when an
# escalation would already show on the fault pair and no core has
# acknowledged yet
HALT_RESET_DELAY = 3
SETTLE_CYCLES = 1_000
RESET_STEPS = ("halt", "quiesce", "restore", "invalidate", "resume")
ACK_TIMEOUT = 100


def corner(cls):
    """Registers a test with a simulation-time watchdog of TEST_CYCLES."""
    return pyuvm.test(timeout_time=TEST_CYCLES * CLOCK_PERIOD_PS, timeout_unit="ps")(cls)


def stores_before(stores, step):
    return sum(1 for store in stores if store[0] < step)


# -----------------------------------------------------------------------------
# Base test
# -----------------------------------------------------------------------------


class CornerTest(CounterexampleTest):
    """Mode 2 from START, with the checks after a recovered run and after
    an escalation."""

    program = "stores"

    async def until(self, condition, limit, what, healthy=True):
        if await super().until(condition, limit, what, healthy):
            return True
        self.errors += await self.state_dump()
        self.errors += self.watch.rollback_summary()
        return False

    def halt_after(self, cycle):
        """The first halt of the leading core at or after cycle, or None."""
        return next((halt for halt in self.watch.halts[1:] if halt.halt_cycle >= cycle), None)

    async def wait_halt(self, cycle, what, healthy=True):
        if not await self.until(lambda: self.halt_after(cycle) is not None, EVENT_CYCLES, what,
                                healthy=healthy):
            return None
        return self.halt_after(cycle)

    async def wait_resume(self, halt):
        return await self.until(lambda: halt.resume_cycle is not None, EVENT_CYCLES,
                                f"the resume after the halt at cycle {halt.halt_cycle}")

    async def clear_errors(self):
        """ERR_CLR, so that ERR_INFO logs the next error. ERR_INFO keeps the
        first error reported, which after a rollback is its mismatch."""
        await self.write("CTRL", CTRL_ERR_CLR)

    def fired(self, faults):
        cycles = []
        for number, fault in enumerate(faults):
            if fault.fired_cycle is None:
                self.errors.append(f"fault {number} was never injected")
            else:
                self.env.logger.info(f"fault {number}: {fault.description} at cycle "
                                     f"{fault.fired_cycle}")
                cycles.append(fault.fired_cycle)
        return cycles

    async def recovery_checks(self, finished, faults, rollbacks, target_limit=None):
        """Every fault recovered with the number of rollbacks given, fault
        pair 01 throughout, and the program's memory image, store stream,
        device reads and load values as Spike gives them."""
        for line in self.watch.rollback_summary():
            self.env.logger.info(line)
        self.watch.resolve_positions()
        cycles = self.fired(faults)
        made = [halt for halt in self.watch.rollbacks if cycles and halt.halt_cycle >= min(cycles)]
        if len(made) != rollbacks:
            self.errors.append(f"{len(made)} restores after the faults, expected {rollbacks}")
        for halt in made:
            if halt.resume_cycle is None:
                self.errors.append(f"the rollback halted at cycle {halt.halt_cycle} never resumed")
        if target_limit is not None and made and made[0].position is not None \
                and made[0].position > target_limit:
            self.errors.append(f"the first rollback resumed at step {made[0].position}, after "
                               f"step {target_limit}, which its target must hold")
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            self.errors.append(f"fault_o took {sorted(self.monitor.fault_values)}, expected 01 "
                               f"only")
        values = {name: await self.read(name)
                  for name in ("STATUS", "ERR_INFO", "CNT_ROLLBACK", "CNT_MISMATCH",
                               "CNT_ESCALATE")}
        self.env.logger.info(", ".join(f"{name} {value:#x}" for name, value in values.items()))
        if values["CNT_ROLLBACK"] != rollbacks:
            self.errors.append(f"CNT_ROLLBACK {values['CNT_ROLLBACK']}, expected {rollbacks}")
        if values["CNT_MISMATCH"] < len(faults):
            self.errors.append(f"CNT_MISMATCH {values['CNT_MISMATCH']} after {len(faults)} "
                               f"faults")
        if values["CNT_ESCALATE"] or values["STATUS"] & STATUS_ESCALATED:
            self.errors.append(f"CNT_ESCALATE {values['CNT_ESCALATE']} STATUS "
                               f"{values['STATUS']:#x} after recovered faults")
        if values["STATUS"] & STATUS_MODE != MODE_ROLLBACK:
            self.errors.append(f"STATUS {values['STATUS']:#x}, expected mode 2")
        if not finished:
            self.errors.append("the program did not finish")
        found = self.image_errors(self.trace, self.env.cores[0].segments,
                                  self.env.sets[0].image, full=finished)
        self.errors += found
        self.store_timeline(found)

    async def escalation_checks(self, cause, lower, upper, rollbacks=None):
        """Fault pair 10 held with the cause in ERR_INFO, both cores held
        halted without drain and never resumed, the stores on AXI a prefix
        of the program's of lower to upper stores, memory from the writes
        that were kept, and no device read beyond Spike's."""
        dut = cocotb.top
        escalation = self.monitor.escalation.cycle
        values = {name: await self.read(name)
                  for name in ("STATUS", "ERR_INFO", "ERR_COUNT", "CNT_ROLLBACK", "CNT_ESCALATE",
                               "CNT_MISMATCH")}
        self.env.logger.info(f"fault pair 10 at cycle {escalation}: " + ", ".join(
            f"{name} {value:#x}" for name, value in values.items()))
        if cause is not None and values["ERR_INFO"] & ERR_INFO_CAUSE != ERR_INFO_VALID | cause:
            self.errors.append(f"ERR_INFO {values['ERR_INFO']:#010x}, expected cause {cause}")
        if not values["STATUS"] & STATUS_ESCALATED:
            self.errors.append(f"STATUS {values['STATUS']:#x} without ESCALATED")
        if values["CNT_ESCALATE"] != 1:
            self.errors.append(f"CNT_ESCALATE {values['CNT_ESCALATE']}, expected 1")
        if rollbacks is not None and values["CNT_ROLLBACK"] != rollbacks:
            self.errors.append(f"CNT_ROLLBACK {values['CNT_ROLLBACK']}, expected {rollbacks}")
        if int(dut.fault_o.value) != FAULT_ESCALATED:
            self.errors.append(f"fault_o {dut.fault_o.value} at the end, expected 10")

        # Both cores halted for good
        self.errors += self.monitor.escalation.halt_drops
        for core in range(2):
            restore = int(getattr(dut, f"core{core}_restore_o").value)
            if not restore >> RESTORE_HALT & 1 or restore >> RESTORE_DRAIN & 1:
                self.errors.append(f"core{core} restore_o halt_req {restore >> RESTORE_HALT & 1} "
                                   f"halt_drain {restore >> RESTORE_DRAIN & 1} at the end, "
                                   f"expected 1 and 0")
        late = [halt.resume_cycle for halt in self.watch.halts[1:]
                if halt.resume_cycle is not None and halt.resume_cycle > escalation]
        if late:
            self.errors.append(f"core0 resumed at cycles {late} after the escalation")

        # Stores and memory
        image = self.env.sets[0].image
        beats = store_beats(image.write_log)
        errors, length = compare_stream([store[1:] for store in self.stores],
                                        [beat[:3] for beat in beats], "set 0 stores")
        self.errors += errors
        self.env.logger.info(f"{length} stores on AXI after the escalation, expected {lower} to "
                             f"{upper}")
        if length < lower:
            self.errors.append(f"{length} stores written, but the first {lower} were verified")
        if length > upper:
            self.errors.append(f"{length} stores written, but only {upper} can have verified")
        kept = [beat[:3] for beat in beats if beat[3] != RESP_SLVERR]
        self.errors += kept_memory_errors(self.trace, self.env.cores[0].segments, image, kept)
        spike = self.trace.device_reads()
        extra = {addr: count for addr, count in image.device.read_counts.items()
                 if count > spike.get(addr, 0)}
        if extra:
            self.errors.append(f"device read more often than in Spike: {extra}")
        return values

    async def wait_escalation(self, what, limit=EVENT_CYCLES):
        dut = cocotb.top
        if not await self.until(lambda: self.monitor.escalation.cycle is not None, limit, what,
                                healthy=False):
            return False
        await ClockCycles(dut.clk_i, SETTLE_CYCLES)
        await self.wait_idle()
        return True


# -----------------------------------------------------------------------------
# Mismatch while verified stores drain, then a write error
# -----------------------------------------------------------------------------


@corner
class MismatchDrainWriteError(CornerTest):
    """Verified stores are on AXI with their B responses held when a data
    mismatch starts a rollback. In the rollback's halt the oldest held write
    is answered SLVERR, which escalates and ends the rollback (Rollback and
    Escalation). The verified stores are written once each and in order,
    and no store of the mismatching epoch or later is written."""

    async def body(self):
        dut = cocotb.top
        self.setup()
        port = self.env.sets[0].data
        image = self.env.sets[0].image
        hold = WriteHold(port)
        self.slverr_cycle = None
        cocotb.start_soon(self.watch_slverr())
        await self.start_lockstep()
        third = len(self.trace.steps) // 3
        if not await self.until(lambda: self.lead.position >= third, RUN_CYCLES,
                                f"core0 at step {third}"):
            return
        hold.hold(hold.beats - 1)
        if not await self.until(lambda: len(hold.held()) >= 2, EVENT_CYCLES,
                                "two store writes held on B"):
            return

        # Data mismatch on a store the trailing core has not presented yet
        number = len(self.monitor.stores[1]) + 2
        if number >= len(self.stores):
            self.errors.append("no store left for the mismatch")
            return
        self.inject(self.trail).dreq_field(self.stores[number][0], "data", 1)
        if not await self.until(lambda: self.fault.fired_cycle is not None, EVENT_CYCLES,
                                f"the mismatch on store {number}"):
            return
        fired = self.fault.fired_cycle
        on_axi = hold.beats
        halt = await self.wait_halt(fired, "the rollback halt", healthy=False)
        if halt is None:
            return

        # Write error on the oldest held write, in the halt
        await self.clear_errors()
        held = hold.held()
        first = held[0]
        queue = list(port.b_queue)
        skip = sum(1 for write in queue[:queue.index(first)]
                   if write.addr & ~7 == first.addr & ~7)
        image.fail_next_write(first.addr, skip=skip)
        hold.release()
        self.env.logger.info(f"mismatch on store {number} at cycle {fired}, halt at cycle "
                             f"{halt.halt_cycle}, {len(held)} writes held, SLVERR on the write "
                             f"of store {first.first_beat}")
        if not await self.wait_escalation("the escalation after the write error"):
            return
        if self.slverr_cycle is None:
            self.errors.append("no write was answered SLVERR")
        elif halt.resume_cycle is not None and halt.resume_cycle < self.slverr_cycle:
            self.errors.append(f"the SLVERR came at cycle {self.slverr_cycle}, after the resume "
                               f"at cycle {halt.resume_cycle}, not during the rollback")
        elif halt.resume_cycle is not None:
            self.errors.append(f"core0 resumed at cycle {halt.resume_cycle} after the write error "
                               f"at cycle {self.slverr_cycle}, which must end the rollback")
        if self.monitor.escalation.cycle < (self.slverr_cycle or 0):
            self.errors.append(f"fault pair rose at cycle {self.monitor.escalation.cycle}, before "
                               f"the write error")
        values = await self.escalation_checks(ERR_BUS_WRITE, on_axi, number, rollbacks=1)
        if not values["STATUS"] & STATUS_BUS_ERR:
            self.errors.append(f"STATUS {values['STATUS']:#x} without BUS_ERR")
        address = await self.read("BUS_ERR_ADDR_LO") | (await self.read("BUS_ERR_ADDR_HI")
                                                        & 0xFF) << 32
        if address != first.addr:
            self.errors.append(f"BUS_ERR_ADDR {address:#x}, expected the AWADDR {first.addr:#x}")

    async def watch_slverr(self):
        dut = cocotb.top
        while self.slverr_cycle is None:
            await RisingEdge(dut.clk_i)
            if int(dut.m0d_axi_bvalid_i.value) and int(dut.m0d_axi_bready_o.value) \
                    and int(dut.m0d_axi_bresp_i.value) == RESP_SLVERR:
                self.slverr_cycle = self.monitor.cycle


# -----------------------------------------------------------------------------
# Fault in an epoch that holds a device read
# -----------------------------------------------------------------------------


@corner
class DeviceReadReplay(CornerTest):
    """A CRC fault in the leading core's record of a device load, after
    the read completed, and the timer interrupt raised during the restore
    writes. The device load's epoch is the target, the load is answered
    from the replay buffer with Spike's value and no second read, and
    irq_o[3:0] of each core stays 0 from its resume until its replayed load
    completes, then shows the interrupt."""

    program = "device"

    async def body(self):
        dut = cocotb.top
        self.setup()
        loads = device_loads(self.trace)
        load = loads[len(loads) // 2]
        self.inject(self.lead).record_flip(load)
        dut.irq0_i.value = 0
        self.irq_errors = []
        await self.start_lockstep()
        cocotb.start_soon(self.interrupt(load))
        finished = await self.run_to_end()
        await self.recovery_checks(finished, [self.fault], 1, target_limit=load)
        rollbacks = self.watch.rollbacks
        self.watch.resolve_positions()
        if rollbacks and rollbacks[-1].position != load:
            self.errors.append(f"the rollback resumed at step {rollbacks[-1].position}, but the "
                               f"device load of step {load} opens its own epoch")
        replays = await self.read("CNT_REPLAY")
        if replays != 1:
            self.errors.append(f"CNT_REPLAY {replays}, expected 1 for the device load")
        addr = self.trace.steps[load].access.addr
        reads = [entry for entry in self.watch.atomic_reads if entry[1] == addr]
        expected = sum(1 for index in loads if self.trace.steps[index].access.addr == addr)
        if len(reads) != expected:
            self.errors.append(f"{len(reads)} device reads of {addr:#x}, Spike makes {expected}")
        self.errors += self.irq_errors

    async def interrupt(self, load):
        dut = cocotb.top
        if not await self.until(lambda: self.fault.fired_cycle is not None, RUN_CYCLES,
                                "the CRC fault"):
            return
        halt = await self.wait_halt(self.fault.fired_cycle, "the rollback halt")
        if halt is None:
            return
        if not await self.until(lambda: halt.first_write_cycle is not None, EVENT_CYCLES,
                                "the restore writes"):
            return
        dut.irq0_i.value = 0b010
        models = (self.lead, self.trail)
        irq = [dut.core0_irq_o, dut.core1_irq_o]
        restore = [dut.core0_restore_o, dut.core1_restore_o]
        resumed = [False, False]
        delivered = [None, None]
        for _ in range(EVENT_CYCLES):
            await RisingEdge(dut.clk_i)
            for core, model in enumerate(models):
                if not int(restore[core].value) >> RESTORE_HALT & 1:
                    resumed[core] = True
                if not resumed[core] or delivered[core] is not None:
                    continue
                value = int(irq[core].value) & 0xF
                if model.position <= load:
                    if value and len(self.irq_errors) < 4:
                        self.irq_errors.append(f"cycle {self.now()}: core{core}_irq_o {value:#x} "
                                               f"before the replayed device load of step {load} "
                                               f"completed")
                    continue
                if value & 0b010:
                    delivered[core] = self.now()
            if all(resumed) and all(model.position > load for model in models):
                break
        for _ in range(IRQ_DELIVERY_CYCLES):
            if None not in delivered:
                break
            await RisingEdge(dut.clk_i)
            for core in range(2):
                if delivered[core] is None and int(irq[core].value) & 0b010:
                    delivered[core] = self.now()
        for core in range(2):
            if delivered[core] is None:
                self.irq_errors.append(f"core{core}_irq_o[1] not raised within "
                                       f"{IRQ_DELIVERY_CYCLES} cycles of the replayed load")
        dut.irq0_i.value = 0


# -----------------------------------------------------------------------------
# ECC error in an undo bank during the restore
# -----------------------------------------------------------------------------


@corner
class UndoEcc(CornerTest):
    """A fetch mismatch a third into the program, and in the rollback's
    halt every undo word of every bank takes a single error
    (KUN_PART=single) or a double error (KUN_PART=double). A single error
    is corrected, counted in CNT_ECC and not logged, and the restore
    matches Spike. A double error escalates with ERR_UNDO_ECC and no
    resume."""

    def make_config(self):
        self.part = os.environ.get("KUN_PART", "single")
        return super().make_config()

    async def body(self):
        dut = cocotb.top
        self.setup()
        start = len(self.trace.steps) // 3
        self.inject(self.trail).spurious_fetch(lambda: self.trail.position >= start)
        await self.start_lockstep()
        if not await self.until(lambda: self.fault.fired_cycle is not None, RUN_CYCLES,
                                "the fetch mismatch"):
            return
        halt = await self.wait_halt(self.fault.fired_cycle, "the rollback halt")
        if halt is None:
            return
        mask = 0b1 << 5 if self.part == "single" else 0b11 << 5
        if self.part == "double":
            await self.clear_errors()
        try:
            words = flip_undo_words(dut, mask)
        except (LookupError, AttributeError, IndexError, ValueError) as error:
            self.errors.append(f"undo words could not be reached: {error}")
            return
        self.env.logger.info(f"{words} undo words given mask {mask:#x} at cycle {self.now()}")
        if self.part == "single":
            finished = await self.run_to_end()
            await self.recovery_checks(finished, [self.fault], 1, target_limit=start)
            corrected = await self.read("CNT_ECC")
            info = await self.read("ERR_INFO")
            if not corrected:
                self.errors.append("CNT_ECC 0 after single errors in every undo word")
            if info & ERR_INFO_VALID and info & 0xF == ERR_UNDO_ECC:
                self.errors.append(f"ERR_INFO {info:#010x} logs a corrected undo word")
            return
        if not await self.wait_escalation("the escalation on the double error"):
            return
        presented = len(self.monitor.stores[1])
        await self.escalation_checks(ERR_UNDO_ECC, 0, presented, rollbacks=1)


# -----------------------------------------------------------------------------
# Interrupt in the boundary cycle
# -----------------------------------------------------------------------------


@corner
class InterruptBoundaryRollback(InterruptAtBoundary):
    """The interrupt-at-boundary stimulus in mode 2: both cores see every
    irq_o change at the same retirement count and SKEW cycles apart, and
    there is no rollback. In mode 2 a boundary that falls due before the
    next slot's bank has left the off state is placed late, which the
    interface allows, so CNT_EPOCHS is only held to half the count of
    distance boundaries."""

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
        least = len(self.trace.steps) // (2 * self.distance)
        if finished and epochs < least:
            self.errors.append(f"CNT_EPOCHS {epochs} for {len(self.trace.steps)} instructions "
                               f"at a distance of {self.distance}, expected at least {least}")

    async def start_lockstep(self, pc=None):
        pc = self.env.cores[0].entry if pc is None else pc
        await self.program_device_range()
        for name, value in self.policy.items():
            await self.write(name, value)
        await self.env.apb.write_pc("LOCK_PC", pc)
        await self.write("SKEW", self.skew)
        await self.write("MODE", MODE_ROLLBACK)
        self.monitor.expect_entry(self.skew)
        await self.write("CTRL", 1)
        status = await self.wait_running()
        if status & STATUS_MODE != MODE_ROLLBACK:
            self.errors.append(f"STATUS {status:#x} after START, expected mode 2")

    async def final_checks(self, finished):
        await super().final_checks(finished)
        for name in ("CNT_ROLLBACK", "CNT_REPLAY"):
            value = await self.read(name)
            if value:
                self.errors.append(f"{name} {value} on a run without a fault")


# -----------------------------------------------------------------------------
# Split to mode 2 with stores outstanding
# -----------------------------------------------------------------------------


@corner
class SplitToRollback(CornerTest):
    """Split mode with a different program per core, MODE 2 written while
    store writes are outstanding, and a lockstep program from LOCK_PC with
    a CRC fault in its first epochs. The split stores are all written
    before the entry writes, and the lockstep program recovers and ends
    with Spike's memory image."""

    def make_config(self):
        self.lock_program = os.environ.get("KUN_PROGL", "device")
        self.mode = MODE_ROLLBACK
        return TbConfig(programs=("stores", "fp"), seed=run_seed(),
                        latency=env_int("KUN_LATENCY", self.latency), stall=self.stall)

    async def body(self):
        dut = cocotb.top
        self.setup()
        self.set_split_checks(True)
        cores = self.env.cores
        for core in cores:
            drop_abandoned_responses(core.model)
        elf, lock_trace = build_program(self.lock_program, out_dir=PROGRAM_DIR)
        lock_entry, lock_segments, _ = load_elf(elf)
        split_traces = [core.trace for core in cores]

        # Split phase, then MODE 2 with writes outstanding
        await self.program_device_range()
        await self.start_split(tuple(core.entry for core in cores))
        await self.wait_running()
        await ClockCycles(dut.clk_i, env_int("KUN_SWITCH_AFTER", 400))
        if not await self.until(lambda: sum(s.data.outstanding_writes for s in self.env.sets)
                                and not any(core.model.done for core in cores), EVENT_CYCLES,
                                "a split-mode store outstanding"):
            return
        await self.env.apb.write_pc("LOCK_PC", lock_entry)
        await self.write("SKEW", self.skew)
        self.monitor.expect_entry(self.skew)
        entry_write = self.monitor.cycle
        await self.write("MODE", MODE_ROLLBACK)
        if not await self.until(lambda: all(core.model.state == 2 and core.model.halt_ack
                                            for core in cores), EVENT_CYCLES,
                                "both cores halted for lockstep entry"):
            return
        stopped = [core.model.position for core in cores]
        if not await self.until(lambda: any(event[0] > entry_write
                                            for event in self.monitor.restore_events[0]),
                                IDLE_CYCLES, "the lockstep entry writes"):
            return
        busy = [s.data.outstanding_writes + s.data.outstanding_reads + s.fetch.outstanding_reads
                for s in self.env.sets]
        if any(busy):
            self.errors.append(f"lockstep entry writes began with AXI busy {busy}")
        for index, axi_set in enumerate(self.env.sets):
            stores = [store[1:] for store in plain_stores(split_traces[index])
                      if store[0] < stopped[index]]
            found, length = compare_stream(stores, axi_store_beats(axi_set.image.write_log),
                                           f"set {index} split stores")
            self.errors += found
            if length != len(stores):
                self.errors.append(f"set {index}: {length} split stores written before lockstep "
                                   f"entry, core {index} had retired {len(stores)}")

        # Lockstep program with a CRC fault in its first epochs
        marks = [len(s.image.write_log) for s in self.env.sets]
        for axi_set in self.env.sets:
            for addr, data in lock_segments:
                axi_set.image.load(addr, data)
            axi_set.image.device.read_counts.clear()
        for core in cores:
            core.model.set_trace(lock_trace, 0)
            core.model.set_resume_count(0)
        self.trace_in_lockstep(lock_trace, lock_segments)
        step = next(step.index for step in lock_trace.steps[10:]
                    if any(record.dest == kt.DEST_INT for record in step.records))
        self.inject(self.trail).record_flip(step)
        self.set_split_checks(False)
        if not await self.until(lambda: self.monitor.armed, IDLE_CYCLES,
                                "the leading core's resume after lockstep entry"):
            return
        status = await self.wait_running()
        if status & STATUS_MODE != MODE_ROLLBACK:
            self.errors.append(f"STATUS {status:#x} after the switch, expected mode 2")
        finished = await self.wait_done([self.lead, self.trail], limit=RUN_CYCLES)
        await self.wait_drained(len(self.stores) if finished else 0, marks[0])
        await self.recovery_checks(finished, [self.fault], 1, target_limit=step)

    def trace_in_lockstep(self, trace, segments):
        """The checks from here on follow the lockstep program."""
        self.lock_trace = trace
        self.lock_segments = segments
        self.stores = plain_stores(trace)
        self.watch.stores = self.stores
        self.watch.presented = ([], [])
        self.aw_mark = len(self.monitor.store_aw_cycles())
        self.image_mark = len(self.env.sets[0].image.write_log)

    @property
    def trace(self):
        return getattr(self, "lock_trace", None) or self.env.cores[0].trace

    def image_errors(self, trace, segments, image, since=0, full=True):
        return super().image_errors(self.lock_trace, self.lock_segments, image,
                                    getattr(self, "image_mark", since), full)

    def monitor_errors(self):
        monitor = self.monitor
        errors = monitor.errors[:12] + monitor.skew_summary() + monitor.set1_errors()
        errors += self.watch.errors + self.watch.restore_errors()
        cycles = monitor.store_aw_cycles()[getattr(self, "aw_mark", 0):]
        errors += self.watch.gate_errors(cycles)
        errors += self.rollback_errors()
        return errors


# -----------------------------------------------------------------------------
# Mismatch while undo banks wake
# -----------------------------------------------------------------------------


@corner
class BanksWaking(CornerTest):
    """Boundaries every 4 instructions and B responses held, so the store
    buffer fills and closed epochs wait unverified with their banks in
    retention. A fetch mismatch then restores all of them while the banks
    wake, and the restored state and the program's end match Spike."""

    policy = {"DIST_MIN": 4, "DIST_MAX": 4}

    async def body(self):
        self.setup()
        hold = WriteHold(self.env.sets[0].data)
        poll = BankPoll(self.env.apb, self.now)
        await self.start_lockstep()
        third = len(self.trace.steps) // 3
        if not await self.until(lambda: self.lead.position >= third, RUN_CYCLES,
                                f"core0 at step {third}"):
            return
        hold.hold(hold.beats - 1)
        poll.start()

        def sleeping():
            return poll.samples and poll.samples[-1][1].count(BANK_RETENTION) >= 2
        if not await self.until(sleeping, EVENT_CYCLES, "two undo banks in retention"):
            await poll.stop()
            hold.release()
            return
        before = poll.samples[-1]
        self.inject(self.trail).spurious_fetch(lambda: True)
        if not await self.until(lambda: self.fault.fired_cycle is not None, EVENT_CYCLES,
                                "the fetch mismatch"):
            return
        halt = await self.wait_halt(self.fault.fired_cycle, "the rollback halt")
        hold.release()
        if halt is None or not await self.wait_resume(halt):
            await poll.stop()
            return
        await poll.stop()
        during = poll.between(halt.halt_cycle, halt.resume_cycle)
        self.env.logger.info(f"bank states {before[1]} at cycle {before[0]}, the mismatch at "
                             f"cycle {self.fault.fired_cycle}, during the rollback "
                             f"{[states for _, states in during]}; core0 at step "
                             f"{self.lead.position} resumes at step {halt.position}")
        finished = await self.run_to_end()
        await self.recovery_checks(finished, [self.fault], 1)


# -----------------------------------------------------------------------------
# Repeated failure
# -----------------------------------------------------------------------------


@corner
class RetryLimit(CornerTest):
    """A spurious trailing-core fetch a third into the program and again two
    cycles after every resume of the trailing core, before any instruction
    completes, so no epoch after the restore point verifies. The mismatch
    found with the retry counter at RETRY_LIMIT (KUN_RETRY) escalates after
    exactly RETRY_LIMIT rollbacks, all to one step (Rollback). The log is
    cleared in each rollback halt, so ERR_INFO then holds the last mismatch
    with cause 12 and source unit 7 (sequencer) in place of its own and its
    own field, and ERR_COUNT counts it and the sequencer's second cause 12
    report."""

    program = "device"

    def make_config(self):
        self.limit = env_int("KUN_RETRY", 2)
        self.policy = {"RETRY_LIMIT": self.limit}
        return super().make_config()

    async def body(self):
        self.setup()
        start = len(self.trace.steps) // 3
        self.fault = RepeatedFault(self.trail, self.now,
                                   lambda: self.trail.position >= start, REPEAT_DELAY)
        await self.start_lockstep()
        cocotb.start_soon(self.clear_at_halts())
        if not await self.wait_escalation("the escalation at the retry limit", RUN_CYCLES):
            return
        for line in self.watch.rollback_summary():
            self.env.logger.info(line)
        self.env.logger.info(f"faults at cycles {self.fault.cycles}")
        rollbacks = [halt for halt in self.watch.rollbacks if halt.resume_cycle is not None]
        if len(rollbacks) != self.limit:
            self.errors.append(f"{len(rollbacks)} rollbacks resumed before the escalation, "
                               f"expected RETRY_LIMIT {self.limit}")
        resumed = sorted({halt.position for halt in rollbacks})
        if len(resumed) > 1 or (resumed and resumed[0] > start):
            self.errors.append(f"rollbacks resumed at steps {resumed}, expected one step no "
                               f"later than the first fault's step {start}")
        target = resumed[0] if resumed else start
        drains = [step for step in drain_steps(self.trace, DEVICE_RANGES) if step < target]
        lower = stores_before(self.stores, drains[-1]) if drains else 0
        values = await self.escalation_checks(None, lower, stores_before(self.stores, target),
                                              rollbacks=self.limit)
        if values["CNT_MISMATCH"] < self.limit + 1:
            self.errors.append(f"CNT_MISMATCH {values['CNT_MISMATCH']}, expected at least "
                               f"{self.limit + 1}")
        info, count = values["ERR_INFO"], values["ERR_COUNT"]
        want = ERR_INFO_VALID | ERR_RETRY_LIMIT | FLD_FETCH_VLD << 4 | SRC_SEQUENCER << 12
        if info & ERR_INFO_CHECKED != want or count != 2:
            self.errors.append(f"ERR_INFO {info:#010x} ERR_COUNT {count} after the log was "
                               f"cleared in the last rollback halt: expected cause "
                               f"{ERR_RETRY_LIMIT} and source {SRC_SEQUENCER} with the fetch "
                               f"mismatch's field {FLD_FETCH_VLD}, and a count of 2")

    async def clear_at_halts(self):
        """ERR_CLR in every rollback halt, once the fault pair has stayed
        01 for a few cycles after the halt."""
        dut = cocotb.top
        seen = 1
        while self.monitor.escalation.cycle is None:
            await RisingEdge(dut.clk_i)
            if len(self.watch.halts) > seen:
                seen = len(self.watch.halts)
                await ClockCycles(dut.clk_i, HALT_RESET_DELAY)
                if self.monitor.escalation.cycle is None:
                    await self.clear_errors()


@corner
class TransientsRecover(CornerTest):
    """RETRY_LIMIT 1 and three fetch mismatches, each injected only after
    two epochs have verified since the previous resume, which is progress
    past the restore point. Each clears the retry counter, so all three
    recover."""

    program = "device"
    faults = 3
    policy = {"RETRY_LIMIT": 1}

    async def body(self):
        self.setup()
        await self.start_lockstep()
        steps = len(self.trace.steps)
        faults = []
        for number in range(self.faults):
            target = steps * (number + 1) // (self.faults + 2)
            if not await self.until(lambda: self.lead.position >= target, RUN_CYCLES,
                                    f"core0 at step {target}"):
                return
            fault = TransientFault(self.trail, self.now)
            fault.spurious_fetch(lambda: True)
            faults.append(fault)
            if not await self.until(lambda: fault.fired_cycle is not None, EVENT_CYCLES,
                                    f"fault {number}"):
                return
            halt = await self.wait_halt(fault.fired_cycle, f"the rollback of fault {number}")
            if halt is None or not await self.wait_resume(halt):
                return
            baseline = await self.read("CNT_EPOCHS")
            for _ in range(EVENT_CYCLES // 10):
                if await self.read("CNT_EPOCHS") >= baseline + PROGRESS_EPOCHS:
                    break
                if self.monitor.escalation.cycle is not None:
                    break
            else:
                self.errors.append(f"no progress after the rollback of fault {number}")
                return
        self.fault = faults[0]
        finished = await self.run_to_end()
        await self.recovery_checks(finished, faults, self.faults)


# -----------------------------------------------------------------------------
# Second fault during the restore or after the resume
# -----------------------------------------------------------------------------


@corner
class SecondFault(CornerTest):
    """A fetch mismatch a third into the program, then a second fault. With
    KUN_PART=restore the trailing core never answers the rollback's
    inv_req, so the acknowledge limit escalates with cause 11, which ends
    the rollback with no further write, pc_load or resume (Rollback). With
    KUN_PART=resume a second fetch mismatch three cycles after the trailing
    core's resume starts a second rollback before any progress, and both
    recover with RETRY_LIMIT at its reset value of 3."""

    def make_config(self):
        self.part = os.environ.get("KUN_PART", "restore")
        if self.part == "restore":
            self.policy = {"ACK_TIMEOUT": ACK_TIMEOUT}
        return super().make_config()

    async def body(self):
        self.setup()
        start = len(self.trace.steps) // 3
        first = self.inject(self.trail)
        first.spurious_fetch(lambda: self.trail.position >= start)
        watch = self.watch

        def rollback():
            return first.fired_cycle is not None and self.halt_after(first.fired_cycle)

        if self.part == "restore":
            await self.start_lockstep()
            await self.withheld_invalidate(rollback)
            return
        second = TransientFault(self.trail, self.now)
        second.spurious_fetch(lambda: rollback() and rollback().resume_cycle is not None
                              and self.trail.state == 0
                              and watch.cycle >= rollback().resume_cycle + self.skew + 3)
        await self.start_lockstep()
        finished = await self.run_to_end()
        self.fault = first
        await self.recovery_checks(finished, [first, second], 2, target_limit=start)

    async def withheld_invalidate(self, rollback):
        dut = cocotb.top
        trail = self.trail
        drive = trail._drive
        state = {"armed": False, "withheld": 0}

        def withheld(lanes):
            drive(lanes)
            if state["armed"] and trail.inv_ack:
                trail.inv_ack_i.value = 0
                state["withheld"] += 1
        trail._drive = withheld

        if not await self.until(lambda: rollback(), RUN_CYCLES, "the rollback halt"):
            return
        state["armed"] = True
        halt = rollback()
        await self.clear_errors()
        if not await self.until(lambda: halt.inv_reqs[1], EVENT_CYCLES, "core1's inv_req"):
            return
        request = halt.inv_reqs[1][0]
        if not await self.wait_escalation("the escalation on the missing inv_ack"):
            return
        escalation = self.monitor.escalation.cycle
        self.env.logger.info(f"core1 inv_req at cycle {request}, inv_ack withheld "
                             f"{state['withheld']} times, fault pair 10 at cycle {escalation}")
        if not state["withheld"]:
            self.errors.append("core1 never raised inv_ack_i, so nothing was withheld")
        if escalation < request + ACK_TIMEOUT:
            self.errors.append(f"escalation at cycle {escalation}, within ACK_TIMEOUT "
                               f"{ACK_TIMEOUT} of core1's inv_req at cycle {request}")
        late = [cycle for core in range(2) for cycle, _ in halt.writes[core] if cycle > escalation]
        late += [cycle for core in range(2) for cycle, _ in halt.pc_loads[core] if cycle > escalation]
        if late:
            self.errors.append(f"restore writes or pc_load at cycles {late[:4]} after the "
                               f"escalation")
        presented = sum(1 for entry in self.monitor.stores[1] if entry[0] < self.fault.fired_cycle)
        await self.escalation_checks(ERR_ACK_TIMEOUT, 0, presented, rollbacks=1)


# -----------------------------------------------------------------------------
# Reset in each step of a rollback
# -----------------------------------------------------------------------------


@corner
class ResetInRollback(CornerTest):
    """Reset asserted in one step of a rollback (KUN_STEP: halt, quiesce,
    restore, invalidate or resume). Outputs follow the reset table, an APB
    write is accepted in the first cycle after reset with every ready
    output still low, registers are back at their reset values, and the
    program then runs again in mode 2 from START to Spike's memory image
    with the fault pair at 01."""

    def make_config(self):
        self.step = os.environ.get("KUN_STEP", "halt")
        if self.step not in RESET_STEPS:
            raise ValueError(f"KUN_STEP {self.step} is none of {RESET_STEPS}")
        return super().make_config()

    async def body(self):
        dut = cocotb.top
        self.setup()
        start = len(self.trace.steps) // 3
        self.inject(self.trail).spurious_fetch(lambda: self.trail.position >= start)
        await self.start_lockstep()
        if self.step == "quiesce":
            cocotb.start_soon(self.slow_reads(start))
        if not await self.until(lambda: self.fault.fired_cycle is not None, RUN_CYCLES,
                                "the fetch mismatch"):
            return
        halt = await self.wait_halt(self.fault.fired_cycle, "the rollback halt")
        if halt is None or not await self.until(lambda: self.reached(halt), EVENT_CYCLES,
                                                f"the {self.step} step"):
            return
        self.env.logger.info(f"reset in the {self.step} step at cycle {self.now()}: "
                             f"{self.watch.rollback_summary()[-1]}")
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            self.errors.append(f"fault_o took {sorted(self.monitor.fault_values)} before the reset")
        monitor = self.monitor
        self.errors += monitor.errors[:12] + monitor.skew_summary() + self.watch.errors
        self.errors += self.rollback_errors(latency=False)
        self.monitor._task.cancel()
        self.watch.stop()
        self.rollback_monitor._task.cancel()
        await self.reset_and_restart()

    async def slow_reads(self, start):
        """Reads issued near the fault answer late, so the quiesce lasts."""
        await self.until(lambda: self.lead.position >= start - SLOW_LEAD_STEPS, RUN_CYCLES,
                         f"core0 near step {start}")
        for port in (self.env.sets[0].data, self.env.sets[0].fetch):
            port.latency = SLOW_LATENCY
        await self.until(lambda: self.halt_after(self.fault.fired_cycle or 1 << 40) is not None,
                         RUN_CYCLES, "the rollback halt")
        for port in (self.env.sets[0].data, self.env.sets[0].fetch):
            port.latency = self.latency

    def reached(self, halt):
        dut = cocotb.top
        if self.step == "halt":
            return self.watch.cycle >= halt.halt_cycle + HALT_RESET_DELAY \
                and not (self.lead.halt_ack or self.trail.halt_ack)
        if self.step == "quiesce":
            return self.lead.halt_ack and self.trail.halt_ack and halt.first_write_cycle is None \
                and (self.watch.reads_open or self.watch.fetches_open)
        if self.step == "restore":
            return sum(len(lanes) for _, lanes in halt.writes[0]) >= RESTORE_WRITES_BEFORE_RESET
        if self.step == "invalidate":
            return bool(halt.inv_reqs[0]) and not [cycle for cycle in halt.inv_acks[0]
                                                   if cycle > halt.inv_reqs[0][0]]
        return halt.resume_cycle is not None \
            and int(dut.core1_restore_o.value) >> RESTORE_HALT & 1

    async def reset_and_restart(self):
        dut = cocotb.top
        await assert_reset(dut)
        await ReadOnly()
        found = reset_violations(dut)
        if found:
            self.errors.append("at reset assertion: " + "; ".join(found[:8]))
        await RisingEdge(dut.clk_i)
        self.env.apb.idle()
        self.env.apb.lock = type(self.env.apb.lock)()
        self.reload()
        for cycle in range(RESET_CYCLES):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            found = reset_violations(dut)
            if found:
                self.errors.append(f"reset cycle {cycle}: " + "; ".join(found[:8]))
                break
        await release_reset_checked(dut, self.errors)

        # Access in the first cycle after reset
        readies = cocotb.start_soon(self.first_cycles())
        pattern = 0x0BAD_F00D
        slverr = await self.env.apb.write(REG_BY_NAME["MARK1"].offset, pattern)
        value, read_error = await self.env.apb.read(REG_BY_NAME["MARK1"].offset)
        if slverr or read_error or value != pattern:
            self.errors.append(f"MARK1 write in the first cycle after reset: PSLVERR {slverr}, "
                               f"read back {value:#x}")
        await readies
        await self.write("MARK1", REG_BY_NAME["MARK1"].reset)
        for name in RESET_REGISTERS + ["CNT_ROLLBACK", "CNT_REPLAY", "CNT_ECC"]:
            value = await self.read(name)
            if value != REG_BY_NAME[name].reset:
                self.errors.append(f"{name} {value:#x} after reset, expected "
                                   f"{REG_BY_NAME[name].reset:#x}")

        # Clean restart in mode 2
        self.monitor = LockstepMonitor(dut, self.skew)
        self.monitor.start()
        self.watch = RollbackWatch(dut, [self.lead, self.trail], self.stores)
        self.watch.start()
        self.rollback_monitor = RollbackMonitor(dut, self.skew)
        self.rollback_monitor.start()
        self.fault = None
        await self.start_lockstep()
        finished = await self.run_to_end()
        if not finished:
            self.errors.append("the program did not finish after the reset")
        self.errors += self.image_errors(self.trace, self.env.cores[0].segments,
                                         self.env.sets[0].image, full=finished)
        self.errors += await self.register_errors()
        if self.monitor.fault_values != {FAULT_HEALTHY}:
            self.errors.append(f"fault_o took {sorted(self.monitor.fault_values)} after the reset")
        if await self.read("CNT_ROLLBACK"):
            self.errors.append("CNT_ROLLBACK not 0 on the run after the reset")

    def reload(self):
        """Clears set 0 and the models as a system reset would, and loads
        the program again."""
        for axi_set in self.env.sets:
            axi_set.reset()
            image = axi_set.image
            image.ram[:] = bytes(len(image.ram))
            image.device.store[:] = bytes(len(image.device.store))
            image.device.read_counts.clear()
            image.write_log.clear()
            image.read_log.clear()
            image.reservations.clear()
            image.pending_write_errors.clear()
        self.env.cores[0].load(self.env.sets[0].image)
        for model in (self.lead, self.trail):
            model.set_trace(self.trace, 0)
            model.set_resume_count(None)

    async def first_cycles(self):
        """Ready outputs low in the first cycle after reset, AXI ready
        outputs high in the second (Clock and Reset)."""
        dut = cocotb.top
        await ReadOnly()
        high = [name for name in READY_OUTPUTS + AXI_READY_OUTPUTS if int(getattr(dut, name).value)]
        if high:
            self.errors.append(f"high in the first cycle after reset: {high}")
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        low = [name for name in AXI_READY_OUTPUTS if not int(getattr(dut, name).value)]
        if low:
            self.errors.append(f"low in the second cycle after reset: {low}")
