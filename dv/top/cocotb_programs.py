# =============================================================================
# cocotb_programs.py
# Split-mode programs, bus errors and reset under program traffic
# =============================================================================

import os
import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from dv.tb.env import KunTest, TbConfig, assert_reset, run_seed
from dv.tb.ref_model import (ERR_BUS_WRITE, ERR_INFO_VALID, ERR_SRC_BUS, FAULT_HEALTHY,
                             IRQ_BUS_ERR_BIT, REG_BY_NAME, STATUS_BUS_ERR)

from cocotb_reset import release_reset_checked, reset_violations
from cocotb_targets import SplitBanks


def env_config():
    programs = (os.environ.get("KUN_PROG0") or None, os.environ.get("KUN_PROG1") or None)
    return TbConfig(
        programs=programs,
        seed=run_seed(),
        latency=int(os.environ.get("KUN_LATENCY", 40)),
        stall=float(os.environ.get("KUN_STALL", 0.3)),
        exclusive_monitor=os.environ.get("KUN_EXCL", "1") != "0",
        exclusive_fail=float(os.environ.get("KUN_XFAIL", 0)),
    )


class ProgramTest(KunTest):
    def make_config(self):
        return env_config()

    def extra_checks(self):
        errors = self.program_errors()
        if self.cfg.exclusive_fail:
            refused = sum(1 for axi_set in self.env.sets for record in axi_set.image.write_log
                          if record.exclusive and record.resp == 0)
            if not refused:
                errors.append("no exclusive write was refused, so no AMO retry was exercised")
        return errors


@pyuvm.test()
class SplitPrograms(ProgramTest):
    """Both cores run their own programs in split mode. Load values are
    checked by the core models, memory, write order and device reads by
    the scoreboards."""

    async def body(self):
        cocotb.start_soon(self.watch_fault_pair(FAULT_HEALTHY))
        banks = SplitBanks(cocotb.top)
        await self.run_programs()
        await self.measure_gating()
        banks.report()

    async def measure_gating(self):
        """Split-mode target: checking units clock-gated for 99% of cycles."""
        cycles = await self.env.apb.read_reg("CNT_CYCLES")
        gated = await self.env.apb.read_reg("CNT_GATED")
        share = gated / cycles if cycles else 0.0
        cocotb.top._log.info(f"GATING split mode: {gated} of {cycles} cycles gated ({100 * share:.2f}%)")
        if share < 0.99:
            self.errors.append(f"checking clock gated for {100 * share:.2f}% of cycles, "
                                     "below the 99% target")


# -----------------------------------------------------------------------------
# Write errors
# -----------------------------------------------------------------------------


def unread_store(trace, symbols, prefer="kun_result"):
    """A store whose bytes no later instruction loads, so that losing it
    changes no load value. The store of the symbol prefer is taken if any."""
    stores = trace.stores()
    loads = []
    for step in trace.steps:
        access = step.access
        if access is not None and access.op in (0, 2, 3) and not access.faults:
            loads.append((step.index, access.addr, 1 << access.size))
    target = symbols.get(prefer)
    candidates = [s for s in stores if s[1] == target] if target is not None else []
    if prefer != "kun_result" or not candidates:
        candidates = stores[len(stores) // 2:]
    for index, addr, size, _ in candidates:
        width = 1 << size
        if addr % 8 + width > 8:
            continue
        if any(later > index and start < addr + width and addr < start + length
               for later, start, length in loads):
            continue
        return index, addr, size
    raise AssertionError("no store without a later load in the program")


class WriteErrorTest(ProgramTest):
    target_core = 0
    prefer = "kun_result"
    irq_enable = 1

    async def body(self):
        dut = cocotb.top
        cocotb.start_soon(self.watch_fault_pair(FAULT_HEALTHY))
        core = self.env.cores[self.target_core]
        index, addr, size = unread_store(core.trace, core.symbols, self.prefer)
        earlier = sum(1 for step, start, width, _ in core.trace.stores()
                      if step < index and start <= addr < start + (1 << width))
        self.env.sets[self.target_core].image.fail_next_write(addr, skip=earlier)
        self.env.boards[self.target_core].failed_steps = (index,)
        cocotb.start_soon(self.watch_irq())
        if not self.irq_enable:
            await self.env.apb.write_reg("IRQ_EN", 0)
            self.env.regs.write(0x014, 0)
        await self.run_programs()
        image = self.env.sets[self.target_core].image
        failed = [r for r in image.write_log if r.resp == 2]
        if len(failed) != 1:
            self.errors.append(f"{len(failed)} writes answered SLVERR, expected the one at {addr:#x}")
            return
        awaddr = failed[0].addr
        self.env.regs.write_error(awaddr)
        await self.check_error_registers(awaddr)

        # Interrupt follows STATUS.BUS_ERR and IRQ_EN[0] on both cores
        await self.expect_irq(self.irq_enable, "after the write error")
        await self.apb_write("IRQ_EN", 1)
        await self.expect_irq(1, "with IRQ_EN set")
        await self.apb_write("IRQ_EN", 0)
        await self.expect_irq(0, "with IRQ_EN clear")
        await self.apb_write("IRQ_EN", 1)
        await self.apb_write("CTRL", 1 << 4)
        await self.expect_irq(0, "after BUSERR_CLR")
        status = await self.env.apb.read_reg("STATUS")
        if status & STATUS_BUS_ERR:
            self.errors.append(f"STATUS.BUS_ERR still set after BUSERR_CLR ({status:#x})")
        if int(dut.fault_o.value) != FAULT_HEALTHY:
            self.errors.append(f"fault_o {dut.fault_o.value} in split mode after a write error")

    async def apb_write(self, name, value):
        await self.env.apb.write_reg(name, value)
        self.env.regs.write(REG_BY_NAME[name].offset, value)

    async def check_error_registers(self, awaddr):
        """Error log after a write error in split mode (Fault Pair, Error
        Logs)."""
        apb = self.env.apb
        status = await apb.read_reg("STATUS")
        if not status & STATUS_BUS_ERR:
            self.errors.append(f"STATUS.BUS_ERR clear after a write error ({status:#x})")
        for name in ("BUS_ERR_ADDR_LO", "BUS_ERR_ADDR_HI"):
            value = await apb.read_reg(name)
            want, _ = self.env.regs.read(REG_BY_NAME[name].offset)
            if value != want:
                shown = "no value" if want is None else f"{want:#x}"
                self.errors.append(f"{name} {value:#x}, the register model gives {shown} for "
                                   f"the write error at {awaddr:#x}")
        info = await apb.read_reg("ERR_INFO")
        want = ERR_INFO_VALID | ERR_BUS_WRITE | (ERR_SRC_BUS << 12)
        if info != want:
            self.errors.append(f"ERR_INFO {info:#010x}, expected {want:#010x} "
                               f"(VALID, cause ERR_BUS_WRITE, source bus)")
        low = await apb.read_reg("ERR_ADDR_LO")
        high = await apb.read_reg("ERR_ADDR_HI")
        if low != awaddr & 0xFFFF_FFFF or high != (awaddr >> 32) & 0xFF:
            self.errors.append(f"ERR_ADDR {high:#x}_{low:08x}, expected {awaddr:#x}")
        count = await apb.read_reg("ERR_COUNT")
        if count != 1:
            self.errors.append(f"ERR_COUNT {count}, expected 1")

    async def expect_irq(self, value, when):
        dut = cocotb.top
        await ClockCycles(dut.clk_i, 4)
        await ReadOnly()
        for core in range(2):
            irq = int(getattr(dut, f"core{core}_irq_o").value)
            if (irq >> IRQ_BUS_ERR_BIT) & 1 != value:
                self.errors.append(f"core{core}_irq_o[3] = {(irq >> 3) & 1} {when}, expected {value}")
        await RisingEdge(dut.clk_i)

    async def watch_irq(self):
        """irq_o[3] never rises before the write error's response."""
        dut = cocotb.top
        image = self.env.sets[self.target_core].image
        while True:
            await RisingEdge(dut.clk_i)
            failed = any(r.resp == 2 for r in image.write_log)
            if failed:
                return
            for core in range(2):
                if int(getattr(dut, f"core{core}_irq_o").value) >> IRQ_BUS_ERR_BIT & 1:
                    self.errors.append(f"core{core}_irq_o[3] high before any write error")
                    return


@pyuvm.test()
class WriteErrorLastStore(WriteErrorTest):
    """SLVERR on core 0's store of its result word: logged, STATUS.BUS_ERR
    set, bus-error interrupt on both cores, cleared by BUSERR_CLR, fault
    pair stays 01."""


@pyuvm.test()
class WriteErrorMidProgram(WriteErrorTest):
    """SLVERR on a store in the middle of core 1's program with IRQ_EN[0]
    clear: logged, no interrupt until IRQ_EN[0] is set."""

    target_core = 1
    prefer = "none"
    irq_enable = 0


# -----------------------------------------------------------------------------
# Reset under program traffic
# -----------------------------------------------------------------------------


@pyuvm.test()
class ResetMidProgram(ProgramTest):
    """Reset while both programs run, with AXI transactions and an APB
    access in flight. The memories are loaded again, as after a system
    reset, and both programs then run to completion."""

    async def body(self):
        dut = cocotb.top
        rng = random.Random(self.cfg.seed)
        await self.program_device_range()
        pcs = tuple(core.entry for core in self.env.cores)
        await self.start_split(pcs)
        await self.wait_running()
        delay = rng.randrange(300, 1500)
        for _ in range(delay):
            await RisingEdge(dut.clk_i)
        apb_task = cocotb.start_soon(self.env.apb.read(0x138))
        await RisingEdge(dut.clk_i)
        busy = sum(s.data.outstanding_reads + s.data.outstanding_writes + s.fetch.outstanding_reads
                   for s in self.env.sets)
        if busy == 0:
            self.errors.append("no AXI transaction in flight at reset")
        await assert_reset(dut)
        await ReadOnly()
        found = reset_violations(dut)
        if found:
            self.errors.append("at reset assertion: " + "; ".join(found[:8]))
        await RisingEdge(dut.clk_i)
        apb_task.cancel()
        self.env.apb.idle()
        self.env.apb.lock = type(self.env.apb.lock)()
        for index, axi_set in enumerate(self.env.sets):
            axi_set.reset()
            image = axi_set.image
            image.ram[:] = bytes(len(image.ram))
            image.device.store[:] = bytes(len(image.device.store))
            image.device.read_counts.clear()
            image.write_log.clear()
            image.read_log.clear()
            image.reservations.clear()
            self.env.cores[index].load(image)
        for cycle in range(8):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            found = reset_violations(dut)
            if found:
                self.errors.append(f"reset cycle {cycle}: " + "; ".join(found[:8]))
                break
        await release_reset_checked(dut, self.errors)
        value, slverr, waits = await self.env.apb.transfer(0x000)
        if value != 0x4B55_0100 or slverr or waits != 1:
            self.errors.append(f"first APB read after reset: {value:#x} PSLVERR {int(slverr)} "
                               f"waits {waits}")
        self.env.regs.reset()
        cocotb.start_soon(self.watch_fault_pair(FAULT_HEALTHY))
        await self.run_programs()

