# =============================================================================
# tb_fifo.py
# Cocotb tests of the flop FIFO
# =============================================================================

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import clocking
from queue_model import QueueModel

DEPTH = int(os.environ["FIFO_DEPTH"])
WIDTH = int(os.environ["FIFO_WIDTH"])

# Push probability, pop probability and cycles of each traffic phase
PHASES = [
    (0.5, 0.5, 400),
    (0.9, 0.2, 300),
    (0.2, 0.9, 300),
    (1.0, 1.0, 300),
    (1.0, 0.0, 40),
    (0.0, 1.0, 40),
    (0.7, 0.6, 400),
]


def check_outputs(dut, model, cycle):
    count = len(model.items)
    got = (
        bool(dut.push_ready_o.value),
        bool(dut.pop_valid_o.value),
        int(dut.count_o.value),
        bool(dut.empty_o.value),
        bool(dut.full_o.value),
    )
    expected = (model.ready, count > 0, count, count == 0, count == DEPTH)
    assert got == expected, f"cycle {cycle}: ready, valid, count, empty, full {got}, model {expected}"
    if count:
        data = int(dut.pop_data_o.value)
        assert data == model.items[0], f"cycle {cycle}: pop data {data:x}, model {model.items[0]:x}"


async def drive(dut, model, rng, phases, flush_rate, stats, reset_at=None):
    """Drive from a falling edge just after reset release, so the first cycle
    after reset already carries traffic."""
    cycle = 0
    for push_rate, pop_rate, cycles in phases:
        for _ in range(cycles):
            check_outputs(dut, model, cycle)

            push_valid = rng.random() < push_rate
            push_data = rng.getrandbits(WIDTH)
            pop_ready = rng.random() < pop_rate
            flush = rng.random() < flush_rate
            dut.push_valid_i.value = push_valid
            dut.push_data_i.value = push_data
            dut.pop_ready_i.value = pop_ready
            dut.flush_i.value = flush

            await RisingEdge(dut.clk_i)
            pushed, popped = model.step(push_valid, push_data, pop_ready, flush)
            stats["push"] += pushed is not None
            stats["pop"] += popped is not None
            stats["full"] += len(model.items) == DEPTH
            stats["flush"] += flush
            cycle += 1

            if reset_at is not None and cycle == reset_at:
                await clocking.pulse_reset(dut)
                model.reset()
                stats["reset"] = stats.get("reset", 0) + 1
            else:
                await FallingEdge(dut.clk_i)


def idle(dut):
    dut.push_valid_i.value = 0
    dut.push_data_i.value = 0
    dut.pop_ready_i.value = 0
    dut.flush_i.value = 0


@cocotb.test()
async def random_traffic(dut):
    """Random push and pop with backpressure phases against a queue model."""
    idle(dut)
    await clocking.start(dut)
    model = QueueModel(DEPTH)
    stats = {"push": 0, "pop": 0, "full": 0, "flush": 0}
    await drive(dut, model, random.Random(11), PHASES, 0.0, stats)
    dut._log.info(f"traffic {stats}")
    assert stats["full"] > 0 and stats["pop"] > 200


@cocotb.test()
async def flush_under_traffic(dut):
    """Flushes at random, including in cycles that also push or pop."""
    idle(dut)
    await clocking.start(dut)
    model = QueueModel(DEPTH)
    stats = {"push": 0, "pop": 0, "full": 0, "flush": 0}
    await drive(dut, model, random.Random(12), PHASES, 0.03, stats)
    dut._log.info(f"traffic {stats}")
    assert stats["flush"] > 20


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset while the FIFO holds data, then traffic from the first cycle."""
    idle(dut)
    await clocking.start(dut)
    model = QueueModel(DEPTH)
    stats = {"push": 0, "pop": 0, "full": 0, "flush": 0}
    await drive(dut, model, random.Random(13), [(0.9, 0.3, 200)], 0.0, stats, reset_at=150)
    assert stats["push"] > 0 and stats["reset"] == 1


@cocotb.test()
async def full_rate(dut):
    """With both sides always willing, one item moves every cycle."""
    idle(dut)
    await clocking.start(dut)
    dut.push_valid_i.value = 1
    dut.pop_ready_i.value = 1
    moved = 0
    await RisingEdge(dut.clk_i)
    for _ in range(100):
        dut.push_data_i.value = moved
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ns")
        moved += 1
    assert int(dut.count_o.value) <= 1
    assert bool(dut.push_ready_o.value)
