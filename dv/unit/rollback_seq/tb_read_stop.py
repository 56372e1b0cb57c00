# =============================================================================
# tb_read_stop.py
# Sequencer read stop in the detection cycle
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
    first,
    start_lockstep,
    start_split,
)
from seq_model import (  # noqa: E402
    CAUSE_SOURCE,
    ERR_BUS_WRITE,
    ERR_CRC,
    ERR_FETCH_DEVICE,
    ERR_REQ_DATA,
    ERR_SELFTEST,
    FATAL_CAUSES,
    MISMATCH_CAUSES,
    MODE_DETECT,
    MODE_ROLLBACK,
    MODE_SPLIT,
    CoreModel,
    WalkModel,
    make_cfg,
)

SEQ_EXIT_HALT = 11
SEQ_EXIT_DRAIN = 12

# -----------------------------------------------------------------------------
# Steps
# -----------------------------------------------------------------------------


async def open_mode(bench, mode, skew=2):
    """Reset, then START in the given mode and let it run a few cycles."""
    bench.cores = [CoreModel(bench.rng), CoreModel(bench.rng)]
    bench.walk = WalkModel()
    bench.cfg = make_cfg(MODE_SPLIT, skew, CFG_TIMEOUT)
    await bench.reset()
    await bench.run(6)
    if mode == MODE_SPLIT:
        await start_split(bench, f"mode {mode} start")
    else:
        await start_lockstep(bench, mode, skew, idle_delay=2, what=f"mode {mode} start")
    await bench.run(5)


async def error_cycle(bench, cause):
    """Drives the error for one cycle and returns that cycle."""
    source = CAUSE_SOURCE[cause]
    bench.err[source] = {"valid": 1, "cause": cause, "addr": 0x80}
    detect = bench.now
    await bench.step()
    bench.err[source] = {}
    return detect


def check_stop(bench, detect, what, stops):
    """read_stop_o in the detection cycle, and never before it."""
    history = bench.history
    early = first(history, max(detect - 20, 0), detect, lambda s: s["read_stop_o"])
    if early is not None:
        bench.error(f"{what}: read_stop_o at {early}, before the error at {detect}")
    if bool(history[detect]["read_stop_o"]) != stops:
        bench.error(f"{what}: read_stop_o {history[detect]['read_stop_o']} in the detection "
                    f"cycle {detect}, expected {int(stops)}")


def check_escalated(bench, detect, what):
    history = bench.history
    begin = first(history, detect, len(history), lambda s: s["escalate_o"])
    if begin != detect + 1:
        bench.error(f"{what}: escalate_o at {begin}, expected {detect + 1}")

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=900, timeout_unit="us")
async def read_stop_at_escalation(dut):
    """Every error that escalates from lockstep operation raises read_stop_o
    in its detection cycle, as a mismatch that starts a rollback does: in
    mode 1 every mismatch and fatal error, in mode 2 every fatal error. The
    bus and io then start no device or atomic read after that cycle. In
    split mode, and for an error that does not escalate, the reads run on."""
    bench = Bench(dut, SEED + 300)
    await bench.start_clock()
    cases = [(MODE_DETECT, cause, True, True) for cause in MISMATCH_CAUSES + FATAL_CAUSES]
    cases += [(MODE_ROLLBACK, cause, True, True) for cause in FATAL_CAUSES]
    cases += [(MODE_DETECT, ERR_SELFTEST, True, True), (MODE_ROLLBACK, ERR_CRC, True, False),
              (MODE_SPLIT, ERR_SELFTEST, False, True), (MODE_SPLIT, ERR_BUS_WRITE, False, False),
              (MODE_DETECT, ERR_FETCH_DEVICE, False, False)]
    for mode, cause, stops, escalates in cases:
        what = f"cause {cause} in mode {mode}"
        await open_mode(bench, mode)
        detect = await error_cycle(bench, cause)
        await bench.run(10)
        check_stop(bench, detect, what, stops)
        if escalates:
            check_escalated(bench, detect, what)
    bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def read_stop_at_escalation_in_exit(dut):
    """A mode 1 mismatch while the lockstep exit waits for the cores' halt
    or for the drain, where a drain point presented before the halt can
    still be handed to the bus, raises read_stop_o in its detection cycle."""
    bench = Bench(dut, SEED + 310)
    await bench.start_clock()
    for state, cause in ((SEQ_EXIT_HALT, ERR_REQ_DATA), (SEQ_EXIT_DRAIN, ERR_CRC)):
        what = f"cause {cause} in exit state {state}"
        await open_mode(bench, MODE_DETECT)
        bench.io_idle = 0
        bench.cfg = make_cfg(MODE_SPLIT, 2, CFG_TIMEOUT)
        reached = False
        for _ in range(200):
            await bench.step()
            if int(dut.state_d.value) == state:
                reached = True
                break
        if not reached:
            bench.error(f"{what}: state never reached")
            continue
        detect = await error_cycle(bench, cause)
        if bench.history[detect]["escalate_o"]:
            bench.error(f"{what}: escalated before the error")
        await bench.run(10)
        bench.io_idle = 1
        check_stop(bench, detect, what, True)
        check_escalated(bench, detect, what)
    bench.finish()
