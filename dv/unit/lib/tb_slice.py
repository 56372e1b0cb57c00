# =============================================================================
# tb_slice.py
# Cocotb tests of the register slice
# =============================================================================

import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import clocking
from queue_model import QueueModel

WIDTH = 32
CAPACITY = 2

# Input valid probability, output ready probability and cycles of each phase
PHASES = [
    (0.5, 0.5, 400),
    (1.0, 1.0, 300),
    (0.9, 0.3, 300),
    (0.3, 0.9, 300),
    (1.0, 0.0, 20),
    (0.0, 1.0, 20),
    (0.8, 0.7, 400),
]


def check_outputs(dut, model, cycle):
    count = len(model.items)
    got = (bool(dut.in_ready_o.value), bool(dut.out_valid_o.value))
    expected = (model.ready, count > 0)
    assert got == expected, f"cycle {cycle}: in ready, out valid {got}, model {expected}"
    if count:
        data = int(dut.out_data_o.value)
        assert data == model.items[0], f"cycle {cycle}: out data {data:x}, model {model.items[0]:x}"


def idle(dut):
    dut.in_valid_i.value = 0
    dut.in_data_i.value = 0
    dut.out_ready_i.value = 0
    dut.drop_i.value = 0


async def drive(dut, model, rng, phases, stats, reset_at=None):
    """Random traffic that keeps valid and data held until accepted."""
    cycle = 0
    in_valid = False
    in_data = 0
    held = False
    for valid_rate, ready_rate, cycles in phases:
        for _ in range(cycles):
            check_outputs(dut, model, cycle)

            # A transfer offered and not taken must stay as it is
            if not held:
                in_valid = rng.random() < valid_rate
                in_data = rng.getrandbits(WIDTH)
            out_ready = rng.random() < ready_rate
            dut.in_valid_i.value = in_valid
            dut.in_data_i.value = in_data
            dut.out_ready_i.value = out_ready

            await RisingEdge(dut.clk_i)
            pushed, popped = model.step(in_valid, in_data, out_ready)
            held = in_valid and pushed is None
            stats["in"] += pushed is not None
            stats["out"] += popped is not None
            stats["both"] += pushed is not None and popped is not None
            cycle += 1

            if reset_at is not None and cycle == reset_at:
                await clocking.pulse_reset(dut)
                model.reset()
                in_valid = False
                held = False
                stats["reset"] = stats.get("reset", 0) + 1
            else:
                await FallingEdge(dut.clk_i)


def new_stats():
    return {"in": 0, "out": 0, "both": 0}


@cocotb.test()
async def random_traffic(dut):
    """Random valid and backpressure against a two-entry queue model."""
    idle(dut)
    await clocking.start(dut)
    model = QueueModel(CAPACITY)
    stats = new_stats()
    await drive(dut, model, random.Random(21), PHASES, stats)
    dut._log.info(f"traffic {stats}")
    assert stats["out"] > 800


@cocotb.test()
async def full_throughput(dut):
    """One transfer per cycle in steady state, with data in order."""
    idle(dut)
    await clocking.start(dut)
    model = QueueModel(CAPACITY)
    stats = new_stats()
    await drive(dut, model, random.Random(22), [(1.0, 1.0, 200)], stats)
    assert stats["out"] >= 198, f"only {stats['out']} transfers in 200 cycles"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with both entries full, then traffic from the first cycle."""
    idle(dut)
    await clocking.start(dut)
    model = QueueModel(CAPACITY)
    stats = new_stats()
    await drive(dut, model, random.Random(23), [(0.9, 0.2, 60), (0.5, 0.5, 100)], stats, 50)
    assert stats["reset"] == 1


@cocotb.test()
async def ready_has_no_path_from_output(dut):
    """Toggling out_ready_i within a cycle never moves in_ready_o."""
    idle(dut)
    await clocking.start(dut)
    rng = random.Random(24)
    # Valid stays high with constant data, so the input rules always hold
    dut.in_valid_i.value = 1
    dut.in_data_i.value = 0x5A5A5A5A
    seen = set()
    for _ in range(200):
        dut.out_ready_i.value = 0
        await Timer(1, unit="ns")
        before = bool(dut.in_ready_o.value)
        dut.out_ready_i.value = 1
        await Timer(1, unit="ns")
        after = bool(dut.in_ready_o.value)
        assert before == after, "in_ready_o followed out_ready_i in the same cycle"
        seen.add(before)
        dut.out_ready_i.value = rng.random() < 0.4
        await FallingEdge(dut.clk_i)
    assert seen == {False, True}


@cocotb.test()
async def data_zero_in_reset(dut):
    """The output data reads zero from the assertion of reset, after traffic
    has left a value in both registers."""
    idle(dut)
    await clocking.start(dut)
    dut.in_valid_i.value = 1
    dut.in_data_i.value = 0xA5A5A5A5
    dut.out_ready_i.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk_i)
    assert int(dut.out_data_o.value) == 0xA5A5A5A5
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    assert int(dut.out_data_o.value) == 0, "output data not cleared by reset"
    await FallingEdge(dut.clk_i)
    assert int(dut.out_data_o.value) == 0
    idle(dut)
    dut.rst_ni.value = 1


async def fill(dut, first, second):
    """Two transfers with the output held: the first on the output, the
    second in the skid entry."""
    dut.out_ready_i.value = 0
    for data in (first, second):
        dut.in_valid_i.value = 1
        dut.in_data_i.value = data
        await FallingEdge(dut.clk_i)
    dut.in_valid_i.value = 0
    assert int(dut.out_valid_o.value) and int(dut.out_data_o.value) == first
    assert int(dut.skid_valid_o.value) and int(dut.skid_data_o.value) == second
    assert not int(dut.in_ready_o.value)


@cocotb.test()
async def drop_skid_entry(dut):
    """drop_i removes the skid entry, which was never presented, and keeps
    the output entry until it is taken, with the output held or taken in
    the drop cycle."""
    idle(dut)
    await clocking.start(dut)
    await FallingEdge(dut.clk_i)
    for taken in (False, True):
        await fill(dut, 0x1111, 0x2222)
        dut.drop_i.value = 1
        dut.out_ready_i.value = int(taken)
        await FallingEdge(dut.clk_i)
        dut.drop_i.value = 0
        dut.out_ready_i.value = 0
        assert not int(dut.skid_valid_o.value), "skid entry kept after the drop"
        if not taken:
            assert int(dut.out_valid_o.value) and int(dut.out_data_o.value) == 0x1111, \
                "output entry lost with the drop"
            await FallingEdge(dut.clk_i)
            assert int(dut.out_valid_o.value), "output entry withdrawn"
            dut.out_ready_i.value = 1
            await FallingEdge(dut.clk_i)
            dut.out_ready_i.value = 0
        assert not int(dut.out_valid_o.value), "dropped entry presented"
        assert int(dut.in_ready_o.value), "input not ready after the drop"
