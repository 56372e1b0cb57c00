# =============================================================================
# tb_clk.py
# Cocotb tests of the clock gate, synchronizer and reset sync
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import clocking

RESET_VALUE = 0xA


def idle(dut):
    dut.en_i.value = 0
    dut.test_en_i.value = 0
    dut.sync_data_i.value = 0
    dut.async_rst_ni.value = 0


@cocotb.test()
async def clock_gate_counts_enabled_edges(dut):
    """Gated edges follow the enable set in the low phase before each edge."""
    idle(dut)
    await clocking.start(dut)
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
    idle(dut)
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    await clocking.start(dut)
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
    idle(dut)
    await clocking.start(dut)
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
