# =============================================================================
# cocotb_reset_pulse.py
# Reset pulse shorter than a clock period
# =============================================================================

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from dv.tb import kun_types as kt
from dv.tb.env import CLOCK_PERIOD_PS
from dv.tb.ref_model import REG_BY_NAME

from cocotb_reset import ResetTest, reset_violations
from cocotb_startup import SPLIT_PCS, check_fetches

# Pulse placement within one clock period, in ps after the rising edge
PULSE_LOW = CLOCK_PERIOD_PS // 4
PULSE_HIGH = 3 * CLOCK_PERIOD_PS // 4
QUIET_CYCLES = 2_000
MARK1_WRITTEN = 0x77

# Store presented on core 1's data port through the reset
HELD_STORE = {"op": kt.DOP_STORE, "addr": 0x8000_3000, "size": 3, "data": 0x5A5A_0001, "pc": 0}


@pyuvm.test()
class ResetPulseMidTraffic(ResetTest):
    """Interface, section 2. Both cores fetch in split mode and APB reads
    run when rst_ni is pulsed low for half a clock period between two
    rising edges, with AXI reads outstanding on both sets and no fetch
    request presented. Core 1 presents a store from the pulse until the
    second rising edge after it. From the assertion until that edge every
    output holds its reset value and no port takes a transfer. In the
    first cycle after it the core and AXI ready outputs are still low and
    an APB read of ID completes with one wait state. Registers are back at
    their reset values, the cores stay halted until START, and a split
    START then runs as after a full reset."""

    async def body(self):
        dut = cocotb.top
        apb = self.env.apb
        self.setup_cores(lines_per_core=64)
        await self.start_split(SPLIT_PCS)
        await self.wait_running()
        await apb.write_reg("MARK1", MARK1_WRITTEN)
        traffic = cocotb.start_soon(self.apb_traffic())
        rng = random.Random(self.cfg.seed)
        await ClockCycles(dut.clk_i, rng.randrange(20, 120))
        if not await self.quiet_fetch_ports():
            return
        busy = [axi_set.fetch.outstanding_reads + axi_set.data.outstanding_reads
                for axi_set in self.env.sets]

        # Pulse between two rising edges. The slaves drop their transactions
        # with it, as the rest of the system does at its reset.
        await Timer(PULSE_LOW, unit="ps")
        dut.rst_ni.value = 0
        for axi_set in self.env.sets:
            axi_set.reset()
        dut.core1_dreq_valid_i.value = 1
        dut.core1_dreq_i.value = kt.DREQ.pack(HELD_STORE)
        await self.check_outputs("in the pulse")
        await Timer(PULSE_HIGH - PULSE_LOW - 1, unit="ps")
        dut.rst_ni.value = 1
        await self.check_outputs("after rst_ni rose, before the next rising edge")

        # First rising edge after the release: still in reset
        await RisingEdge(dut.clk_i)
        traffic.cancel()
        apb.idle()
        apb.lock = type(apb.lock)()
        for core in self.env.cores:
            core.reset_inputs()
        for monitor in self.env.store_monitors:
            monitor.board.reset()
        self.env.stall_monitor.model.reset()
        await self.check_outputs("one rising edge after the release")

        # Second rising edge ends the reset, and the next cycle is the first
        await RisingEdge(dut.clk_i)
        dut.core1_dreq_valid_i.value = 0
        dut.core1_dreq_i.value = 0
        first = cocotb.start_soon(self.first_cycle_readies())
        value, slverr, waits = await apb.transfer(REG_BY_NAME["ID"].offset)
        await first
        self.env.logger.info(f"reset pulse from {PULSE_LOW} to {PULSE_HIGH} ps after a rising "
                             f"edge, AXI reads owed by set 0 and set 1 {busy}")
        if sum(busy) == 0:
            self.errors.append("no AXI read in flight at the pulse")
        if value != 0x4B55_0100 or slverr or waits != 1:
            self.errors.append(f"APB read of ID from the first cycle after reset: {value:#x}, "
                               f"PSLVERR {int(slverr)}, {waits} wait states")
        await self.after_reset()

    async def quiet_fetch_ports(self):
        """Waits for a cycle in which neither core presents a fetch and both
        sets owe reads, and returns in the read-only phase of its rising
        edge."""
        dut = cocotb.top
        for _ in range(QUIET_CYCLES):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            presented = int(dut.core0_freq_valid_i.value) or int(dut.core1_freq_valid_i.value)
            owed = all(axi_set.fetch.outstanding_reads for axi_set in self.env.sets)
            if not presented and owed:
                return True
        self.errors.append(f"no cycle without a fetch request and with reads owed on both sets "
                           f"within {QUIET_CYCLES} cycles")
        return False

    async def check_outputs(self, when):
        """Every output at its reset value, and no handshake on any port."""
        dut = cocotb.top
        await Timer(1, unit="ps")
        await ReadOnly()
        errors = reset_violations(dut)
        if int(dut.core1_dreq_ready_o.value) and int(dut.core1_dreq_valid_i.value):
            errors.append("core1 store taken")
        if errors:
            self.errors.append(f"{when}: " + "; ".join(errors[:8]))

    async def first_cycle_readies(self):
        """Core request and AXI ready outputs stay low in the first cycle
        after reset."""
        dut = cocotb.top
        await ReadOnly()
        names = [f"core{core}_{name}" for core in range(2)
                 for name in ("dreq_ready_o", "freq_ready_o")]
        names += [f"{prefix}_axi_{name}" for prefix in ("m0f", "m0d", "m1f", "m1d")
                  for name in ("rready_o",)]
        names += [f"{prefix}_axi_bready_o" for prefix in ("m0d", "m1d")]
        high = [name for name in names if int(getattr(dut, name).value)]
        if high:
            self.errors.append(f"first cycle after reset: {high} high")

    async def after_reset(self):
        dut = cocotb.top
        for name in ("MARK1", "STATUS", "SPLIT_PC0_LO", "SPLIT_PC1_LO", "ERR_INFO", "ERR_COUNT"):
            value = await self.env.apb.read_reg(name)
            if value != REG_BY_NAME[name].reset:
                self.errors.append(f"{name} = {value:#x} after the reset pulse, expected "
                                   f"{REG_BY_NAME[name].reset:#x}")
        cycles = await self.env.apb.read_reg("CNT_CYCLES")
        if cycles > 64:
            self.errors.append(f"CNT_CYCLES {cycles} shortly after the reset pulse")

        # The cores stay halted, then start again and fetch from cycle one
        for core in self.env.cores:
            core.clear()
            core.fetch_lines = [(SPLIT_PCS[core.core] & ~0x3F) + 64 * i for i in range(8)]
        await ClockCycles(dut.clk_i, 50)
        for core in self.env.cores:
            if core.events:
                self.errors.append(f"core{core.core} restore events before START: "
                                   f"{core.events[:2]}")
        await self.start_split(SPLIT_PCS)
        await self.wait_running()
        await self.wait_fetches()
        self.check_start_events(SPLIT_PCS)
        for index, core in enumerate(self.env.cores):
            self.errors += core.errors
            if core.first_accept_cycle != core.first_present_cycle:
                self.errors.append(f"core{index}: first fetch after the reset pulse presented in "
                                   f"cycle {core.first_present_cycle}, accepted in "
                                   f"{core.first_accept_cycle}")
            if len(core.completed) != len(core.fetch_lines):
                self.errors.append(f"core{index}: {len(core.completed)} of "
                                   f"{len(core.fetch_lines)} fetches answered after the reset "
                                   f"pulse")
            check_fetches(core, self.env.sets[index].image, self.errors)
