# =============================================================================
# test_latency.py
# Port-to-AR latency runs on the top level
# =============================================================================

import pytest

from top_build import Job

MODULE = "cocotb_latency"

# ARREADY never stalls, so the shortest count of each kind is the table's
JOBS = [
    Job(MODULE, "SplitLatency", seed=300,
        env={"KUN_PROG0": "device", "KUN_PROG1": "memcpy", "KUN_STALL": 0}),
    Job(MODULE, "SplitLatency", seed=301,
        env={"KUN_PROG0": "atomics", "KUN_PROG1": "lock", "KUN_STALL": 0}),
    Job(MODULE, "LockLatency", seed=302,
        env={"KUN_PROG": "device", "KUN_MODE": 1, "KUN_SKEW": 1, "KUN_STALL": 0}),
    Job(MODULE, "LockLatency", seed=303,
        env={"KUN_PROG": "device", "KUN_MODE": 2, "KUN_SKEW": 4, "KUN_STALL": 0}),
    Job(MODULE, "LockLatency", seed=304, cost=2,
        env={"KUN_PROG": "atomics", "KUN_MODE": 2, "KUN_SKEW": 2, "KUN_STALL": 0}),
]


def job_id(job):
    env = job.env
    if job.testcase == "SplitLatency":
        return f"split-{env['KUN_PROG0']}-{env['KUN_PROG1']}"
    return f"mode{env['KUN_MODE']}-{env['KUN_PROG']}-skew{env['KUN_SKEW']}"


@pytest.mark.parametrize("job", [pytest.param(job, marks=pytest.mark.sim(job), id=job_id(job))
                                 for job in JOBS])
def test_latency(sim, job):
    sim(job)
