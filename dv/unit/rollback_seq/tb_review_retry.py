# =============================================================================
# tb_review_retry.py
# Retry counter cleared in the detection cycle
# =============================================================================

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from seq_bench import SEED  # noqa: E402
from seq_model import MODE_ROLLBACK, make_cfg  # noqa: E402
from tb_review import expect_rollback, mismatch_with_verify  # noqa: E402
from tb_rollback import expect_retry_escalation, lockstep_bench, rollback_count  # noqa: E402

CFG_TIMEOUT = 400
RETRY_LIMIT = 4


@cocotb.test(timeout_time=900, timeout_unit="us")
async def retry_clear_from_count_in_detection_cycle(dut):
    """Three rollbacks without progress leave the counter at 3. The next
    mismatch meets the second verify after the resume in its detection
    cycle, so the counter steps from 3 straight to 1 (interface 5.8). Three
    more rollbacks without progress then reach RETRY_LIMIT 4, and the
    mismatch after them escalates."""
    skew = 2
    bench = await lockstep_bench(dut, SEED + 930, skew)
    bench.cfg = make_cfg(MODE_ROLLBACK, skew, CFG_TIMEOUT, retry_limit=RETRY_LIMIT)
    for number in range(2):
        await rollback_count(bench, skew, f"rollback {number + 1} without progress", verifies=0)
    await rollback_count(bench, skew, "rollback 3 with one verify", verifies=1)

    detect = await mismatch_with_verify(bench, 0)
    await bench.run(2)
    expect_rollback(bench, detect, "mismatch at the second verify")
    await bench.wait_for("resume", lambda s: not s["rollback_o"], 400)
    await bench.run(skew + 6)

    for number in range(RETRY_LIMIT - 1):
        await rollback_count(bench, skew, f"rollback {number + 2} after the clear", verifies=0)
    await expect_retry_escalation(bench, f"limit {RETRY_LIMIT} reached")
    bench.finish()
