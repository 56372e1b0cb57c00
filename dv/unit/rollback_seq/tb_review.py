# =============================================================================
# tb_review.py
# Sequencer races at detection found by review
# =============================================================================

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from seq_bench import (  # noqa: E402
    SEED,
    cycles_where,
    first,
    halt,
    open_bench,
    start_split,
)
from seq_model import (  # noqa: E402
    CAUSE_SOURCE,
    ERR_ACK_TIMEOUT,
    ERR_CRC,
    ERR_SB_ECC,
    ERR_SELFTEST,
    MODE_DETECT,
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


# -----------------------------------------------------------------------------
# Escalation in a cycle that ends a mode change
# -----------------------------------------------------------------------------

SEQ_ENTRY_DRAIN = 5
SEQ_ENTRY_INIT = 6
SEQ_RUN_LOCK = 9
SEQ_EXIT_LOAD = 13
SEQ_RB_LOAD = 16
CHANGE_STROBES = ("shadow_init_o", "epoch_entry_o", "count_load_o")


async def run_to_state(bench, state, limit=200):
    """Steps until the sequencer's next state is the one given."""
    for _ in range(limit):
        await bench.step()
        if int(bench.dut.state_d.value) == state:
            return True
    bench.error(f"state {state} not reached within {limit} cycles")
    return False


async def escalate_in_state(bench, state, cause):
    """Raises the error for one cycle and checks that the sequencer was in
    the given state in that cycle. Returns the error cycle."""
    source = CAUSE_SOURCE[cause]
    bench.err[source] = {"valid": 1, "cause": cause, "addr": 0x40}
    error = bench.now
    await bench.step()
    seen = int(bench.dut.state_q.value)
    bench.err[source] = {}
    if seen != state:
        bench.error(f"error at {error} in state {seen}, expected state {state}")
    await bench.run(40)
    return error


def check_change_ended(bench, error, what):
    """Interface 4.2: the escalation ends the change. mode_o keeps its
    value from the error cycle, and no shadow_init_o, epoch_entry_o or
    count_load_o follows."""
    history = bench.history
    escalate = first(history, error, bench.now, lambda s: s["escalate_o"])
    if escalate != error + 1:
        bench.error(f"{what}: escalate_o at {escalate}, expected {error + 1}")
    mode = history[error]["mode_o"]
    for t in range(error + 1, bench.now):
        s = history[t]
        strobes = [name for name in CHANGE_STROBES if s[name]]
        if strobes or s["mode_o"] != mode:
            bench.error(f"{what}: at {t} mode_o {s['mode_o']} (was {mode}) and {strobes} after "
                        f"the error at {error}")
            return


async def split_to_entry_drain(dut, seed, mode):
    """Split mode, then a change to the given lockstep mode with a write
    outstanding past both acknowledges, so the entry waits in its drain."""
    bench = await open_bench(dut, seed)
    await start_split(bench, "split start")
    await bench.run(10)
    bench.wr_idle = [1, 0]
    bench.cfg = make_cfg(mode, 2, CFG_TIMEOUT)
    if await run_to_state(bench, SEQ_ENTRY_DRAIN, 60):
        await bench.run(12)
    return bench


@cocotb.test(timeout_time=300, timeout_unit="us")
async def escalation_at_entry_drain_end(dut):
    """A self-test failure in the cycle in which the bus goes idle and the
    entry from split mode would load the shadow and change the mode. The
    mode stays split and no entry strobe is given."""
    for number, cause in enumerate((ERR_SELFTEST,)):
        bench = await split_to_entry_drain(dut, SEED + 960 + number, MODE_ROLLBACK)
        bench.wr_idle = [1, 1]
        error = await escalate_in_state(bench, SEQ_ENTRY_DRAIN, cause)
        check_change_ended(bench, error, f"cause {cause} at the end of the entry drain")
        if bench.history[error + 1]["mode_o"] != MODE_SPLIT:
            bench.error(f"mode_o {bench.history[error + 1]['mode_o']} after the escalation, "
                        f"expected split")
        bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def escalation_at_entry_init(dut):
    """An escalating error in the cycle after the shadow load of an entry,
    in which the retirement counts would be set. No count_load_o follows."""
    for number, cause in enumerate((ERR_SELFTEST, ERR_SB_ECC)):
        bench = await split_to_entry_drain(dut, SEED + 965 + number, MODE_DETECT)
        bench.wr_idle = [1, 1]
        if await run_to_state(bench, SEQ_ENTRY_INIT, 4):
            error = await escalate_in_state(bench, SEQ_ENTRY_INIT, cause)
            check_change_ended(bench, error, f"cause {cause} in the entry's count load cycle")
        bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def escalation_at_lockstep_switch(dut):
    """An escalating error at the boundary at which a switch between modes 1
    and 2 takes effect. The old mode stays in force."""
    cases = [(MODE_ROLLBACK, MODE_DETECT, ERR_SELFTEST), (MODE_ROLLBACK, MODE_DETECT, ERR_SB_ECC),
             (MODE_DETECT, MODE_ROLLBACK, ERR_SELFTEST), (MODE_DETECT, MODE_ROLLBACK, ERR_CRC)]
    for number, (old, new, cause) in enumerate(cases):
        bench = await lockstep_bench(dut, SEED + 970 + number, 2, mode=old, clock=(number == 0))
        bench.cfg = make_cfg(new, 2, CFG_TIMEOUT)
        await bench.run(10)
        bench.mode_switch = 1
        error = await escalate_in_state(bench, SEQ_RUN_LOCK, cause)
        bench.mode_switch = 0
        check_change_ended(bench, error, f"cause {cause} at the switch from mode {old} to {new}")
        bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def escalation_at_exit_load(dut):
    """An escalating error in the cycle after the exit's pc_load, in which
    split mode would take effect. The lockstep mode stays in force."""
    for number, cause in enumerate((ERR_SELFTEST, ERR_SB_ECC)):
        bench = await lockstep_bench(dut, SEED + 980 + number, 2, clock=(number == 0))
        bench.cfg = make_cfg(MODE_SPLIT, 2, CFG_TIMEOUT)
        if await run_to_state(bench, SEQ_EXIT_LOAD, 200):
            error = await escalate_in_state(bench, SEQ_EXIT_LOAD, cause)
            check_change_ended(bench, error, f"cause {cause} in the exit's load cycle")
        bench.finish()


@cocotb.test(timeout_time=300, timeout_unit="us")
async def escalation_at_rollback_load(dut):
    """Reference case: an escalating error in the rollback's count load
    cycle, which already dropped count_load_o."""
    bench = await lockstep_bench(dut, SEED + 985, 2)
    await mismatch(bench, ERR_CRC)
    if await run_to_state(bench, SEQ_RB_LOAD, 200):
        error = await escalate_in_state(bench, SEQ_RB_LOAD, ERR_SELFTEST)
        check_change_ended(bench, error, "self-test failure in the rollback's count load cycle")
    bench.finish()
