# =============================================================================
# cocotb_mode_escalation.py
# Escalations in the middle of a mode change
# =============================================================================

import os

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from cocotb_errors import ERR_ACK_TIMEOUT, ESCALATE_SLACK, SRC_SEQUENCER, TEST_CYCLES
from cocotb_lockstep import MismatchTest, env_float, env_int
from dv.tb import kun_types as kt
from dv.tb.axi_mem import RAM_BASE
from dv.tb.counterexamples import TransientFault
from dv.tb.env import (CLOCK_PERIOD_PS, KunTest, TbConfig, assert_reset, release_reset,
                       run_seed)
from dv.tb.lockstep import (ERR_REQ_FETCH, FLD_FETCH_VLD, FLD_NONE, SRC_COMPARE,
                            LockstepMonitor)
from dv.tb.ref_model import (CTRL_START, ERR_INFO_VALID, FAULT_ESCALATED, FAULT_HEALTHY,
                             MODE_DETECT, MODE_ROLLBACK, REG_BY_NAME, STATUS_ESCALATED,
                             STATUS_MODE, STATUS_MODE_BUSY, STATUS_RUNNING)

MODE_SPLIT = 0
ACK_TIMEOUT = 64
HOLD_CYCLES = 300
SETTLE_CYCLES = 50
ESCALATION_LIMIT = 4_000
LOCK_PC = RAM_BASE + 0x400
ERR_INFO_CHECKED = 0x8000_F0FF
EPOCH_READS = 2_000

# Cycles for a free bank to reach retention after a request for mode 2, the
# earliest a switch from mode 1 can take effect
WAKE_CYCLES = 8

# Edges from an APB call to the end of its first access cycle, where a
# write takes effect
APB_EFFECT = 2

# Testbench limit from the spurious fetch to the fault pair. The
# specification gives no figure for a mode 1 mismatch, so this only ends
# the wait.
MISMATCH_LIMIT = 100

# Mode before and after each change
CHANGES = {
    "entry_halt":  (MODE_SPLIT, MODE_ROLLBACK),
    "entry_inv":   (MODE_SPLIT, MODE_ROLLBACK),
    "switch_up":   (MODE_DETECT, MODE_ROLLBACK),
    "switch_down": (MODE_ROLLBACK, MODE_DETECT),
    "exit":        (MODE_ROLLBACK, MODE_SPLIT),
}
SWITCHES = {"switch_up", "switch_down"}
WITHOUT_ROLLBACK = {"entry_halt", "entry_inv", "switch_up", "exit"}

# STATUS[1:0] after the escalation. entry_halt stops in step 1 of the entry,
# entry_inv in step 4.
STATUS_AT_ESCALATION = {
    "entry_halt":  MODE_SPLIT,
    "entry_inv":   MODE_ROLLBACK,
    "switch_up":   MODE_DETECT,
    "switch_down": MODE_ROLLBACK,
    "exit":        MODE_ROLLBACK,
}


def mode_test(cls):
    return pyuvm.test(timeout_time=TEST_CYCLES * CLOCK_PERIOD_PS, timeout_unit="ps")(cls)


def restore_word(core):
    return kt.RESTORE.unpack(int(getattr(cocotb.top, f"core{core}_restore_o").value))


class BusBusy:
    """Counts, per monitor cycle, whether the testbench slaves hold an AXI
    transaction of either set, for the acknowledge time-out window."""

    def __init__(self, sets, monitor):
        self.sets = sets
        self.monitor = monitor
        self.cycles = set()
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = cocotb.top
        while True:
            await RisingEdge(dut.clk_i)
            if any(s.data.outstanding_writes or s.data.outstanding_reads
                   or s.fetch.outstanding_reads for s in self.sets):
                self.cycles.add(self.monitor.cycle)

    def between(self, first, last):
        return sum(1 for cycle in self.cycles if first <= cycle < last)


@mode_test
class ChangeEscalation(KunTest):
    """An escalation that ends a mode change (KUN_CHANGE), with idle cores
    and skew KUN_SKEW. KUN_CORE names the core that withholds its
    acknowledge.

    entry_halt and entry_inv: split mode, then a change to mode 2 in which
    the core never acknowledges the draining halt, or never answers the
    invalidate. switch_up: mode 1 from START, a change to mode 2 that waits
    for a boundary the idle cores never give, and a fetch of the leading
    core alone, which escalates in mode 1. switch_down: mode 2 from START,
    a change to mode 1 that waits the same way, and the same fetch, which
    starts a rollback whose halt the core never acknowledges. exit: mode 2
    from START and a change to split mode whose draining halt the core
    never acknowledges.

    After the escalation: fault pair 10, STATUS with ESCALATED and RUNNING
    set and MODE_BUSY clear, STATUS[1:0] as it stood at the escalation,
    ERR_INFO with the first error, no restore write, pc_load, inv_req or
    resume on either core, both cores halted without drain, and a MODE
    write that only stores its value. A reset then clears the escalation
    and a START in mode 2 enters lockstep as usual."""

    def make_config(self):
        return TbConfig(seed=run_seed(), stall=0.3, latency=40)

    async def read(self, name):
        return await self.env.apb.read_reg(name)

    async def body(self):
        dut = cocotb.top
        apb = self.env.apb
        cores = self.env.cores
        self.change = os.environ.get("KUN_CHANGE", "entry_halt")
        self.silent = env_int("KUN_CORE", 1)
        self.skew = env_int("KUN_SKEW", 2)
        old, new = CHANGES[self.change]
        self.old, self.new = old, new
        monitor = LockstepMonitor(dut, self.skew)
        monitor.start()
        self.monitor = monitor
        self.busy = BusBusy(self.env.sets, monitor)

        # Start in the old mode
        await apb.write_reg("ACK_TIMEOUT", ACK_TIMEOUT)
        await apb.write_reg("SKEW", self.skew)
        await apb.write_pc("LOCK_PC", LOCK_PC)
        if old == MODE_SPLIT:
            await self.start_split()
        else:
            for axi_set in self.env.sets:
                axi_set.fetch.split = False
                axi_set.data.split = False
            await apb.write_reg("MODE", old)
            monitor.expect_entry(self.skew)
            await apb.write_reg("CTRL", CTRL_START)
        status = await self.wait_running()
        if status & (STATUS_MODE | STATUS_ESCALATED) != old:
            self.errors.append(f"STATUS {status:#x} after START, expected mode {old}")
            return
        await ClockCycles(dut.clk_i, SETTLE_CYCLES)

        # The change, with the fault armed
        if self.change == "entry_inv":
            cores[self.silent].invalidate = False
        else:
            cores[self.silent].acknowledge = False
        self.write_cycle = monitor.cycle
        if await apb.write(REG_BY_NAME["MODE"].offset, new):
            self.errors.append(f"MODE = {new} answered PSLVERR in mode {old}")
            return
        status = await self.read("STATUS")
        if status & (STATUS_MODE | STATUS_MODE_BUSY | STATUS_ESCALATED) != old | STATUS_MODE_BUSY \
                and monitor.escalation.cycle is None:
            self.errors.append(f"STATUS {status:#x} just after the MODE write, expected mode "
                               f"{old} and MODE_BUSY, so the change was not in progress")
            return
        self.fetch_cycle = None
        if self.change in SWITCHES:
            self.fetch_cycle = monitor.cycle
            cores[0].queue.append(LOCK_PC & ~0x3F)

        for _ in range(ESCALATION_LIMIT):
            if monitor.escalation.cycle is not None:
                break
            await RisingEdge(dut.clk_i)
        else:
            self.errors.append(f"no escalation within {ESCALATION_LIMIT} cycles of the MODE "
                               f"write ({self.change}, core {self.silent} silent)")
            return
        await ClockCycles(dut.clk_i, HOLD_CYCLES)

        self.timing_checks()
        status = await self.register_checks()
        await self.mode_write_checks(status)
        self.core_checks()
        self.errors += monitor.errors[:8] + monitor.skew_summary()
        for index, core in enumerate(cores):
            self.errors += [f"core{index}: {error}" for error in core.errors[:4]]
        self.marks = [len(core.errors) for core in cores]
        monitor._task.cancel()
        self.busy.task.cancel()
        await self.reset_checks()

    # -------------------------------------------------------------------------
    # Checks after the escalation
    # -------------------------------------------------------------------------

    def timing_checks(self):
        """Fault pair against the start of the wait that ran out: the
        silent core's own halt_req, or its inv_req, with the cycles of
        outstanding AXI transactions left out (Restore Port)."""
        monitor = self.monitor
        escalation = monitor.escalation.cycle
        if self.change == "switch_up":
            delay = escalation - self.fetch_cycle
            self.env.logger.info(f"fetch presented at cycle {self.fetch_cycle}, fault pair 10 "
                                 f"at cycle {escalation}")
            if not 0 < delay <= MISMATCH_LIMIT:
                self.errors.append(f"fault pair rose {delay} cycles after the spurious fetch")
            return
        since = self.fetch_cycle if self.change == "switch_down" else self.write_cycle
        if self.change == "entry_inv":
            starts = [event[0] for event in monitor.restore_events[self.silent]
                      if event[4] and event[0] > since]
            label = "inv_req"
        else:
            starts = [cycle for cycle in monitor.halt_rises[self.silent] if cycle > since]
            label = "halt_req"
        if not starts:
            self.errors.append(f"core{self.silent} got no {label} before the escalation")
            return
        start = starts[0]
        delay = escalation - start
        busy = self.busy.between(start, escalation)
        lower = ACK_TIMEOUT + max(0, busy - ESCALATE_SLACK)
        upper = ACK_TIMEOUT + busy + ESCALATE_SLACK
        self.env.logger.info(f"core{self.silent} {label} at cycle {start}, fault pair 10 at "
                             f"cycle {escalation}, {delay} cycles later, {busy} of them with "
                             f"AXI busy")
        if not lower <= delay <= upper:
            self.errors.append(f"fault pair rose {delay} cycles after core{self.silent}'s "
                               f"{label}, {busy} of them with an AXI transaction outstanding, "
                               f"expected {lower} to {upper} with ACK_TIMEOUT {ACK_TIMEOUT}")

    async def register_checks(self):
        errors = self.errors
        names = ("STATUS", "ERR_INFO", "ERR_COUNT", "CNT_ESCALATE", "CNT_MISMATCH",
                 "CNT_ROLLBACK", "ROLLBACK_LOG")
        values = {name: await self.read(name) for name in names}
        self.env.logger.info(f"{self.change} after the escalation: "
                             + ", ".join(f"{name} {value:#x}" for name, value in values.items()))
        status = values["STATUS"]

        # Start-Up: the escalation ends the change, the cores stay released
        want = STATUS_ESCALATED | STATUS_RUNNING
        if status & (STATUS_ESCALATED | STATUS_MODE_BUSY | STATUS_RUNNING) != want:
            errors.append(f"STATUS {status:#x} after the escalation, expected ESCALATED and "
                          f"RUNNING set and MODE_BUSY clear")

        # The mode as it stood at the escalation. A switch with idle cores
        # never reaches its boundary, an entry shows the new mode once step 2
        # has ended, and an exit shows the old mode until the release.
        mode = status & STATUS_MODE
        want = STATUS_AT_ESCALATION[self.change]
        if mode != want:
            errors.append(f"STATUS[1:0] {mode} after the escalation of the change from mode "
                          f"{self.old} to {self.new} ({self.change}), expected {want}")

        # Error log: the first error
        info = values["ERR_INFO"]
        if self.change in SWITCHES:
            want = ERR_INFO_VALID | ERR_REQ_FETCH | FLD_FETCH_VLD << 4 | SRC_COMPARE << 12
            mask = ERR_INFO_CHECKED
            text = f"cause {ERR_REQ_FETCH}, field {FLD_FETCH_VLD} and source {SRC_COMPARE}"
        else:
            want = ERR_INFO_VALID | ERR_ACK_TIMEOUT | FLD_NONE << 4 | SRC_SEQUENCER << 12
            mask = ERR_INFO_CHECKED
            text = f"cause {ERR_ACK_TIMEOUT}, field {FLD_NONE} and source {SRC_SEQUENCER}"
        if info & mask != want:
            errors.append(f"ERR_INFO {info:#010x}, expected VALID, {text}")
        least = 2 if self.change == "switch_down" else 1
        if values["ERR_COUNT"] < least:
            errors.append(f"ERR_COUNT {values['ERR_COUNT']}, expected at least {least}")
        if values["CNT_ESCALATE"] != 1:
            errors.append(f"CNT_ESCALATE {values['CNT_ESCALATE']}, expected 1")
        if self.change in SWITCHES and values["CNT_MISMATCH"] < 1:
            errors.append("CNT_MISMATCH 0 after the spurious fetch")

        # Rollback counters: only switch_down starts a rollback
        log = values["ROLLBACK_LOG"]
        if self.change in WITHOUT_ROLLBACK:
            if log or values["CNT_ROLLBACK"]:
                errors.append(f"ROLLBACK_LOG {log:#010x} CNT_ROLLBACK {values['CNT_ROLLBACK']} "
                              f"with no rollback started")
        else:
            epochs = log >> 8 & 0xF
            if not log >> 31 or not 1 <= epochs <= 8 or values["CNT_ROLLBACK"] != 1:
                errors.append(f"ROLLBACK_LOG {log:#010x} CNT_ROLLBACK {values['CNT_ROLLBACK']}, "
                              f"expected one rollback logged")

        dut = cocotb.top
        if int(dut.fault_o.value) != FAULT_ESCALATED or \
                self.monitor.fault_values != {FAULT_HEALTHY, FAULT_ESCALATED}:
            errors.append(f"fault_o {dut.fault_o.value}, values "
                          f"{sorted(self.monitor.fault_values)}, expected 01 then 10 held")
        return status

    async def mode_write_checks(self, status):
        """After the escalation a MODE write only stores its value."""
        apb = self.env.apb
        value = MODE_DETECT if self.new != MODE_DETECT else MODE_SPLIT
        if await apb.write(REG_BY_NAME["MODE"].offset, value):
            self.errors.append(f"MODE = {value} after the escalation answered PSLVERR")
        stored = await self.read("MODE")
        if stored != value:
            self.errors.append(f"MODE reads {stored} after a write of {value} following the "
                               f"escalation")
        await ClockCycles(cocotb.top.clk_i, HOLD_CYCLES)
        after = await self.read("STATUS")
        if after != status:
            self.errors.append(f"STATUS {after:#x} after a MODE write following the escalation, "
                               f"{status:#x} before it")

    def core_checks(self):
        """No restore write, pc_load, inv_req or resume after the escalation,
        and none at all when the sequence never reached its restore step."""
        monitor = self.monitor
        escalation = monitor.escalation.cycle
        since = escalation if self.change == "entry_inv" else self.write_cycle
        for core in range(2):
            events = [event for event in monitor.restore_events[core] if event[0] > since]
            if events:
                errors = [f"cycle {cycle}: {writes} writes pc_load {load} inv_req {inv}"
                          for cycle, writes, load, _, inv in events[:4]]
                when = "escalation" if since == escalation else "MODE write"
                self.errors.append(f"core{core} restore events after the {when}: {errors}")
            falls = [cycle for cycle in monitor.halt_falls[core] if cycle > self.write_cycle]
            if falls:
                self.errors.append(f"core{core} halt_req fell at cycles {falls[:4]} after the "
                                   f"MODE write")
            restore = restore_word(core)
            if not restore["halt_req"] or restore["halt_drain"]:
                self.errors.append(f"core{core} halt_req {restore['halt_req']} halt_drain "
                                   f"{restore['halt_drain']} after the escalation, expected 1 "
                                   f"and 0")
        escalation_halt = monitor.escalation
        if escalation_halt.lead_halt_cycle is None or escalation_halt.trail_halt_cycle is None:
            self.errors.append("halt_req not high on both cores after the escalation")
        self.errors += escalation_halt.halt_drops

    # -------------------------------------------------------------------------
    # Reset and a clean start
    # -------------------------------------------------------------------------

    async def reset_checks(self):
        dut = cocotb.top
        apb = self.env.apb
        errors = self.errors
        for core in self.env.cores:
            core.acknowledge = True
            core.invalidate = True
        await assert_reset(dut)
        await ClockCycles(dut.clk_i, 8)
        await release_reset(dut)
        await ReadOnly()
        if int(dut.fault_o.value) != FAULT_HEALTHY:
            errors.append(f"fault_o {dut.fault_o.value} after reset, expected 01")
        await RisingEdge(dut.clk_i)
        names = ("STATUS", "MODE", "SKEW", "ERR_INFO", "ERR_COUNT", "CNT_ESCALATE",
                 "CNT_ROLLBACK", "ROLLBACK_LOG", "ACK_TIMEOUT")
        values = {name: await self.read(name) for name in names}
        for name, value in values.items():
            reset = REG_BY_NAME[name].reset
            if value != reset:
                errors.append(f"{name} {value:#x} after reset, expected {reset:#x}")

        # Lockstep entry in mode 2
        monitor = LockstepMonitor(dut, self.skew)
        monitor.start()
        await apb.write_reg("SKEW", self.skew)
        await apb.write_pc("LOCK_PC", LOCK_PC)
        await apb.write_reg("MODE", MODE_ROLLBACK)
        monitor.expect_entry(self.skew)
        await apb.write_reg("CTRL", CTRL_START)
        status = await self.wait_running()
        await ClockCycles(dut.clk_i, SETTLE_CYCLES)
        if status != MODE_ROLLBACK | STATUS_RUNNING:
            errors.append(f"STATUS {status:#x} after START in mode 2 following the reset, "
                          f"expected mode 2 and RUNNING alone")
        for core in range(2):
            events = monitor.restore_events[core]
            loads = [event[3] for event in events if event[2]]
            if loads != [LOCK_PC] or sum(event[4] for event in events) != 1 or \
                    sum(event[1] for event in events) == 0:
                errors.append(f"core{core} lockstep entry after the reset gave pc_load "
                              f"{[hex(pc) for pc in loads]}, "
                              f"{sum(event[4] for event in events)} inv_req and "
                              f"{sum(event[1] for event in events)} register writes")
        falls = monitor.halt_falls
        if len(falls[0]) != 1 or len(falls[1]) != 1 or falls[1][0] - falls[0][0] != self.skew:
            errors.append(f"resumes after the entry at cycles {falls}, expected core1 "
                          f"{self.skew} cycles after core0")
        if int(dut.fault_o.value) != FAULT_HEALTHY or monitor.fault_values != {FAULT_HEALTHY}:
            errors.append(f"fault_o {dut.fault_o.value} after the entry following the reset")
        errors += monitor.errors[:8] + monitor.skew_summary()
        for index, core in enumerate(self.env.cores):
            errors += [f"core{index} after reset: {error}"
                       for error in core.errors[self.marks[index]:][:4]]
        monitor._task.cancel()


# -----------------------------------------------------------------------------
# Mismatch beside a switch at a boundary, with a program
# -----------------------------------------------------------------------------


@mode_test
class SwitchBoundaryEscalation(MismatchTest):
    """The stores program in mode 1 (KUN_PROG). Once a quarter of it has
    run and CNT_EPOCHS has risen, MODE is set to 2 and the trailing core
    presents a spurious fetch at once, so the fetch compare fails while the
    switch waits for its boundary. The run has the checks of LockMismatch
    (cause, field and source, both cores halted, only verified stores on
    AXI) and after the escalation STATUS with MODE_BUSY clear and RUNNING
    set, ROLLBACK_LOG and CNT_ROLLBACK at zero, and no restore write,
    pc_load, inv_req or resume on either core. When the fault pair rose
    within WAKE_CYCLES of the MODE write, no bank can have reached
    retention before detection, so STATUS[1:0] must still show mode 1.
    Otherwise it is only logged."""

    def make_config(self):
        program = os.environ.get("KUN_PROG", "stores")
        return TbConfig(programs=(program, program), seed=run_seed(),
                        latency=env_int("KUN_LATENCY", 40), stall=env_float("KUN_STALL", 0.3),
                        mode=MODE_DETECT)

    def arm(self):
        self.expected = (ERR_REQ_FETCH, FLD_FETCH_VLD, SRC_COMPARE)
        self.fault_step = None
        self.fire = False
        self.write_cycle = None
        self.injector = TransientFault(self.trail, lambda: self.monitor.cycle)
        self.injector.spurious_fetch(lambda: self.fire)
        self.switch_task = cocotb.start_soon(self.switch())
        return True

    async def switch(self):
        dut = cocotb.top
        steps = len(self.trace.steps)
        while self.lead.position < steps // 4:
            if self.lead.done:
                return
            await RisingEdge(dut.clk_i)
        baseline = await self.read("CNT_EPOCHS")
        for _ in range(EPOCH_READS):
            if await self.read("CNT_EPOCHS") > baseline:
                break
        else:
            self.errors.append(f"CNT_EPOCHS stayed at {baseline} for {EPOCH_READS} reads")
            return
        self.write_cycle = self.monitor.cycle
        await self.write("MODE", MODE_ROLLBACK)
        self.fire = True

    async def body(self):
        await super().body()
        if self.monitor.escalation.cycle is not None and self.write_cycle is not None:
            await self.change_checks()

    async def change_checks(self):
        dut = cocotb.top
        monitor = self.monitor
        escalation = monitor.escalation.cycle
        names = ("STATUS", "CNT_ROLLBACK", "ROLLBACK_LOG", "ERR_INFO", "CNT_EPOCHS")
        values = {name: await self.read(name) for name in names}
        effect = self.write_cycle + APB_EFFECT
        since = escalation - effect
        fired = self.injector.fired_cycle
        self.env.logger.info(f"MODE write in force from cycle {effect}, spurious fetch at "
                             f"cycle {fired}, fault pair 10 at cycle {escalation}, {since} "
                             f"cycles after the write: "
                             + ", ".join(f"{name} {value:#x}" for name, value in values.items()))
        if fired is None or fired <= effect:
            self.errors.append(f"spurious fetch at cycle {fired}, not after the MODE write in "
                               f"force from cycle {effect}, so the escalation was not inside "
                               f"the change")
        status = values["STATUS"]
        if status & (STATUS_MODE_BUSY | STATUS_RUNNING) != STATUS_RUNNING:
            self.errors.append(f"STATUS {status:#x} after the escalation, expected RUNNING set "
                               f"and MODE_BUSY clear")
        mode = status & STATUS_MODE
        if since <= WAKE_CYCLES and mode != MODE_DETECT:
            self.errors.append(f"STATUS[1:0] {mode} after an escalation {since} cycles after "
                               f"the MODE write, before any bank could reach retention, "
                               f"expected mode 1")
        elif since > WAKE_CYCLES:
            self.env.logger.info(f"STATUS[1:0] {mode}: the fault pair rose {since} cycles after "
                                 f"the MODE write, so the mode is not checked")
        if values["ROLLBACK_LOG"] or values["CNT_ROLLBACK"]:
            self.errors.append(f"ROLLBACK_LOG {values['ROLLBACK_LOG']:#010x} CNT_ROLLBACK "
                               f"{values['CNT_ROLLBACK']} after an escalation in mode 1")
        for core in range(2):
            events = [event for event in monitor.restore_events[core] if event[0] > escalation]
            falls = [cycle for cycle in monitor.halt_falls[core] if cycle > escalation]
            if events or falls:
                self.errors.append(f"core{core} restore events {events[:4]} and halt_req falls "
                                   f"{falls[:4]} after the escalation")
        if int(dut.fault_o.value) != FAULT_ESCALATED:
            self.errors.append(f"fault_o {dut.fault_o.value} at the end, expected 10")
