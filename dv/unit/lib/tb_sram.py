# =============================================================================
# tb_sram.py
# Cocotb tests of the power-managed RAM wrapper
# =============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from clocking import PERIOD_NS
from sram_model import PWR_ACTIVE, PWR_OFF, PWR_RETENTION, SramModel

WORDS = int(os.environ["SRAM_WORDS"])
WIDTH = int(os.environ["SRAM_WIDTH"])
WAKE_RET = int(os.environ["SRAM_WAKE_RET"])
WAKE_OFF = int(os.environ["SRAM_WAKE_OFF"])
MACRO = os.environ["SRAM_MACRO"] == "1"


class Bench:
    """Drives the RAM from falling edges and checks it against the model."""

    def __init__(self, dut):
        self.dut = dut
        self.model = SramModel(WORDS, WIDTH, WAKE_RET, WAKE_OFF, keep_when_off=MACRO)
        self.pwr_req = PWR_OFF
        self.read_pending = False

    async def start(self):
        dut = self.dut
        Clock(dut.clk_i, PERIOD_NS, unit="ns").start()
        await self.reset(3)

    async def reset(self, cycles):
        dut = self.dut
        self.idle()
        dut.rst_ni.value = 0
        self.model.reset()
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
            self.model.reset_edge()
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.read_pending = False
        self.check()

    def idle(self):
        dut = self.dut
        dut.pwr_req_i.value = self.pwr_req
        dut.req_i.value = 0
        dut.we_i.value = 0
        dut.addr_i.value = 0
        dut.wdata_i.value = 0

    def check(self):
        dut = self.dut
        state = int(dut.pwr_state_o.value)
        assert state == self.model.state, f"power state {state}, model {self.model.state}"
        supply = int(dut.pwr_supply_o.value)
        assert supply == self.model.supply, f"supply {supply}, model {self.model.supply}"
        if self.read_pending and self.model.rdata is not None:
            rdata = int(dut.rdata_o.value)
            assert rdata == self.model.rdata, f"read data {rdata:x}, model {self.model.rdata:x}"

    async def cycle(self, req=False, we=False, addr=0, wdata=0):
        """One clock cycle of inputs, checked after the next falling edge."""
        dut = self.dut
        dut.pwr_req_i.value = self.pwr_req
        dut.req_i.value = req
        dut.we_i.value = we
        dut.addr_i.value = addr
        dut.wdata_i.value = wdata
        await Timer(1, unit="ns")
        err = bool(dut.access_err_o.value)
        assert err == self.model.access_err(req), f"access_err_o {err}"
        await RisingEdge(dut.clk_i)
        self.model.step(self.pwr_req, req, we, addr, wdata)
        self.read_pending = req and not we
        await FallingEdge(dut.clk_i)
        self.check()

    async def wait_state(self, state, limit):
        """Count cycles until pwr_state_o reaches state."""
        for cycles in range(1, limit + 1):
            await self.cycle()
            if self.model.state == state:
                return cycles
        raise AssertionError(f"state {state} not reached in {limit} cycles")

    async def power(self, state):
        self.pwr_req = state
        if self.model.state < state:
            await self.wait_state(state, WAKE_OFF + WAKE_RET + 2)
        else:
            await self.cycle()

    async def write(self, addr, data):
        await self.cycle(req=True, we=True, addr=addr, wdata=data)

    async def read(self, addr):
        await self.cycle(req=True, we=False, addr=addr)
        return int(self.dut.rdata_o.value)


@cocotb.test()
async def wake_latency(dut):
    """Wake times from off and from retention, and immediate power-down."""
    bench = Bench(dut)
    await bench.start()
    assert bench.model.state == PWR_OFF

    # Off to active climbs through retention, the supply a wake ahead
    bench.pwr_req = PWR_ACTIVE
    await bench.cycle()
    assert int(dut.pwr_supply_o.value) == PWR_RETENTION
    to_retention = 1 + await bench.wait_state(PWR_RETENTION, 100)
    assert int(dut.pwr_supply_o.value) == PWR_ACTIVE
    to_active = await bench.wait_state(PWR_ACTIVE, 100)
    dut._log.info(f"off to retention {to_retention} cycles, then active {to_active}")
    assert (to_retention, to_active) == (WAKE_OFF, WAKE_RET)

    # Down is taken at the next edge
    bench.pwr_req = PWR_RETENTION
    await bench.cycle()
    assert int(dut.pwr_state_o.value) == PWR_RETENTION

    bench.pwr_req = PWR_ACTIVE
    assert await bench.wait_state(PWR_ACTIVE, 100) == WAKE_RET

    bench.pwr_req = PWR_OFF
    await bench.cycle()
    assert int(dut.pwr_state_o.value) == PWR_OFF

    # A lower request during a wake cancels it and restarts the count
    bench.pwr_req = PWR_RETENTION
    for _ in range(WAKE_OFF - 1):
        await bench.cycle()
    bench.pwr_req = PWR_OFF
    await bench.cycle()
    bench.pwr_req = PWR_RETENTION
    assert await bench.wait_state(PWR_RETENTION, 100) == WAKE_OFF


@cocotb.test()
async def write_read_random(dut):
    """Random writes and reads in the active state against the model."""
    bench = Bench(dut)
    await bench.start()
    await bench.power(PWR_ACTIVE)
    rng = random.Random(31)
    for addr in range(WORDS):
        await bench.write(addr, rng.getrandbits(WIDTH))
    for _ in range(1500):
        choice = rng.random()
        addr = rng.randrange(WORDS)
        if choice < 0.4:
            await bench.write(addr, rng.getrandbits(WIDTH))
        elif choice < 0.85:
            await bench.read(addr)
        else:
            await bench.cycle()


@cocotb.test()
async def retention_keeps_data(dut):
    """Contents survive a stay in retention."""
    bench = Bench(dut)
    await bench.start()
    await bench.power(PWR_ACTIVE)
    rng = random.Random(32)
    written = {addr: rng.getrandbits(WIDTH) for addr in range(WORDS)}
    for addr, data in written.items():
        await bench.write(addr, data)
    await bench.power(PWR_RETENTION)
    for _ in range(50):
        await bench.cycle()
    await bench.power(PWR_ACTIVE)
    for addr, data in written.items():
        assert await bench.read(addr) == data, f"word {addr} changed in retention"


@cocotb.test()
async def off_loses_data(dut):
    """After the off state every word reads as all ones (behavioral model)."""
    bench = Bench(dut)
    await bench.start()
    await bench.power(PWR_ACTIVE)
    rng = random.Random(33)
    written = {addr: rng.getrandbits(WIDTH) for addr in range(WORDS)}
    for addr, data in written.items():
        await bench.write(addr, data)
    await bench.power(PWR_OFF)
    await bench.cycle()
    await bench.power(PWR_ACTIVE)
    garbage = (1 << WIDTH) - 1
    for addr, data in written.items():
        value = await bench.read(addr)
        # The macro path keeps its contents, as the wrapper documents
        assert value == (data if MACRO else garbage), f"word {addr} read {value:x}"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset while active: the RAM restarts off and must wake again."""
    bench = Bench(dut)
    await bench.start()
    await bench.power(PWR_ACTIVE)
    rng = random.Random(34)
    for addr in range(0, WORDS, 3):
        await bench.write(addr, rng.getrandbits(WIDTH))
    await bench.reset(2)
    assert int(dut.pwr_state_o.value) == PWR_OFF
    # Request active in the first cycle after reset
    bench.pwr_req = PWR_ACTIVE
    assert await bench.wait_state(PWR_ACTIVE, 100) == WAKE_OFF + WAKE_RET
    for addr in range(0, WORDS, 3):
        await bench.read(addr)


@cocotb.test()
async def access_while_inactive(dut):
    """Accesses in retention and off are flagged, dropped and read garbage.

    The access_while_active assertion fires here by design, so this test runs
    alone with a raised error limit and its log is checked by the runner.
    """
    bench = Bench(dut)
    await bench.start()
    await bench.power(PWR_ACTIVE)
    await bench.write(5, 0x1234)
    await bench.power(PWR_RETENTION)
    assert await bench.read(5) == (1 << WIDTH) - 1
    await bench.write(5, 0x5678)
    await bench.power(PWR_ACTIVE)
    assert await bench.read(5) == 0x1234, "write outside the active state was not dropped"
    await bench.power(PWR_OFF)
    await bench.cycle(req=True, we=False, addr=7)
    await ClockCycles(dut.clk_i, 2)
