# =============================================================================
# cocotb_reset.py
# Reset in mid-traffic and the first cycle after reset
# =============================================================================

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from dv.tb import kun_types as kt
from dv.tb.env import TbConfig, assert_reset, release_reset, run_seed
from dv.tb.ref_model import FAULT_HEALTHY, REG_BY_NAME

from cocotb_startup import SPLIT_PCS, StartTest, check_fetches

AXI_VALIDS = {
    "m0f": ("arvalid_o", "rready_o"),
    "m1f": ("arvalid_o", "rready_o"),
    "m0d": ("awvalid_o", "wvalid_o", "arvalid_o", "rready_o", "bready_o"),
    "m1d": ("awvalid_o", "wvalid_o", "arvalid_o", "rready_o", "bready_o"),
}


def reset_violations(dut):
    """Outputs that differ from the table of outputs during reset (Clock
    and Reset)."""
    errors = []

    def expect(name, value):
        handle = getattr(dut, name)
        current = handle.value
        if not current.is_resolvable or int(current) != value:
            errors.append(f"{name} = {current}, expected {value:#x}")

    for core in range(2):
        prefix = f"core{core}_"
        expect(prefix + "dreq_ready_o", 0)
        expect(prefix + "freq_ready_o", 0)
        expect(prefix + "irq_o", 0)
        for name, layout in (("drsp_o", kt.DRSP), ("frsp_o", kt.FRSP)):
            value = getattr(dut, prefix + name).value
            if not value.is_resolvable or layout.unpack(int(value))["valid"]:
                errors.append(f"{prefix}{name}.valid = 1 or unknown")
        restore = getattr(dut, prefix + "restore_o").value
        if not restore.is_resolvable:
            errors.append(f"{prefix}restore_o unknown")
        elif int(restore) != kt.RESTORE.pack(halt_req=1):
            unpacked = kt.RESTORE.unpack(int(restore))
            fields = {key: value for key, value in unpacked.items() if value and key != "wr"}
            for lane, write in enumerate(unpacked["wr"]):
                fields.update({f"wr[{lane}].{key}": value for key, value in write.items() if value})
            errors.append(f"{prefix}restore_o fields {fields}, expected halt_req alone")
    for prefix, names in AXI_VALIDS.items():
        for name in names:
            expect(f"{prefix}_axi_{name}", 0)
    expect("s_apb_pready_o", 0)
    expect("s_apb_pslverr_o", 0)
    expect("s_apb_prdata_o", 0)
    expect("fault_o", FAULT_HEALTHY)
    return errors


class ResetTest(StartTest):
    def make_config(self):
        return TbConfig(seed=run_seed(), stall=0.4, latency=40)

    async def apb_traffic(self):
        apb = self.env.apb
        rng = random.Random(self.cfg.seed)
        names = ["ID", "STATUS", "MARK1", "CNT_CYCLES", "DIST_MIN", "ERR_INFO"]
        while True:
            name = rng.choice(names)
            if name == "MARK1":
                await apb.write(REG_BY_NAME[name].offset, rng.getrandbits(32))
            else:
                await apb.read(REG_BY_NAME[name].offset)

    async def reset_in_traffic(self, delay):
        """Asserts reset after delay cycles of traffic and checks every
        output from the assertion until the block leaves reset."""
        dut = cocotb.top
        apb_task = cocotb.start_soon(self.apb_traffic())
        await ClockCycles(dut.clk_i, delay)
        busy = [axi_set.fetch.outstanding_reads + axi_set.data.outstanding_reads
                for axi_set in self.env.sets]
        await assert_reset(dut)
        await Timer(1, unit="ps")
        await ReadOnly()
        errors = reset_violations(dut)
        if errors:
            self.errors.append("at reset assertion: " + "; ".join(errors[:8]))
        await RisingEdge(dut.clk_i)
        apb_task.cancel()
        self.env.apb.idle()
        self.env.apb.lock = type(self.env.apb.lock)()
        for axi_set in self.env.sets:
            axi_set.reset()
        for core in self.env.cores:
            core.reset_inputs()
        for cycle in range(10):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            errors = reset_violations(dut)
            if errors:
                self.errors.append(f"reset cycle {cycle}: " + "; ".join(errors[:8]))
                break
        await release_reset_checked(dut, self.errors)
        return busy


async def release_reset_checked(dut, errors):
    """Releases reset and checks the outputs until the second rising edge
    after the release, which ends the reset."""
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    for edge in range(2):
        await ReadOnly()
        found = reset_violations(dut)
        if found:
            errors.append(f"{edge} edges after release: " + "; ".join(found[:8]))
        await RisingEdge(dut.clk_i)


@pyuvm.test()
class ResetMidTraffic(ResetTest):
    """Reset while fetches and APB accesses are in flight, an APB read of
    ID in the first cycle after reset, then a clean start."""

    async def body(self):
        dut = cocotb.top
        self.setup_cores(lines_per_core=64)
        await self.start_split(SPLIT_PCS)
        await self.wait_running()
        rng = random.Random(self.cfg.seed)
        busy = await self.reset_in_traffic(rng.randrange(20, 120))
        if sum(busy) == 0:
            self.errors.append("no AXI read in flight when reset was asserted")

        # First cycle after reset: APB setup phase at once
        value, slverr, waits = await self.env.apb.transfer(REG_BY_NAME["ID"].offset)
        if value != 0x4B55_0100 or slverr or waits != 1:
            self.errors.append(f"first APB read after reset: ID {value:#x} PSLVERR {int(slverr)} "
                               f"waits {waits}")

        # Registers are back at reset values
        for name in ("MARK1", "STATUS", "SPLIT_PC0_LO", "SPLIT_PC1_LO"):
            value = await self.env.apb.read_reg(name)
            if value != REG_BY_NAME[name].reset:
                self.errors.append(f"{name} = {value:#x} after reset, expected "
                                   f"{REG_BY_NAME[name].reset:#x}")

        # The cores stay halted, then start again and fetch from cycle one
        for core in self.env.cores:
            core.clear()
            core.fetch_lines = [(SPLIT_PCS[core.core] & ~0x3F) + 64 * i for i in range(8)]
        await ClockCycles(dut.clk_i, 50)
        for core in self.env.cores:
            if core.events:
                self.errors.append(f"core{core.core} restore events before START: {core.events[:2]}")
        await self.start_split(SPLIT_PCS)
        await self.wait_running()
        await self.wait_fetches()
        self.check_start_events(SPLIT_PCS)
        for index, core in enumerate(self.env.cores):
            self.errors += core.errors
            if core.first_accept_cycle != core.first_present_cycle:
                self.errors.append(f"core{index}: first fetch after reset presented in cycle "
                                   f"{core.first_present_cycle}, accepted in "
                                   f"{core.first_accept_cycle}")
            if len(core.completed) != len(core.fetch_lines):
                self.errors.append(f"core{index}: {len(core.completed)} of "
                                   f"{len(core.fetch_lines)} fetches answered after reset")
            check_fetches(core, self.env.sets[index].image, self.errors)


@pyuvm.test()
class ResetDuringApbAccess(ResetTest):
    """Reset asserted in the access phase of an APB write: the write has no
    effect and PREADY stays low."""

    async def body(self):
        dut = cocotb.top
        apb = self.env.apb
        bus = apb.bus
        bus.psel.value = 1
        bus.pwrite.value = 1
        bus.paddr.value = REG_BY_NAME["MARK2"].offset
        bus.pwdata.value = 0x55
        bus.pstrb.value = 0xF
        await RisingEdge(dut.clk_i)
        bus.penable.value = 1
        await assert_reset(dut)
        for _ in range(6):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if dut.s_apb_pready_o.value != 0:
                self.errors.append("PREADY high in reset")
                break
        await RisingEdge(dut.clk_i)
        apb.idle()
        await release_reset(dut)
        value = await apb.read_reg("MARK2")
        if value != REG_BY_NAME["MARK2"].reset:
            self.errors.append(f"MARK2 = {value:#x} after a write cut by reset")
