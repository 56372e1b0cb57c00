# =============================================================================
# tb_clk.py
# Cocotb tests of the clock gate, synchronizer and reset sync
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

import clocking

RESET_VALUE = 0xA


def idle(dut):
    dut.en_i.value = 0
    dut.test_en_i.value = 0
    dut.sync_data_i.value = 0
    dut.async_rst_ni.value = 0


async def start_in_reset(dut):
    """Gives the reset synchronizer a falling input edge before the first
    clock edge, then starts the clock."""
    idle(dut)
    dut.async_rst_ni.value = 1
    await Timer(1, unit="ns")
    dut.async_rst_ni.value = 0
    await Timer(1, unit="ns")
    await clocking.start(dut)


@cocotb.test()
async def clock_gate_counts_enabled_edges(dut):
    """Gated edges follow the enable set in the low phase before each edge."""
    await start_in_reset(dut)
    rng = random.Random(41)
    expected = int(dut.gated_count_o.value)
    for _ in range(300):
        enable = rng.random() < 0.5
        test_enable = rng.random() < 0.2
        dut.en_i.value = enable
        dut.test_en_i.value = test_enable
        await RisingEdge(dut.clk_i)
        expected = (expected + (enable or test_enable)) % 256

        # Enable changes in the high phase must not reach the gated clock
        await Timer(1, unit="ns")
        level = bool(dut.gated_clk_o.value)
        assert level == (enable or test_enable)
        dut.en_i.value = not enable
        dut.test_en_i.value = 0
        await Timer(1, unit="ns")
        assert bool(dut.gated_clk_o.value) == level, "gated clock glitched in the high phase"

        await FallingEdge(dut.clk_i)
        assert int(dut.gated_count_o.value) == expected


@cocotb.test()
async def sync_two_cycle_delay(dut):
    """Output equals the input two edges earlier, reset value in reset."""
    await start_in_reset(dut)
    assert int(dut.sync_data_o.value) == RESET_VALUE
    rng = random.Random(42)
    history = deque([RESET_VALUE, RESET_VALUE], maxlen=2)
    for _ in range(300):
        value = rng.getrandbits(4)
        dut.sync_data_i.value = value
        await RisingEdge(dut.clk_i)
        history.append(value)
        await FallingEdge(dut.clk_i)
        assert int(dut.sync_data_o.value) == history[0]

    # Reset in mid-traffic returns the reset value at once
    await clocking.pulse_reset(dut)
    assert int(dut.sync_data_o.value) == RESET_VALUE


@cocotb.test()
async def reset_sync_assert_and_release(dut):
    """Reset output falls at once and rises on the second edge after release."""
    await start_in_reset(dut)
    for offset_ns in (1, 3, 6, 8):
        dut.async_rst_ni.value = 1
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        await Timer(1, unit="ns")
        assert bool(dut.sync_rst_no.value)

        # Assert between edges
        await Timer(offset_ns, unit="ns")
        dut.async_rst_ni.value = 0
        await Timer(0.5, unit="ns")
        assert not bool(dut.sync_rst_no.value), "reset output did not fall at once"
        await RisingEdge(dut.clk_i)
        await RisingEdge(dut.clk_i)

        # Release between edges
        await Timer(offset_ns, unit="ns")
        dut.async_rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ns")
        assert not bool(dut.sync_rst_no.value), "released after one edge"
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ns")
        assert bool(dut.sync_rst_no.value), "not released after two edges"


class ResetOutputWatch:
    """Records the clock edges, the rises of the reset input and every change
    of the synchronized reset. The output may rise only on a clock edge, the
    second one after the input rose, and fall only while the input is low."""

    def __init__(self, dut):
        self.dut = dut
        self.edges = []
        self.releases = []
        self.changes = []
        cocotb.start_soon(self.watch_clock())
        cocotb.start_soon(self.watch_input())
        cocotb.start_soon(self.watch_output())

    async def watch_clock(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.edges.append(get_sim_time("ps"))

    async def watch_input(self):
        while True:
            await RisingEdge(self.dut.async_rst_ni)
            self.releases.append(get_sim_time("ps"))

    async def watch_output(self):
        while True:
            await self.dut.sync_rst_no.value_change
            self.changes.append((get_sim_time("ps"), bool(self.dut.sync_rst_no.value),
                                 bool(self.dut.async_rst_ni.value)))

    def errors(self):
        found = []
        for time, level, input_high in self.changes:
            if not level:
                if input_high:
                    found.append(f"output fell at {time} ps with the input high")
                continue
            release = max((rise for rise in self.releases if rise < time), default=0)
            edges = [edge for edge in self.edges if release < edge <= time]
            if len(edges) != 2 or edges[-1] != time:
                found.append(f"output rose at {time} ps, {len(edges)} clock edges after the "
                             f"input rose at {release} ps, on an edge: {time in self.edges}")
        return found


@cocotb.test()
async def reset_sync_short_pulse(dut):
    """A low pulse shorter than a clock period, between edges, holds the
    output low until the second edge after it ends. A pulse that the
    synchronizer's flops do not register, modelled by holding them, never
    reaches the output, so the reset tree sees no release untimed by the
    clock."""
    await start_in_reset(dut)
    watch = ResetOutputWatch(dut)
    dut.async_rst_ni.value = 1
    for _ in range(3):
        await RisingEdge(dut.clk_i)

    # Pulses that clear the flops
    for offset_ns, width_ns in ((1, 0.5), (3, 2), (6, 3), (8, 1)):
        await RisingEdge(dut.clk_i)
        await Timer(offset_ns, unit="ns")
        dut.async_rst_ni.value = 0
        await Timer(width_ns / 2, unit="ns")
        assert not bool(dut.sync_rst_no.value), "output did not fall with the pulse"
        await Timer(width_ns / 2, unit="ns")
        dut.async_rst_ni.value = 1
        await Timer(0.1, unit="ns")
        assert not bool(dut.sync_rst_no.value), "output followed the end of the pulse"
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ns")
        assert not bool(dut.sync_rst_no.value), "released one edge after the pulse"
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ns")
        assert bool(dut.sync_rst_no.value), "not released two edges after the pulse"

    # Pulses that the flops miss
    sync = dut.u_reset_sync
    for offset_ns in (2, 5, 8):
        await RisingEdge(dut.clk_i)
        changes = len(watch.changes)
        sync.meta_q.value = Force(1)
        sync.sync_q.value = Force(1)
        await Timer(offset_ns - 1, unit="ns")
        dut.async_rst_ni.value = 0
        await Timer(0.5, unit="ns")
        dut.async_rst_ni.value = 1
        await Timer(0.5, unit="ns")
        sync.meta_q.value = Release()
        sync.sync_q.value = Release()
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        assert len(watch.changes) == changes, (
            f"a pulse the flops missed moved the output: {watch.changes[changes:]}")

    errors = watch.errors()
    assert not errors, "\n".join(errors)
