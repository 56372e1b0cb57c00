# =============================================================================
# cocotb_startup.py
# Reset halt and split-mode start
# =============================================================================

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles

from dv.tb import kun_types as kt
from dv.tb.env import KunTest, TbConfig, run_seed
from dv.tb.ref_model import STATUS_MODE_BUSY, STATUS_RUNNING

SPLIT_PCS = (0x8000_0040, 0x8000_2000)
HALT_CHECK_CYCLES = 300


def line_words(image, line):
    return [int.from_bytes(image.read_bytes(line + 8 * beat, 8), "little") for beat in range(8)]


def check_fetches(core, image, errors):
    for line, beats in core.completed:
        expected = line_words(image, line)
        got = [data for data, _ in beats]
        if len(beats) != 8:
            errors.append(f"core{core.core} line {line:#x}: {len(beats)} beats")
        elif got != expected or any(err for _, err in beats):
            errors.append(f"core{core.core} line {line:#x}: data {[hex(v) for v in got]} "
                          f"expected {[hex(v) for v in expected]}")


def fill_pattern(image, seed):
    for offset in range(0, 0x4000, 8):
        value = (offset * 0x9E37_79B9_7F4A_7C15 + seed * 0x1234_5678) & (2**64 - 1)
        image.load(image.ram_base + offset, value.to_bytes(8, "little"))


class StartTest(KunTest):
    def make_config(self):
        return TbConfig(seed=run_seed(), stall=0.3)

    async def wait_fetches(self, limit=4000):
        dut = cocotb.top
        for _ in range(limit // 10):
            if all(len(core.completed) >= len(core.fetch_lines) for core in self.env.cores):
                break
            await ClockCycles(dut.clk_i, 10)
        await ClockCycles(dut.clk_i, 20)

    def setup_cores(self, lines_per_core=12):
        for index, core in enumerate(self.env.cores):
            fill_pattern(self.env.sets[index].image, index + 1)
            base = SPLIT_PCS[index] & ~0x3F
            core.fetch_lines = [base + 64 * i for i in range(lines_per_core)]

    def check_start_events(self, pcs):
        """One pc_load with the core's SPLIT_PC, no register write and no
        invalidate, then halt_req falls for both cores in one cycle
        (Modes, Start-Up)."""
        falls = []
        for index, core in enumerate(self.env.cores):
            loads = [(cycle, f) for cycle, f in core.events if f["pc_load"]]
            writes = [cycle for cycle, f in core.events if any(w["valid"] for w in f["wr"])]
            invalidates = [cycle for cycle, f in core.events if f["inv_req"]]
            fall = [cycle for cycle, f in core.events if not f["halt_req"]]
            if len(loads) != 1:
                self.errors.append(f"core{index}: {len(loads)} pc_load pulses at start, expected 1")
            elif loads[0][1]["pc"] != pcs[index]:
                self.errors.append(f"core{index}: pc_load {loads[0][1]['pc']:#x}, "
                                   f"expected SPLIT_PC{index} {pcs[index]:#x}")
            if writes:
                self.errors.append(f"core{index}: register writes at split start (cycles {writes[:4]})")
            if invalidates:
                self.errors.append(f"core{index}: inv_req at split start")
            if not fall:
                self.errors.append(f"core{index}: halt_req never fell after START")
                continue
            if loads and loads[0][0] > fall[0]:
                self.errors.append(f"core{index}: pc_load after the resume")
            falls.append(fall[0])
        if len(falls) == 2 and falls[0] != falls[1]:
            self.errors.append(f"halt_req fell in cycles {falls}, expected the same cycle")


@pyuvm.test()
class StartHaltedUntilStart(StartTest):
    """Both cores stay halted after reset until CTRL.START, then each core
    starts at its SPLIT_PC in split mode."""

    async def body(self):
        dut = cocotb.top
        self.setup_cores()
        cocotb.start_soon(self.watch_fault_pair())
        await self.program_device_range()
        for _ in range(HALT_CHECK_CYCLES):
            await ClockCycles(dut.clk_i, 1)
            for core in range(2):
                fields = kt.RESTORE.unpack(int(getattr(dut, f"core{core}_restore_o").value))
                if not fields["halt_req"] or fields["pc_load"] or fields["inv_req"]:
                    self.errors.append(f"core{core} restore port {fields} before START")
                    return
        status = await self.env.apb.read_reg("STATUS")
        if status & (STATUS_RUNNING | STATUS_MODE_BUSY | 3):
            self.errors.append(f"STATUS {status:#x} before START, expected RUNNING, MODE_BUSY and mode 0")
        await self.start_split(SPLIT_PCS)
        status = await self.wait_running()
        if status & 3 != 0:
            self.errors.append(f"STATUS mode {status & 3} after split START")
        await self.wait_fetches()
        self.check_start_events(SPLIT_PCS)
        for index, core in enumerate(self.env.cores):
            self.errors += core.errors
            if core.first_present_cycle is None:
                continue
            if core.first_accept_cycle != core.first_present_cycle:
                self.errors.append(f"core{index}: first fetch presented in cycle "
                                   f"{core.first_present_cycle} accepted in "
                                   f"{core.first_accept_cycle}, expected at once")
            if len(core.completed) != len(core.fetch_lines):
                self.errors.append(f"core{index}: {len(core.completed)} of "
                                   f"{len(core.fetch_lines)} fetches answered")
            check_fetches(core, self.env.sets[index].image, self.errors)
        # Each core fetches through its own set only
        for index, axi_set in enumerate(self.env.sets):
            addresses = {record.addr for record in axi_set.image.read_log}
            lines = set(self.env.cores[index].fetch_lines)
            if addresses != lines:
                self.errors.append(f"set {index} reads {sorted(map(hex, addresses))[:6]} "
                                   f"expected the lines of core {index}")


@pyuvm.test()
class StartIgnoredTwice(StartTest):
    """A second START after the cores run is ignored: no further pc_load."""

    async def body(self):
        dut = cocotb.top
        self.setup_cores(lines_per_core=2)
        await self.start_split(SPLIT_PCS)
        await self.wait_running()
        await ClockCycles(dut.clk_i, 200)
        counts = [len(core.events) for core in self.env.cores]
        await self.env.apb.write_reg("SPLIT_PC0_LO", 0x8000_4000)
        await self.env.apb.write_reg("CTRL", 1)
        await ClockCycles(dut.clk_i, 200)
        for index, core in enumerate(self.env.cores):
            if len(core.events) != counts[index]:
                self.errors.append(f"core{index}: restore events after a second START: "
                                   f"{core.events[counts[index]:]}")
        status = await self.env.apb.read_reg("STATUS")
        if not status & STATUS_RUNNING:
            self.errors.append(f"STATUS {status:#x} after a second START")
