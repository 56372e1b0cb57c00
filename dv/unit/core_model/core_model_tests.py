# =============================================================================
# core_model_tests.py
# Cocotb tests of the core model against the stand-in
# =============================================================================

import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

from tb import kun_types as kt
from tb import spike_trace as st
from tb.core_model import STORE_QUEUE, CoreModel
from tb.ref_model import instret_mirror

from core_block import CoreBlock

DEVICE_RANGE = (st.DEVICE_BASE, st.DEVICE_BASE + st.DEVICE_SIZE - 1)
CYCLE_LIMIT = 200_000


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------


CLOCKS = set()


async def reset(dut):
    if not CLOCKS:
        CLOCKS.add(cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start()))
    dut.rst_ni.value = 0
    for core in (0, 1):
        getattr(dut, f"core{core}_restore_o").value = kt.RESTORE.pack(halt_req=1)
        getattr(dut, f"core{core}_irq_o").value = 0
        getattr(dut, f"core{core}_dreq_ready_o").value = 0
        getattr(dut, f"core{core}_freq_ready_o").value = 0
        getattr(dut, f"core{core}_drsp_o").value = 0
        getattr(dut, f"core{core}_frsp_o").value = 0
    await ClockCycles(dut.clk_i, 4)
    dut.rst_ni.value = 1


def setup(dut, program, core=0, **block_args):
    elf, trace = st.build_program(program)
    _entry, segments, _symbols = st.load_elf(elf)
    block = CoreBlock(dut, core, segments, **block_args)
    model = CoreModel(dut, core, trace, device_ranges=[DEVICE_RANGE])
    return trace, segments, block, model


async def wait_ack(dut, model, core=0, level=1):
    ack = getattr(dut, f"core{core}_halt_ack_i")
    for _ in range(1000):
        await RisingEdge(dut.clk_i)
        if int(ack.value) == level:
            return
    raise AssertionError(f"halt_ack never reached {level}")


async def release(dut, trace, core=0, index=0):
    """Split-mode start: pc_load with the entry, then resume."""
    restore = getattr(dut, f"core{core}_restore_o")
    await RisingEdge(dut.clk_i)
    restore.value = kt.RESTORE.pack(halt_req=1, pc_load=1, pc=trace.pc_at(index))
    await RisingEdge(dut.clk_i)
    restore.value = kt.RESTORE.pack(halt_req=1)
    await RisingEdge(dut.clk_i)
    restore.value = kt.RESTORE.pack(halt_req=0)


async def run_to_end(dut, model):
    for _ in range(CYCLE_LIMIT):
        await RisingEdge(dut.clk_i)
        if model.done:
            return
    raise AssertionError(f"{model.name} did not finish: count {model.count} of {len(model.trace)}")


def check_memory(trace, segments, block):
    initial = bytearray(st.RAM_SIZE)
    for addr, data in segments:
        if st.RAM_BASE <= addr < st.RAM_BASE + st.RAM_SIZE:
            initial[addr - st.RAM_BASE : addr - st.RAM_BASE + len(data)] = data
    expected = trace.final_memory(st.RAM_BASE, st.RAM_SIZE, initial)
    if expected != block.ram:
        first = next(i for i in range(st.RAM_SIZE) if expected[i] != block.ram[i])
        raise AssertionError(f"RAM differs from Spike first at 0x{st.RAM_BASE + first:x}")


async def run_program(dut, program, **block_args):
    trace, segments, block, model = setup(dut, program, **block_args)
    await reset(dut)
    block_task = cocotb.start_soon(block.run())
    model_task = model.start()
    await wait_ack(dut, model)
    await release(dut, trace)
    await run_to_end(dut, model)
    await ClockCycles(dut.clk_i, 20)
    model.check()
    check_memory(trace, segments, block)
    reads = {a: n for a, n in block.device_reads.items()}
    assert reads == trace.device_reads(), "device reads differ from Spike's"
    dut._log.info(
        f"{program}: {model.count} steps, {model.records} records, {model.cycles} cycles, stalls {model.stalls}"
    )
    block_task.cancel()
    model_task.cancel()
    return model


# -----------------------------------------------------------------------------
# Programs end to end
# -----------------------------------------------------------------------------

PROGRAMS = os.environ.get("KUN_MODEL_PROGRAMS", "").split()


@cocotb.test()
async def programs_complete(dut):
    """Each program retires its whole trace with every load checked."""
    failures = []
    for index, program in enumerate(PROGRAMS or st.PROGRAMS):
        latency = 3 + 5 * (index % 3)
        try:
            await run_program(dut, program, latency=latency, ready_period=index % 4 + 2 if index % 2 else 0)
        except AssertionError as exc:
            failures.append(f"{program}: {str(exc)[:300]}")
    assert not failures, "\n".join(failures)


# -----------------------------------------------------------------------------
# Skew invariance
# -----------------------------------------------------------------------------

BLOCK_SIDE = ("dreq_ready_o", "drsp_o", "freq_ready_o", "frsp_o", "restore_o", "irq_o")
CORE_SIDE = ("retire_i", "dreq_valid_i", "dreq_i", "freq_valid_i", "freq_i", "inv_ack_i")


@cocotb.test()
async def skewed_models_match(dut):
    """Core 1 fed core 0's inputs three cycles late drives core 0's outputs three cycles late."""
    skew = 3
    trace, segments, block, model0 = setup(dut, "atomics", latency=7, ready_period=3)
    model1 = CoreModel(dut, 1, trace, device_ranges=[DEVICE_RANGE])
    await reset(dut)
    cocotb.start_soon(block.run())
    model0.start()
    model1.start()

    initial = {name: kt.RESTORE.pack(halt_req=1) if name == "restore_o" else 0 for name in BLOCK_SIDE}
    line = [dict(initial) for _ in range(skew - 1)]
    history = []

    async def delay_line():
        while True:
            await RisingEdge(dut.clk_i)
            line.append({name: int(getattr(dut, f"core0_{name}").value) for name in BLOCK_SIDE})
            for name, value in line.pop(0).items():
                getattr(dut, f"core1_{name}").value = value

    cocotb.start_soon(delay_line())
    await wait_ack(dut, model0)
    await release(dut, trace)

    mismatches = 0
    for _ in range(CYCLE_LIMIT):
        await RisingEdge(dut.clk_i)
        out0 = tuple(int(getattr(dut, f"core0_{name}").value) for name in CORE_SIDE)
        out1 = tuple(int(getattr(dut, f"core1_{name}").value) for name in CORE_SIDE)
        history.append(out0)
        if len(history) > skew and out1 != history[-1 - skew]:
            mismatches += 1
        if model1.done:
            break
    assert model1.done, "trailing model did not finish"
    assert mismatches == 0, f"{mismatches} cycles where core 1 differs from core 0 delayed"
    model0.check()
    model1.check()


# -----------------------------------------------------------------------------
# Halt, restore and resume
# -----------------------------------------------------------------------------


async def halt(dut, model, drain=0, core=0):
    restore = getattr(dut, f"core{core}_restore_o")
    await RisingEdge(dut.clk_i)
    restore.value = kt.RESTORE.pack(halt_req=1, halt_drain=drain)
    await wait_ack(dut, model, core)


async def restore_state(dut, trace, target, model, corrupt=None, core=0, minstret=None, mcycle=None,
                        duplicate=None):
    """Write every shadow entry, load the PC, invalidate, resume. minstret
    defaults to the instret mirror at the target and mcycle to the model's
    mcycle at the halt plus the cycles since, as the block's mirrors give
    them."""
    restore = getattr(dut, f"core{core}_restore_o")
    inv_ack = getattr(dut, f"core{core}_inv_ack_i")
    state = trace.state_at(target)
    state[(kt.DEST_CSR, kt.CSR_MINSTRET)] = instret_mirror(trace)[target] if minstret is None else minstret
    elapsed = model.cycles - model.halt_cycle
    state[(kt.DEST_CSR, kt.CSR_MCYCLE)] = model.mcycle_at_halt + elapsed if mcycle is None else mcycle
    if corrupt is not None:
        state[corrupt] ^= 0x10
    writes = [{"valid": 1, "dest": d, "idx": i, "data": v} for (d, i), v in state.items()]
    if duplicate is not None:
        writes = [w for w in writes if (w["dest"], w["idx"]) != duplicate[1]]
        writes.append(dict(next(w for w in writes if (w["dest"], w["idx"]) == duplicate[0])))

    await RisingEdge(dut.clk_i)
    restore.value = kt.RESTORE.pack(halt_req=1, inv_req=1)
    acked = False
    for first in range(0, len(writes), 2):
        await RisingEdge(dut.clk_i)
        acked |= bool(int(inv_ack.value))
        restore.value = kt.RESTORE.pack(halt_req=1, wr=[writes[first], writes[first + 1] if first + 1 < len(writes) else {}])
    await RisingEdge(dut.clk_i)
    restore.value = kt.RESTORE.pack(halt_req=1, pc_load=1, pc=trace.pc_at(target))
    await RisingEdge(dut.clk_i)
    acked |= bool(int(inv_ack.value))
    restore.value = kt.RESTORE.pack(halt_req=1)
    await RisingEdge(dut.clk_i)
    restore.value = kt.RESTORE.pack(halt_req=0)
    assert acked, "inv_ack never pulsed"


async def rollback(dut, model, block, trace, halt_at, target, given=True, **restore_args):
    while model.count < halt_at:
        await RisingEdge(dut.clk_i)
    block.silent = True
    await halt(dut, model)
    block.drop_outstanding()
    block.silent = False
    block.rollback(target)
    if given:
        model.set_resume_count(target)
    await restore_state(dut, trace, target, model, **restore_args)


@cocotb.test()
async def rollback_replays(dut):
    """A halt without drain and a restore to an earlier count finish the
    program, with the resume count given and, the second time, found from
    the restored PC, state and minstret."""
    trace, segments, block, model = setup(dut, "alu_branch", latency=5)
    await reset(dut)
    cocotb.start_soon(block.run())
    model.start()
    await wait_ack(dut, model)
    await release(dut, trace)

    for halt_at, target, given in ((3000, 2400, True), (5000, 4950, False)):
        await rollback(dut, model, block, trace, halt_at, target, given)
        await ClockCycles(dut.clk_i, 2)
        assert model.restores[-1]["position"] == target, model.restores[-1]
        assert model.count == target, f"resumed at count {model.count}, restored {target}"

    await run_to_end(dut, model)
    await ClockCycles(dut.clk_i, 20)
    model.check()
    check_memory(trace, segments, block)


@cocotb.test()
async def rollback_across_traps(dut):
    """A rollback over traps resumes at the retirement count of the
    restored step, which counts the traps, while minstret is restored from
    the instret mirror, which does not."""
    trace, segments, block, model = setup(dut, "traps", latency=4)
    traps = [step.index for step in trace.steps if step.trap is not None]
    target = traps[3] + 1
    mirror = instret_mirror(trace)
    assert mirror[target] < target, "the traps program has no trap before the target"
    await reset(dut)
    cocotb.start_soon(block.run())
    model.start()
    await wait_ack(dut, model)
    await release(dut, trace)
    await rollback(dut, model, block, trace, traps[5] + 4, target, given=False)
    await ClockCycles(dut.clk_i, 2)
    assert model.count == target and not model.errors, (model.count, model.errors)
    await run_to_end(dut, model)
    model.check()
    check_memory(trace, segments, block)


@cocotb.test()
async def drain_halt_presents_stores(dut):
    """A draining halt presents every retired store before halt_ack."""
    trace, segments, block, model = setup(dut, "store_loop", latency=5, ready_period=2)
    await reset(dut)
    cocotb.start_soon(block.run())
    model.start()
    await wait_ack(dut, model)
    await release(dut, trace)
    while model.count < 2000:
        await RisingEdge(dut.clk_i)
    await halt(dut, model, drain=1)
    retired = model.count
    stores = [s for s in trace.stores() if s[0] < retired]
    assert len(block.journal) == len(stores), f"{len(block.journal)} stores presented, {len(stores)} retired"
    restore = dut.core0_restore_o
    await RisingEdge(dut.clk_i)
    restore.value = kt.RESTORE.pack(halt_req=0)
    await run_to_end(dut, model)
    model.check()
    check_memory(trace, segments, block)


@cocotb.test()
async def halt_presents_nothing(dut):
    """A halt without drain presents no request, not even a retired store
    that has not transferred, from the cycle after halt_req rises until the
    resume."""
    trace, segments, block, model = setup(dut, "store_loop", latency=5)
    await reset(dut)
    cocotb.start_soon(block.run())
    model.start()
    await wait_ack(dut, model)
    await release(dut, trace)
    while model.count < 1000:
        await RisingEdge(dut.clk_i)
    block.hold_data = True
    await ClockCycles(dut.clk_i, 50)
    assert model._stores_waiting(1), "no retired store waits with the port held"
    dut.core0_restore_o.value = kt.RESTORE.pack(halt_req=1)
    await ClockCycles(dut.clk_i, 2)
    for _ in range(40):
        await RisingEdge(dut.clk_i)
        assert not int(dut.core0_dreq_valid_i.value), "data request presented while halted without drain"


@cocotb.test()
async def retired_stores_bounded(dut):
    """With the data port held not ready, the model retires stores until
    STORE_QUEUE of them wait to be transferred and then retires no further
    store. Once the port is ready again the program completes."""
    trace, segments, block, model = setup(dut, "store_loop", latency=5)
    await reset(dut)
    cocotb.start_soon(block.run())
    model.start()
    await wait_ack(dut, model)
    await release(dut, trace)
    while model.count < 500:
        await RisingEdge(dut.clk_i)
    block.hold_data = True
    await ClockCycles(dut.clk_i, 400)
    retired = sum(1 for store in trace.stores() if store[0] < model.count)
    waiting = retired - len(block.journal)
    assert waiting == STORE_QUEUE, f"{waiting} retired stores wait with the port held, expected {STORE_QUEUE}"
    assert model.stalls["store_queue"] > 0, f"no store_queue stall counted: {model.stalls}"
    block.hold_data = False
    await run_to_end(dut, model)
    model.check()
    check_memory(trace, segments, block)


# -----------------------------------------------------------------------------
# Errors the model must report
# -----------------------------------------------------------------------------


@cocotb.test()
async def wrong_restore_value_reported(dut):
    """A register restored with a value Spike does not have is reported."""
    trace, segments, block, model = setup(dut, "muldiv", latency=4)
    await reset(dut)
    cocotb.start_soon(block.run())
    model.start()
    await wait_ack(dut, model)
    await release(dut, trace)
    while model.count < 800:
        await RisingEdge(dut.clk_i)
    block.silent = True
    await halt(dut, model)
    block.drop_outstanding()
    block.silent = False
    block.rollback(700)
    model.set_resume_count(700)
    await restore_state(dut, trace, 700, model, corrupt=(kt.DEST_INT, 8))
    await ClockCycles(dut.clk_i, 5)
    assert any("restore at step 700" in e and "index 0x8" in e for e in model.errors), model.errors


@cocotb.test()
async def wrong_counters_reported(dut):
    """minstret restored as the retirement count over traps, and mcycle
    restored below the core's own count, are each reported."""
    trace, segments, block, model = setup(dut, "traps", latency=4)
    traps = [step.index for step in trace.steps if step.trap is not None]
    target = traps[2] + 1
    await reset(dut)
    cocotb.start_soon(block.run())
    model.start()
    await wait_ack(dut, model)
    await release(dut, trace)
    await rollback(dut, model, block, trace, traps[3] + 2, target, minstret=target)
    await ClockCycles(dut.clk_i, 5)
    assert any("minstret written" in e for e in model.errors), model.errors
    model.errors.clear()
    await rollback(dut, model, block, trace, traps[4] + 2, traps[3] + 1, mcycle=10)
    await ClockCycles(dut.clk_i, 5)
    assert any("moves backwards" in e for e in model.errors), model.errors


@cocotb.test()
async def malformed_restore_reported(dut):
    """A restore that writes one register twice and leaves another out is
    reported."""
    trace, segments, block, model = setup(dut, "muldiv", latency=4)
    await reset(dut)
    cocotb.start_soon(block.run())
    model.start()
    await wait_ack(dut, model)
    await release(dut, trace)
    await rollback(dut, model, block, trace, 800, 700, duplicate=((kt.DEST_INT, 5), (kt.DEST_FP, 3)))
    await ClockCycles(dut.clk_i, 5)
    assert any("more than once" in e for e in model.errors), model.errors
    assert any("unwritten" in e for e in model.errors), model.errors


@cocotb.test()
async def late_response_reported(dut):
    """A response given after halt_req rose without drain is reported and
    not taken."""
    trace, segments, block, model = setup(dut, "muldiv", latency=12)
    await reset(dut)
    cocotb.start_soon(block.run())
    model.start()
    await wait_ack(dut, model)
    await release(dut, trace)
    restore = dut.core0_restore_o
    for _ in range(CYCLE_LIMIT):
        await RisingEdge(dut.clk_i)
        if model.count > 300 and (block.responses or block.beats or block.fetch_due):
            break
    restore.value = kt.RESTORE.pack(halt_req=1)
    await ClockCycles(dut.clk_i, 30)
    assert any("after halt_req rose" in e for e in model.errors), model.errors


@cocotb.test()
async def wrong_load_value_reported(dut):
    """A load response that differs from Spike's value is reported."""
    trace, segments, block, model = setup(dut, "stores", latency=4)
    block.corrupt_load = 5
    await reset(dut)
    cocotb.start_soon(block.run())
    model.start()
    await wait_ack(dut, model)
    await release(dut, trace)
    await run_to_end(dut, model)
    assert any("Spike has" in e for e in model.errors), model.errors


@cocotb.test()
async def unexpected_fetch_error_reported(dut):
    """A fetch error on a line that Spike executes is reported."""
    trace, segments, block, model = setup(dut, "smoke", latency=4)
    block.fetch_errors.add(trace.pc_at(10) & ~63)
    await reset(dut)
    cocotb.start_soon(block.run())
    model.start()
    await wait_ack(dut, model)
    await release(dut, trace)
    for _ in range(3000):
        await RisingEdge(dut.clk_i)
        if model.errors:
            break
    assert any("fetch returned an error" in e for e in model.errors), model.errors
