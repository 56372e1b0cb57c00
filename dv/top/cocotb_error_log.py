# =============================================================================
# cocotb_error_log.py
# Error log clears, healthy self-tests and the escalation hold
# =============================================================================

import os

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from cocotb_errors import (ERR_ACK_TIMEOUT, ERR_INFO_CHECKED, ESCALATE_SLACK, SRC_SEQUENCER,
                           TEST_CYCLES)
from cocotb_lockstep import LockProgram, env_int
from cocotb_startup import SPLIT_PCS, check_fetches, fill_pattern
from dv.tb import kun_types as kt
from dv.tb.axi_mem import RAM_BASE
from dv.tb.env import (CLOCK_PERIOD_PS, KunTest, TbConfig, assert_reset, release_reset,
                       run_seed)
from dv.tb.lockstep import FLD_NONE, LockstepMonitor, plain_stores
from dv.tb.ref_model import (CTRL_BUSERR_CLR, CTRL_CNT_CLR, CTRL_ERR_CLR, CTRL_SELFTEST,
                             CTRL_START, ERR_BUS_WRITE, ERR_INFO_VALID, ERR_SRC_BUS,
                             FAULT_ESCALATED, FAULT_HEALTHY, IRQ_BUS_ERR_BIT, MODE_DETECT,
                             MODE_ROLLBACK, REG_BY_NAME, RESP_DECERR, RESP_SLVERR,
                             STATUS_BUS_ERR, STATUS_ESCALATED, STATUS_MODE, STATUS_MODE_BUSY,
                             STATUS_RUNNING, STATUS_SELFTEST_BUSY, STATUS_SELFTEST_FAIL)

SETTLE_CYCLES = 20
STORE_CYCLES = 2_000
STORE_PC = 0x8000_1000
SELFTEST_READS = 1_000
HOLD_CYCLES = 300

# Write-error addresses, none of them in the testbench RAM or device, so
# that the slave answers each with an error. The upper bytes are set so
# that ERR_ADDR_HI and BUS_ERR_ADDR_HI carry address bits.
FIRST_ADDR = 0xA5_1234_5678
SECOND_ADDR = 0x3C_0000_0040
THIRD_ADDR = 0x5A_8765_4320
FOURTH_ADDR = 0x0F_F000_0008

CTRL_CLEARS = CTRL_ERR_CLR | CTRL_CNT_CLR | CTRL_BUSERR_CLR
ERR_INFO_FIELDS = 0x8000_FFFF


def log_test(cls):
    """Registers a test with a simulation-time watchdog of TEST_CYCLES."""
    return pyuvm.test(timeout_time=TEST_CYCLES * CLOCK_PERIOD_PS, timeout_unit="ps")(cls)


# -----------------------------------------------------------------------------
# Error log and its clears in split mode
# -----------------------------------------------------------------------------


class SplitIdleTest(KunTest):
    def make_config(self):
        return TbConfig(seed=run_seed(), stall=0.3, latency=40)

    async def read(self, name):
        return await self.env.apb.read_reg(name)

    async def registers(self, *names):
        return {name: await self.read(name) for name in names}

    async def ctrl(self, bits, strb=0xF):
        if await self.env.apb.write(REG_BY_NAME["CTRL"].offset, bits, strb):
            self.errors.append(f"CTRL write {bits:#x} strb {strb:04b} answered PSLVERR")

    def irq_bits(self):
        dut = cocotb.top
        return [int(getattr(dut, f"core{core}_irq_o").value) >> IRQ_BUS_ERR_BIT & 1
                for core in range(2)]


@log_test
class ErrorLogClears(SplitIdleTest):
    """Four store write errors in split mode, two from each core, with the
    CTRL clears between them. ERR_INFO and ERR_ADDR keep the first error
    since reset or ERR_CLR and BUS_ERR_ADDR the latest, ERR_COUNT counts
    each. ERR_CLR, BUSERR_CLR and CNT_CLR each clear only their own
    registers, and a CTRL write whose strobes leave out byte 0 clears
    nothing."""

    async def body(self):
        await self.start_split()
        await self.wait_running()
        errors = self.errors

        # First error, from core 0
        await self.failing_store(0, FIRST_ADDR, RESP_SLVERR)
        values = await self.log_values()
        errors += self.log_errors("first error", values, first=FIRST_ADDR, count=1,
                                  latest=FIRST_ADDR, bus_err=1)

        # CTRL clears with byte 0 not strobed
        cycles = await self.read("CNT_CYCLES")
        for strb in (0b1110, 0b0000):
            await self.ctrl(CTRL_CLEARS | CTRL_CLEARS << 8 | CTRL_CLEARS << 16 | CTRL_CLEARS << 24,
                            strb)
        await ClockCycles(cocotb.top.clk_i, 4)
        values = await self.log_values()
        errors += self.log_errors("CTRL clears without byte 0 strobed", values, first=FIRST_ADDR,
                                  count=1, latest=FIRST_ADDR, bus_err=1)
        if values["CNT_CYCLES"] <= cycles:
            errors.append(f"CNT_CYCLES {values['CNT_CYCLES']} after a CTRL.CNT_CLR write without "
                          f"byte 0 strobed, {cycles} before it")

        # Second error, from core 1: the first stays logged
        await self.failing_store(1, SECOND_ADDR, RESP_DECERR)
        values = await self.log_values()
        errors += self.log_errors("second error", values, first=FIRST_ADDR, count=2,
                                  latest=SECOND_ADDR, bus_err=1)

        # ERR_CLR leaves STATUS.BUS_ERR, its interrupt and the counters
        cycles = values["CNT_CYCLES"]
        await self.ctrl(CTRL_ERR_CLR)
        values = await self.log_values()
        errors += self.log_errors("ERR_CLR", values, first=None, count=0, latest=SECOND_ADDR,
                                  bus_err=1)
        if values["ROLLBACK_LOG"]:
            errors.append(f"ROLLBACK_LOG {values['ROLLBACK_LOG']:#x} after ERR_CLR")
        if values["CNT_CYCLES"] <= cycles:
            errors.append(f"CNT_CYCLES {values['CNT_CYCLES']} after ERR_CLR, {cycles} before it")

        # Third error, from core 0: logged as the first after the clear
        await self.failing_store(0, THIRD_ADDR, RESP_SLVERR)
        values = await self.log_values()
        errors += self.log_errors("third error", values, first=THIRD_ADDR, count=1,
                                  latest=THIRD_ADDR, bus_err=1)

        # BUSERR_CLR leaves the error log
        await self.ctrl(CTRL_BUSERR_CLR)
        values = await self.log_values()
        errors += self.log_errors("BUSERR_CLR", values, first=THIRD_ADDR, count=1,
                                  latest=THIRD_ADDR, bus_err=0)

        # Fourth error, from core 1: BUS_ERR and the interrupt rise again
        await self.failing_store(1, FOURTH_ADDR, RESP_SLVERR)
        values = await self.log_values()
        errors += self.log_errors("fourth error", values, first=THIRD_ADDR, count=2,
                                  latest=FOURTH_ADDR, bus_err=1)

        # CNT_CLR leaves the error log and BUS_ERR
        await self.ctrl(CTRL_CNT_CLR)
        after = await self.registers("CNT_CYCLES", "CNT_GATED")
        values = await self.log_values()
        errors += self.log_errors("CNT_CLR", values, first=THIRD_ADDR, count=2,
                                  latest=FOURTH_ADDR, bus_err=1)
        # The first read after the clear starts two cycles after it and
        # the second three cycles later
        if after["CNT_CYCLES"] > SETTLE_CYCLES or after["CNT_GATED"] > SETTLE_CYCLES:
            errors.append(f"CNT_CYCLES {after['CNT_CYCLES']} and CNT_GATED {after['CNT_GATED']} "
                          f"read right after CNT_CLR")
        for index, core in enumerate(self.env.cores):
            errors += [f"core{index}: {error}" for error in core.errors]
        if int(cocotb.top.fault_o.value) != FAULT_HEALTHY:
            errors.append(f"fault_o {cocotb.top.fault_o.value} in split mode after write errors")

    async def failing_store(self, core, addr, resp):
        """One eight-byte store on core's data port, answered resp by the
        slave of the core's own AXI set."""
        dut = cocotb.top
        image = self.env.sets[core].image
        image.fail_next_write(addr, resp=resp)
        before = len(image.write_log)
        prefix = f"core{core}_"
        valid = getattr(dut, prefix + "dreq_valid_i")
        ready = getattr(dut, prefix + "dreq_ready_o")
        getattr(dut, prefix + "dreq_i").value = kt.DREQ.pack(
            op=kt.DOP_STORE, addr=addr, size=3, data=addr * 0x0101 & (2**64 - 1), pc=STORE_PC)
        valid.value = 1
        for _ in range(STORE_CYCLES):
            await RisingEdge(dut.clk_i)
            if int(ready.value):
                break
        else:
            self.errors.append(f"core{core} store to {addr:#x} not taken within {STORE_CYCLES} "
                               f"cycles")
        valid.value = 0
        getattr(dut, prefix + "dreq_i").value = 0
        for _ in range(STORE_CYCLES):
            if len(image.write_log) > before:
                break
            await RisingEdge(dut.clk_i)
        else:
            self.errors.append(f"store to {addr:#x} on core{core} not written within "
                               f"{STORE_CYCLES} cycles")
            return
        record = image.write_log[before]
        if record.addr != addr or record.resp != resp:
            self.errors.append(f"core{core} store written to {record.addr:#x} with response "
                               f"{record.resp}, expected {addr:#x} and {resp}")
        await ClockCycles(dut.clk_i, SETTLE_CYCLES)

    async def log_values(self):
        values = await self.registers("STATUS", "ERR_INFO", "ERR_ADDR_LO", "ERR_ADDR_HI",
                                      "ERR_COUNT", "BUS_ERR_ADDR_LO", "BUS_ERR_ADDR_HI",
                                      "ROLLBACK_LOG", "CNT_CYCLES")
        await ReadOnly()
        values["irq"] = self.irq_bits()
        await RisingEdge(cocotb.top.clk_i)
        return values

    def log_errors(self, when, values, first, count, latest, bus_err):
        """first and latest are the expected ERR_ADDR and BUS_ERR_ADDR, and
        first is None for a cleared log."""
        errors = []
        shown = ", ".join(f"{name} {value:#x}" for name, value in values.items() if name != "irq")
        self.env.logger.info(f"{when}: {shown}, irq_o[3] {values['irq']}")
        info = values["ERR_INFO"]
        err_addr = values["ERR_ADDR_LO"] | values["ERR_ADDR_HI"] << 32
        if first is None:
            if info or err_addr:
                errors.append(f"{when}: ERR_INFO {info:#010x} ERR_ADDR {err_addr:#x}, expected "
                              f"both cleared")
        else:
            want = ERR_INFO_VALID | ERR_BUS_WRITE | FLD_NONE << 4 | ERR_SRC_BUS << 12
            if info & ERR_INFO_FIELDS != want:
                errors.append(f"{when}: ERR_INFO {info:#010x}, expected VALID, cause "
                              f"{ERR_BUS_WRITE}, field and epoch 0 and source {ERR_SRC_BUS}")
            if err_addr != first:
                errors.append(f"{when}: ERR_ADDR {err_addr:#x}, expected the first error's "
                              f"AWADDR {first:#x}")
        if values["ERR_COUNT"] != count:
            errors.append(f"{when}: ERR_COUNT {values['ERR_COUNT']}, expected {count}")
        bus_addr = values["BUS_ERR_ADDR_LO"] | (values["BUS_ERR_ADDR_HI"] & 0xFF) << 32
        epoch = values["BUS_ERR_ADDR_HI"] >> 8 & 0xF
        if bus_addr != latest or epoch:
            errors.append(f"{when}: BUS_ERR_ADDR {bus_addr:#x} epoch {epoch}, expected the "
                          f"latest error's AWADDR {latest:#x} and epoch 0")
        status = values["STATUS"]
        if bool(status & STATUS_BUS_ERR) != bool(bus_err):
            errors.append(f"{when}: STATUS {status:#x}, expected BUS_ERR {bus_err}")
        if status & STATUS_ESCALATED:
            errors.append(f"{when}: STATUS {status:#x} shows ESCALATED in split mode")
        if values["irq"] != [bus_err, bus_err]:
            errors.append(f"{when}: irq_o[3] of the cores {values['irq']}, expected {bus_err} on "
                          f"both with IRQ_EN[0] set")
        return errors


# -----------------------------------------------------------------------------
# Comparator self-test without a fault
# -----------------------------------------------------------------------------


async def run_selftest(test, label):
    """Starts the self-test and reads STATUS until SELFTEST_BUSY falls.
    Returns the STATUS reads, or None if it never falls."""
    await test.env.apb.write_reg("CTRL", CTRL_SELFTEST)
    reads = []
    for _ in range(SELFTEST_READS):
        status = await test.env.apb.read_reg("STATUS")
        reads.append(status)
        if not status & STATUS_SELFTEST_BUSY:
            break
    else:
        test.errors.append(f"{label}: SELFTEST_BUSY still set {SELFTEST_READS} STATUS reads "
                           f"after CTRL.SELFTEST")
        return None
    status = reads[-1]
    if status & (STATUS_SELFTEST_FAIL | STATUS_ESCALATED):
        test.errors.append(f"{label}: STATUS {status:#x} after a self-test without a fault, "
                           f"expected SELFTEST_FAIL and ESCALATED clear")
    busy = sum(1 for value in reads if value & STATUS_SELFTEST_BUSY)
    test.env.logger.info(f"{label}: SELFTEST_BUSY seen in {busy} STATUS reads, then "
                         f"{status:#x}")
    return reads


async def healthy_log_errors(test, label):
    errors = []
    values = {name: await test.env.apb.read_reg(name)
              for name in ("ERR_INFO", "ERR_COUNT", "CNT_MISMATCH", "CNT_ESCALATE")}
    for name, value in values.items():
        if value:
            errors.append(f"{label}: {name} {value:#x} after self-tests without a fault")
    return errors


@log_test
class SelfTestSplit(SplitIdleTest):
    """Two comparator self-tests in split mode while both cores fetch. The
    checking clock is gated in split mode, so it must open for the
    self-test. Each self-test ends without SELFTEST_FAIL, error or
    escalation, and the fetches are answered as in split mode."""

    async def body(self):
        dut = cocotb.top
        for index, core in enumerate(self.env.cores):
            fill_pattern(self.env.sets[index].image, index + 1)
            base = SPLIT_PCS[index] & ~0x3F
            core.fetch_lines = [base + 64 * line for line in range(48)]
        cocotb.start_soon(self.watch_fault_pair(FAULT_HEALTHY))
        await self.start_split(SPLIT_PCS)
        await self.wait_running()

        for number in range(2):
            before = await self.registers("CNT_CYCLES", "CNT_GATED")
            reads = await run_selftest(self, f"split self-test {number}")
            after = await self.registers("CNT_CYCLES", "CNT_GATED")
            cycles = after["CNT_CYCLES"] - before["CNT_CYCLES"]
            gated = after["CNT_GATED"] - before["CNT_GATED"]
            self.env.logger.info(f"split self-test {number}: {cycles} cycles, {gated} gated")
            if reads is not None and gated >= cycles:
                self.errors.append(f"split self-test {number}: CNT_GATED rose by {gated} over "
                                   f"{cycles} cycles, so the checking clock never opened for it")
            if reads is not None and reads[-1] & (STATUS_MODE | STATUS_RUNNING) != STATUS_RUNNING:
                self.errors.append(f"split self-test {number}: STATUS {reads[-1]:#x}, expected "
                                   f"split mode and RUNNING")

        for _ in range(400):
            if all(len(core.completed) >= len(core.fetch_lines) for core in self.env.cores):
                break
            await ClockCycles(dut.clk_i, 10)
        self.errors += await healthy_log_errors(self, "split")
        for index, core in enumerate(self.env.cores):
            self.errors += core.errors
            if len(core.completed) != len(core.fetch_lines):
                self.errors.append(f"core{index}: {len(core.completed)} of "
                                   f"{len(core.fetch_lines)} fetches answered")
            check_fetches(core, self.env.sets[index].image, self.errors)


@log_test
class SelfTestLive(LockProgram):
    """A store-heavy program in lockstep (KUN_MODE 1 or 2) with a
    comparator self-test started a third of the way in and another at two
    thirds. The self-test must not disturb the comparison of the live
    requests, so the program runs as in LockProgram, with no mismatch,
    and each self-test ends without SELFTEST_FAIL."""

    default_program = "stores"

    async def start_lockstep(self, pc=None):
        mode = env_int("KUN_MODE", MODE_DETECT)
        pc = self.env.cores[0].entry if pc is None else pc
        await self.program_device_range()
        await self.env.apb.write_pc("LOCK_PC", pc)
        await self.write("SKEW", self.skew)
        await self.write("MODE", mode)
        self.monitor.expect_entry(self.skew)
        await self.write("CTRL", CTRL_START)
        status = await self.wait_running()
        if status & STATUS_MODE != mode:
            self.errors.append(f"STATUS {status:#x} after START, expected mode {mode}")

    async def body(self):
        self.setup()
        await self.start_lockstep()
        self.selftests = 0
        starter = cocotb.start_soon(self.selftests_in_program())
        finished = await self.wait_done([self.lead, self.trail])
        await self.until_started(starter)
        await self.wait_drained(len(plain_stores(self.trace)) if finished else 0)
        await self.final_checks(finished)
        self.errors += await healthy_log_errors(self, "lockstep")
        status = await self.read("STATUS")
        if status & (STATUS_SELFTEST_BUSY | STATUS_SELFTEST_FAIL):
            self.errors.append(f"STATUS {status:#x} at the end, expected SELFTEST_BUSY and "
                               f"SELFTEST_FAIL clear")
        if self.selftests != 2:
            self.errors.append(f"{self.selftests} self-tests ran within the program, expected 2")

    async def until_started(self, starter):
        for _ in range(SELFTEST_READS):
            if starter.done():
                return
            await ClockCycles(cocotb.top.clk_i, 10)
        starter.cancel()

    async def selftests_in_program(self):
        dut = cocotb.top
        steps = len(self.trace.steps)
        for number, part in enumerate((steps // 3, 2 * steps // 3)):
            while self.lead.position < part:
                if self.lead.done:
                    return
                await RisingEdge(dut.clk_i)
            await run_selftest(self, f"self-test {number} at step {self.lead.position}")
            self.selftests += 1


# -----------------------------------------------------------------------------
# Registers after an escalation
# -----------------------------------------------------------------------------


ACK_TIMEOUT = 64
ESCALATION_LIMIT = 4_000


@log_test
class EscalationHold(SplitIdleTest):
    """Core 1 never answers the invalidate of a lockstep entry, at START
    in mode 1 (KUN_PHASE=start) or on a change from split mode
    (KUN_PHASE=change), so the block escalates with cause 11 ACK_TIMEOUT
    cycles after inv_req. The escalation ends the start or change:
    MODE_BUSY falls and RUNNING shows whether the cores had been released.
    Afterwards MODE and SKEW writes only store their value, START is
    ignored, and neither ERR_CLR nor CNT_CLR clears STATUS.ESCALATED or
    the fault pair. A reset then clears the escalation, and split mode
    starts as usual."""

    async def body(self):
        dut = cocotb.top
        apb = self.env.apb
        phase = os.environ.get("KUN_PHASE", "start")
        skew = env_int("KUN_SKEW", 2)
        cores = self.env.cores
        monitor = LockstepMonitor(dut, skew)
        monitor.start()
        self.monitor = monitor
        await apb.write_reg("ACK_TIMEOUT", ACK_TIMEOUT)
        await apb.write_reg("SKEW", skew)
        released = phase == "change"
        if released:
            await self.start_split()
            await self.wait_running()
            await ClockCycles(dut.clk_i, 50)
        cores[1].invalidate = False
        await apb.write_pc("LOCK_PC", RAM_BASE)
        await apb.write_reg("MODE", MODE_DETECT)
        if not released:
            await apb.write_reg("CTRL", CTRL_START)
        for _ in range(ESCALATION_LIMIT):
            if monitor.escalation.cycle is not None:
                break
            await RisingEdge(dut.clk_i)
        else:
            self.errors.append(f"no escalation within {ESCALATION_LIMIT} cycles with core 1 "
                               f"withholding inv_ack")
            return
        await ClockCycles(dut.clk_i, HOLD_CYCLES)
        errors = self.errors
        escalation = monitor.escalation.cycle

        # Escalation on the invalidate acknowledge
        invalidates = [event[0] for event in monitor.restore_events[1] if event[4]]
        if not invalidates:
            errors.append("core 1 got no inv_req before the escalation")
        else:
            delay = escalation - invalidates[-1]
            self.env.logger.info(f"inv_req at cycle {invalidates[-1]}, fault pair 10 at cycle "
                                 f"{escalation}, {delay} cycles later")
            if not ACK_TIMEOUT <= delay <= ACK_TIMEOUT + ESCALATE_SLACK:
                errors.append(f"fault pair rose {delay} cycles after core 1's inv_req, expected "
                              f"{ACK_TIMEOUT} to {ACK_TIMEOUT + ESCALATE_SLACK} with "
                              f"ACK_TIMEOUT {ACK_TIMEOUT}")
        values = await self.registers("STATUS", "ERR_INFO", "ERR_COUNT", "CNT_ESCALATE")
        info = values["ERR_INFO"]
        want = ERR_INFO_VALID | ERR_ACK_TIMEOUT | FLD_NONE << 4 | SRC_SEQUENCER << 12
        if info & ERR_INFO_CHECKED != want:
            errors.append(f"ERR_INFO {info:#010x}, expected VALID, cause {ERR_ACK_TIMEOUT}, "
                          f"field 0 and source {SRC_SEQUENCER}")

        # The invalidate comes after step 2 of the entry, so the new mode is
        # shown and the escalation leaves it
        status = values["STATUS"]
        running = STATUS_RUNNING if released else 0
        if status & (STATUS_MODE | STATUS_ESCALATED | STATUS_MODE_BUSY | STATUS_RUNNING) != \
                MODE_DETECT | STATUS_ESCALATED | running:
            errors.append(f"STATUS {status:#x} after the escalation, expected mode "
                          f"{MODE_DETECT}, ESCALATED, MODE_BUSY clear and RUNNING "
                          f"{int(released)}")
        if values["CNT_ESCALATE"] != 1:
            errors.append(f"CNT_ESCALATE {values['CNT_ESCALATE']}, expected 1")
        self.env.logger.info(f"after the escalation STATUS {status:#x} ERR_INFO {info:#010x} "
                             f"ERR_COUNT {values['ERR_COUNT']}")

        # MODE and SKEW store their value, START is ignored
        marks = [len(monitor.restore_events[core]) for core in range(2)]
        falls = [len(monitor.halt_falls[core]) for core in range(2)]
        for name, value in (("MODE", MODE_ROLLBACK), ("SKEW", 4), ("MODE", 0), ("SKEW", 1)):
            if await apb.write(REG_BY_NAME[name].offset, value):
                errors.append(f"{name} = {value} after the escalation answered PSLVERR")
            stored = await self.read(name)
            if stored != value:
                errors.append(f"{name} reads {stored} after a write of {value} following the "
                              f"escalation")
        await apb.write_reg("CTRL", CTRL_START)
        await ClockCycles(dut.clk_i, HOLD_CYCLES)
        for core in range(2):
            later = monitor.restore_events[core][marks[core]:]
            if later:
                errors.append(f"core{core} restore events after the escalation: {later[:4]}")
            if len(monitor.halt_falls[core]) != falls[core]:
                errors.append(f"core{core} halt_req fell after the escalation")
            restore = kt.RESTORE.unpack(int(getattr(dut, f"core{core}_restore_o").value))
            if not restore["halt_req"] or restore["halt_drain"]:
                errors.append(f"core{core} halt_req {restore['halt_req']} halt_drain "
                              f"{restore['halt_drain']} after the escalation, expected 1 and 0")
        status = await self.read("STATUS")
        if status & (STATUS_MODE | STATUS_ESCALATED | STATUS_MODE_BUSY | STATUS_RUNNING) != \
                MODE_DETECT | STATUS_ESCALATED | running:
            errors.append(f"STATUS {status:#x} after MODE, SKEW and START writes following the "
                          f"escalation, expected it unchanged with mode {MODE_DETECT}")

        # ERR_CLR and CNT_CLR leave the escalation
        await apb.write_reg("CTRL", CTRL_ERR_CLR)
        values = await self.registers("STATUS", "ERR_INFO", "ERR_COUNT")
        if values["ERR_INFO"] or values["ERR_COUNT"]:
            errors.append(f"ERR_INFO {values['ERR_INFO']:#010x} ERR_COUNT {values['ERR_COUNT']} "
                          f"after ERR_CLR")
        await apb.write_reg("CTRL", CTRL_CNT_CLR)
        await ClockCycles(dut.clk_i, 50)
        values.update(await self.registers("CNT_ESCALATE"))
        status = await self.read("STATUS")
        if values["CNT_ESCALATE"]:
            errors.append(f"CNT_ESCALATE {values['CNT_ESCALATE']} after CNT_CLR with the "
                          f"escalation held, which has no new rising edge")
        if not status & STATUS_ESCALATED or not values["STATUS"] & STATUS_ESCALATED:
            errors.append(f"STATUS {values['STATUS']:#x} after ERR_CLR and {status:#x} after "
                          f"CNT_CLR, ESCALATED must hold until reset")
        if int(dut.fault_o.value) != FAULT_ESCALATED or monitor.fault_values != \
                {FAULT_HEALTHY, FAULT_ESCALATED}:
            errors.append(f"fault_o {dut.fault_o.value} after the clears, values "
                          f"{sorted(monitor.fault_values)}, expected 10 held until reset")
        errors += monitor.escalation.halt_drops + monitor.errors[:8]
        monitor._task.cancel()

        # Reset clears the escalation
        cores[1].invalidate = True
        await assert_reset(dut)
        await ClockCycles(dut.clk_i, 8)
        await release_reset(dut)
        await ReadOnly()
        if int(dut.fault_o.value) != FAULT_HEALTHY:
            errors.append(f"fault_o {dut.fault_o.value} after reset, expected 01")
        await RisingEdge(dut.clk_i)
        values = await self.registers("STATUS", "ERR_INFO", "ERR_COUNT", "CNT_ESCALATE", "MODE",
                                      "SKEW")
        want = {"STATUS": 0, "ERR_INFO": 0, "ERR_COUNT": 0, "CNT_ESCALATE": 0, "MODE": 0,
                "SKEW": REG_BY_NAME["SKEW"].reset}
        for name, value in want.items():
            if values[name] != value:
                errors.append(f"{name} {values[name]:#x} after reset, expected {value:#x}")
        resumes = [core.resume_cycle for core in cores]
        await self.start_split()
        await self.wait_running()
        await ClockCycles(dut.clk_i, 20)
        if any(core.resume_cycle == before for core, before in zip(cores, resumes)):
            errors.append("split START after the reset did not release both cores")
        if int(dut.fault_o.value) != FAULT_HEALTHY:
            errors.append(f"fault_o {dut.fault_o.value} in split mode after the reset")
        for index, core in enumerate(cores):
            errors += [f"core{index}: {error}" for error in core.errors]

