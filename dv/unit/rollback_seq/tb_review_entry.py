# =============================================================================
# tb_review_entry.py
# Lockstep entry from split mode with fast acknowledges
# =============================================================================

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from seq_bench import (  # noqa: E402
    CFG_TIMEOUT,
    SEED,
    Bench,
    entry_tail,
    halt,
    start_lockstep,
    start_split,
)
from seq_model import MODE_DETECT, MODE_ROLLBACK, MODE_SPLIT, make_cfg  # noqa: E402

# -----------------------------------------------------------------------------
# Steps
# -----------------------------------------------------------------------------


async def fast_bench(dut, seed, skew, clock):
    bench = Bench(dut, seed)
    if clock:
        await bench.start_clock()
    for core in bench.cores:
        core.halt_delay = (1, 1)
    bench.cfg = make_cfg(MODE_SPLIT, skew, CFG_TIMEOUT)
    await bench.reset()
    await bench.run(8)
    return bench


def check_one_halt(bench, begin, what):
    """Each core's halt_req rises once and falls once, at its release."""
    history = bench.history
    for n in range(2):
        levels = [halt(history[t], n) for t in range(begin, bench.now)]
        edges = [begin + k for k in range(1, len(levels)) if levels[k] != levels[k - 1]]
        if len(edges) != 2:
            bench.error(f"{what}: core {n} halt_req changes at {edges[:8]}, expected one rise "
                        f"and one fall")

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=300, timeout_unit="us")
async def split_to_lockstep_fast_acknowledge(dut):
    """A change from split mode with the bus idle and cores that acknowledge
    one cycle after halt_req reaches the entry writes three cycles after the
    halt rose. The trailing core's halt_req switches to the skew line there,
    and at SKEW 4 that line must already hold the new halt. Interface 3.6
    and 4.4 give the writes only while halt_req and halt_ack_i are high."""
    for skew in (1, 2, 3, 4):
        bench = await fast_bench(dut, SEED + 930 + skew, skew, clock=(skew == 1))
        what = f"split to mode 1 with fast acknowledges, skew {skew}"
        await start_split(bench, what)
        await bench.run(10)
        begin = bench.now
        bench.cfg = make_cfg(MODE_DETECT, skew, CFG_TIMEOUT)
        await bench.wait_for(f"{what} halt", lambda s: halt(s, 0) and halt(s, 1), 20)
        await entry_tail(bench, begin, MODE_DETECT, skew, what, skew_write=False)
        check_one_halt(bench, begin, what)
        bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def reentry_after_exit_fast_acknowledge(dut):
    """A MODE write back to lockstep in the first cycle of split mode after
    an exit halts both cores one cycle after their release, which leaves a
    single low cycle in the skew line."""
    skew = 4
    bench = await fast_bench(dut, SEED + 940, skew, clock=True)
    await start_lockstep(bench, MODE_ROLLBACK, skew, what="entry before the exit")
    await bench.run(10)
    bench.cfg = make_cfg(MODE_SPLIT, skew, CFG_TIMEOUT)
    await bench.wait_for("split after the exit",
                         lambda s: s["mode_o"] == MODE_SPLIT and not s["mode_busy_o"], 200)
    begin = bench.now
    what = f"re-entry after the exit, skew {skew}"
    bench.cfg = make_cfg(MODE_DETECT, skew, CFG_TIMEOUT)
    await bench.wait_for(f"{what} halt", lambda s: halt(s, 0) and halt(s, 1), 20)
    await entry_tail(bench, begin, MODE_DETECT, skew, what, skew_write=False)
    check_one_halt(bench, begin, what)
    bench.finish()
