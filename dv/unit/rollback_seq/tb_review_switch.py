# =============================================================================
# tb_review_switch.py
# Mismatch in the cycle of a switch to mode 1
# =============================================================================

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from seq_bench import SEED, cycles_where, halt  # noqa: E402
from seq_model import ERR_CRC, MODE_DETECT, MODE_ROLLBACK, make_cfg  # noqa: E402
from tb_rollback import lockstep_bench, mismatch  # noqa: E402

CFG_TIMEOUT = 400


@cocotb.test(timeout_time=300, timeout_unit="us")
async def mismatch_at_switch_to_detect(dut):
    """The boundary at which mode 1 takes effect meets a mismatch in the same
    cycle. Interface 4.6 escalates every mismatch from that boundary on, and
    a rollback, if one starts, must run in mode 2 (the checkpoint unit logs
    no undo word and keeps every bank off in mode 1)."""
    skew = 2
    bench = await lockstep_bench(dut, SEED + 920, skew)
    bench.cfg = make_cfg(MODE_DETECT, skew, CFG_TIMEOUT)
    await bench.run(10)
    bench.mode_switch = 1
    detect = await mismatch(bench, ERR_CRC)
    bench.mode_switch = 0
    await bench.run(200)
    history = bench.history
    escalated = cycles_where(history, detect, bench.now, lambda s: s["escalate_o"])
    rolled = cycles_where(history, detect, bench.now, lambda s: s["rollback_o"])
    if not escalated:
        bench.error(f"no escalation after the mismatch at {detect}")
    if rolled:
        modes = sorted({history[t]["mode_o"] for t in rolled})
        if modes != [MODE_ROLLBACK]:
            bench.error(f"rollback from {rolled[0]} to {rolled[-1]} with mode_o {modes}")
        running = [t for t in rolled if not halt(history[t], 0)]
        if running:
            bench.error(f"leading core running at {running[:4]} during the rollback")
    bench.finish()
