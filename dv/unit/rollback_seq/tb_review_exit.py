# =============================================================================
# tb_review_exit.py
# Lockstep exit started at a rollback resume
# =============================================================================

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from seq_bench import SEED  # noqa: E402
from seq_model import ERR_CRC, MODE_SPLIT, make_cfg  # noqa: E402
from tb_rollback import lockstep_bench, mismatch  # noqa: E402

CFG_TIMEOUT = 400


@cocotb.test(timeout_time=300, timeout_unit="us")
async def exit_after_rollback_stale_ack(dut):
    """A MODE write to split during a rollback starts the exit's draining
    halt in the cycle after the resume. The trailing core is released SKEW
    cycles after the leading one, and its acknowledge of the rollback halt is
    still high when a fast leading core acknowledges the draining halt. The
    exit must not pass its halt wait on it. Interface 3.6 gives pc_load only
    while both halt_req and halt_ack_i are high, and 9.4 has the trailing
    core present its stores before the switch."""
    skew = 4
    bench = await lockstep_bench(dut, SEED + 921, skew)
    bench.cores[0].halt_delay = (2, 2)
    bench.cores[1].halt_delay = (6, 6)
    detect = await mismatch(bench, ERR_CRC)
    await bench.run(20)
    bench.cfg = make_cfg(MODE_SPLIT, skew, CFG_TIMEOUT)
    await bench.wait_for("split after the exit", lambda s: s["mode_o"] == MODE_SPLIT, 400)
    history = bench.history
    for t in range(detect, bench.now):
        r = history[t]["restore"]
        if r[0]["pc_load"] and not all(history[t]["halt_ack"]):
            bench.error(f"pc_load at {t} with halt_ack {history[t]['halt_ack']}")
    bench.finish()
