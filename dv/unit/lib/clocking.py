# =============================================================================
# clocking.py
# Clock and reset helpers for library tests
# =============================================================================

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

PERIOD_NS = 10


async def start(dut, cycles=3):
    """Start the clock and hold reset for a few cycles."""
    Clock(dut.clk_i, PERIOD_NS, unit="ns").start()
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, cycles)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def pulse_reset(dut, cycles=2):
    """Assert reset between edges, hold it, release it after a falling edge."""
    await Timer(PERIOD_NS // 4, unit="ns")
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, cycles)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
