# =============================================================================
# test_rollback.py
# Directed mismatches and recovery time in lockstep with rollback
# =============================================================================

import json
import os

import pytest

import top_build
from top_build import Job

MODULE = "cocotb_rollback"

# One case of each of causes 1 to 4 runs at every skew, the replay case at
# skews 1 and 4, the other fields at one skew each. KUN_ROLLBACK_ALL=1 (make
# test-rollback) runs every case at every skew.
CAUSES = ["fetch_addr", "addr", "crc_wdata", "watchdog"]
FIELDS = ["fetch_id", "fetch_valid", "op", "id", "size", "data", "store_data", "amo",
          "order_fence", "order_amo", "pc", "valid", "crc_pc", "crc_dest"]
# Cases on the atomics program run about four times as long as the others
SLOW = {"amo", "order_amo", "crc_dest"}
SKEWS = (1, 2, 3, 4)
SWEEP = os.environ.get("KUN_ROLLBACK_ALL") == "1"


def rollback_job(testcase, seed, skew, cost=1, **env):
    values = {"KUN_SKEW": skew}
    values.update(env)
    return Job(MODULE, testcase, seed=seed, env=values, cost=cost)


def jobs():
    result = []
    for number, case in enumerate(CAUSES + FIELDS):
        skews = SKEWS if SWEEP or case in CAUSES else (SKEWS[number % 4],)
        cost = 3 if case in SLOW else 1
        result += [rollback_job("RollbackMismatch", 300 + 4 * number + skew, skew, cost,
                                KUN_CASE=case)
                   for skew in skews]
    result += [rollback_job("RollbackReplay", 400 + skew, skew, 4)
               for skew in (SKEWS if SWEEP else (1, 4))]
    result += [rollback_job("RollbackSeries", 410 + skew, skew, 2)
               for skew in (SKEWS if SWEEP else (2,))]
    return result


JOBS = jobs()


def job_id(job):
    case = job.env.get("KUN_CASE")
    name = f"{job.testcase}-{case}" if case else job.testcase
    return f"{name}-skew{job.env['KUN_SKEW']}-s{job.seed}"


@pytest.mark.parametrize("job", [pytest.param(job, marks=pytest.mark.sim(job), id=job_id(job))
                                 for job in JOBS])
def test_rollback(sim, job):
    sim(job)


FETCH_JOB = rollback_job("FetchBesideData", 420, 3)


@pytest.mark.sim(FETCH_JOB)
def test_fetch_cause_beside_data(sim):
    sim(FETCH_JOB)


# -----------------------------------------------------------------------------
# Recovery time over the session
# -----------------------------------------------------------------------------


def recovery_rows(records):
    """README rows: one per test, then the whole session."""
    tests = {}
    for testcase, record in records:
        if record["latencies"]:
            entry = tests.setdefault(testcase, {"latencies": [], "runs": 0, "skews": set()})
            entry["latencies"] += record["latencies"]
            entry["runs"] += 1
            entry["skews"].add(record["skew"])
    rows = [_row(f"Recovery time, {name}", entry) for name, entry in tests.items()]
    if tests:
        total = {"latencies": [value for entry in tests.values() for value in entry["latencies"]],
                 "runs": sum(entry["runs"] for entry in tests.values()),
                 "skews": set().union(*(entry["skews"] for entry in tests.values()))}
        rows.append(_row("Recovery time, detection to first fetch at the restored PC", total))
        return rows, total["latencies"]
    return rows, []


def _row(label, entry):
    latencies = entry["latencies"]
    skews = sorted(entry["skews"])
    if skews == list(SKEWS):
        skew_text = "skews 1 to 4"
    elif len(skews) > 1:
        skew_text = "skews " + ", ".join(str(skew) for skew in skews[:-1]) + f" and {skews[-1]}"
    else:
        skew_text = f"skew {skews[0]}"
    runs = f"{entry['runs']} run{'s' if entry['runs'] > 1 else ''}"
    target = "`make test-rollback`" if SWEEP else f"`{top_build.TARGET}`, `test_rollback.py`"
    return (f"| {label} | 200 cycles | worst {max(latencies)}, mean "
            f"{sum(latencies) / len(latencies):.1f} cycles over {len(latencies)} rollbacks in "
            f"{runs}, {skew_text}, memory latency 40 | {target} |")


def test_recovery_summary(sim_pool):
    """Collects the recovery times of every rollback run of the session,
    writes the README rows to build/top/recovery.txt and prints them.
    Fails when no rollback was measured or one took over 200 cycles."""
    records = []
    selected = {job.name for job in sim_pool.jobs}
    for job in [job for job in JOBS if job.name in selected]:
        sim_pool.result(job)
        path = top_build.RUN_DIR / job.name / "rollback.json"
        if path.exists():
            records.append((job.testcase, json.loads(path.read_text())))
    rows, everything = recovery_rows(records)
    output = top_build.BUILD_DIR / "recovery.txt"
    output.write_text("\n".join(rows) + "\n")
    print("\n".join(rows))
    assert everything, f"no rollback measured in {len(JOBS)} runs"
    assert max(everything) <= 200, f"recovery took {max(everything)} cycles"
