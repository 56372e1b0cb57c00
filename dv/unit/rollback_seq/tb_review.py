# =============================================================================
# tb_review.py
# Sequencer races at detection found by review
# =============================================================================

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from seq_bench import SEED, cycles_where, first, halt  # noqa: E402
from seq_model import (  # noqa: E402
    ERR_ACK_TIMEOUT,
    ERR_CRC,
    ERR_SB_ECC,
    MODE_ROLLBACK,
    MODE_SPLIT,
    make_cfg,
)
from tb_rollback import (  # noqa: E402
    TARGET_EPOCH,
    expect_retry_escalation,
    lockstep_bench,
    mismatch,
    rollback_count,
)

CFG_TIMEOUT = 400

# -----------------------------------------------------------------------------
# Steps
# -----------------------------------------------------------------------------


async def mismatch_with_verify(bench, offset):
    """Drives a mismatch and a verified epoch offset cycles after it (-1, 0
    or 1) and returns the detection cycle."""
    if offset == -1:
        bench.verified = {"valid": 1, "epoch": TARGET_EPOCH}
        await bench.step()
        bench.verified = {}
    if offset == 0:
        bench.verified = {"valid": 1, "epoch": TARGET_EPOCH}
    detect = await mismatch(bench, ERR_CRC)
    if offset == 1:
        bench.verified = {"valid": 1, "epoch": TARGET_EPOCH}
        await bench.step()
    bench.verified = {}
    return detect


def expect_rollback(bench, detect, what):
    history = bench.history
    if cycles_where(history, detect, bench.now, lambda s: s["escalate_o"]):
        bench.error(f"{what}: escalated, expected a rollback")
    if not cycles_where(history, detect, bench.now, lambda s: s["rollback_start_o"]):
        bench.error(f"{what}: no rollback started")

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


async def progress_at_detection(dut, seed, offset):
    """Interface 5.8: epochs verify up to the cycle after detection, and the
    second verify after a resume clears the retry counter before the new
    rollback counts. With RETRY_LIMIT 2 one more rollback without progress
    is then made before a mismatch escalates."""
    skew = 2
    bench = await lockstep_bench(dut, seed, skew)
    bench.cfg = make_cfg(MODE_ROLLBACK, skew, CFG_TIMEOUT, retry_limit=2)
    await rollback_count(bench, skew, "first rollback", verifies=1)
    # The second verify after the resume meets the next detection
    detect = await mismatch_with_verify(bench, offset)
    await bench.run(2)
    expect_rollback(bench, detect, "mismatch with progress")
    await bench.wait_for("resume", lambda s: not s["rollback_o"], 400)
    await bench.run(skew + 6)
    # The counter then stands at 1, so one more rollback without progress is
    # made and the mismatch after it escalates
    await rollback_count(bench, skew, "rollback after the progress", verifies=0)
    await expect_retry_escalation(bench, "limit 2 reached")
    bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def retry_clear_in_detection_cycle(dut):
    """The counter clear of a verify in the detection cycle is kept, and the
    new rollback counts from zero."""
    await progress_at_detection(dut, SEED + 900, offset=0)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def retry_clear_after_detection(dut):
    """A verify in the cycle after detection, the last cycle in which epochs
    verify, still counts as progress."""
    await progress_at_detection(dut, SEED + 901, offset=1)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def retry_clear_before_detection(dut):
    """Reference case: the same verify one cycle before detection clears the
    counter."""
    await progress_at_detection(dut, SEED + 902, offset=-1)


@cocotb.test(timeout_time=300, timeout_unit="us")
async def target_logged_at_freeze(dut):
    """Interface 5.8 takes the target two cycles after detection. Here the
    last epoch opened in mode 1 verifies in the detection cycle, so the
    target is an epoch opened in mode 2 and the mismatch must start a
    rollback."""
    bench = await lockstep_bench(dut, SEED + 903, 2)
    bench.target["logged"] = 0
    bench.verified = {"valid": 1, "epoch": TARGET_EPOCH}
    detect = await mismatch(bench, ERR_CRC)
    bench.verified = {}
    bench.target["logged"] = 1
    await bench.run(30)
    expect_rollback(bench, detect, "target opened in mode 2 at the freeze")
    bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def halt_timeout_with_held_request(dut):
    """Interface 5.8 and 9.2 escalate with cause 11 when a halt acknowledge
    is missing during a rollback. The leading core here keeps a data request
    presented and never acknowledges. Section 10 holds its dreq_ready_o low
    until the acknowledge, and section 3.6 counts such a cycle because the
    halt is not draining."""
    timeout = 20
    bench = await lockstep_bench(dut, SEED + 904, 2)
    bench.cfg = make_cfg(MODE_ROLLBACK, 2, timeout)
    bench.cores[0].never_ack_halt = True
    detect = await mismatch(bench, ERR_CRC)
    # The ingress holds the request from the halt until the acknowledge
    bench.held = [1, 0]
    await bench.run(40 * timeout)
    history = bench.history
    escalate = first(history, detect, bench.now, lambda s: s["escalate_o"])
    causes = [history[t]["err"]["cause"] for t in range(detect, bench.now)
              if history[t]["err"]["valid"]]
    if escalate is None or causes != [ERR_ACK_TIMEOUT]:
        bench.error(f"no acknowledge timeout within {40 * timeout} cycles (escalate "
                    f"{escalate}, causes {causes}), the rollback waits for ever")
    bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def halt_timeout_without_request(dut):
    """Reference case: the same core without a held request times out."""
    timeout = 20
    bench = await lockstep_bench(dut, SEED + 905, 2)
    bench.cfg = make_cfg(MODE_ROLLBACK, 2, timeout)
    bench.cores[0].never_ack_halt = True
    detect = await mismatch(bench, ERR_CRC)
    await bench.run(4 * timeout)
    history = bench.history
    causes = [history[t]["err"]["cause"] for t in range(detect, bench.now)
              if history[t]["err"]["valid"]]
    if causes != [ERR_ACK_TIMEOUT]:
        bench.error(f"causes {causes}, expected ERR_ACK_TIMEOUT")
    bench.finish()



async def exit_drain_end(bench, cause):
    """Runs a lockstep exit to its drain wait and ends the wait in the cycle
    of an error report. Returns the error cycle."""
    bench.sb_empty = 0
    bench.cfg = make_cfg(MODE_SPLIT, 2, CFG_TIMEOUT)
    await bench.wait_for("exit close", lambda s: s["close_req_o"], 60)
    await bench.wait_for("exit drain", lambda s: not s["close_req_o"], 60)
    await bench.run(3)
    bench.sb_empty = 1
    return await mismatch(bench, cause)


def pc_loads(bench, begin, end):
    return [(t, hex(bench.history[t]["restore"][0]["pc"])) for t in range(begin, end)
            if bench.history[t]["restore"][0]["pc_load"]]


@cocotb.test(timeout_time=300, timeout_unit="us")
async def exit_pc_load_after_escalation(dut):
    """A fatal error in the cycle that ends the exit's drain wait escalates.
    Interface 3.6 and 8: the escalation holds the cores halted and neither
    restores nor resumes them, so the exit's pc_load must not reach them."""
    bench = await lockstep_bench(dut, SEED + 906, 2)
    fatal = await exit_drain_end(bench, ERR_SB_ECC)
    await bench.run(20)
    history = bench.history
    escalate = first(history, fatal, bench.now, lambda s: s["escalate_o"])
    if escalate is None:
        bench.error("no escalation")
    else:
        loads = pc_loads(bench, escalate, bench.now)
        if loads:
            bench.error(f"pc_load at {loads} after the escalation at {escalate}")
    bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def exit_pc_load_in_rollback(dut):
    """A mismatch in the cycle that ends the exit's drain wait starts a
    rollback. Interface 10 gives one pc_load, with the target's start PC
    after the last restore write, and no exit pc_load with the split PCs."""
    bench = await lockstep_bench(dut, SEED + 907, 2)
    detect = await exit_drain_end(bench, ERR_CRC)
    resume = await bench.wait_for("resume", lambda s: not halt(s, 0), 400)
    loads = pc_loads(bench, detect, resume if resume is not None else bench.now)
    if len(loads) != 1:
        bench.error(f"pc_load at {loads} during the rollback, expected one")
    bench.finish()
