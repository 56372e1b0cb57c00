# =============================================================================
# test_latency.py
# Port-to-AR latency runs on the top level
# =============================================================================

import pytest

from top_build import Job, program_cost

MODULE = "cocotb_latency"

# ARREADY never stalls, so the shortest count of each normal load and fetch
# kind is the table's. The drain_epochs runs give every drain-point kind
# with the open epoch empty at skews 1 and 4.
JOBS = [
    Job(MODULE, "SplitLatency", seed=300, cost=program_cost("device", "memcpy"),
        env={"KUN_PROG0": "device", "KUN_PROG1": "memcpy", "KUN_STALL": 0}),
    Job(MODULE, "SplitLatency", seed=301, cost=program_cost("atomics", "lock"),
        env={"KUN_PROG0": "atomics", "KUN_PROG1": "lock", "KUN_STALL": 0}),
    Job(MODULE, "LockLatency", seed=302, cost=program_cost("device"),
        env={"KUN_PROG": "device", "KUN_MODE": 1, "KUN_SKEW": 1, "KUN_STALL": 0}),
    Job(MODULE, "LockLatency", seed=303, cost=program_cost("device"),
        env={"KUN_PROG": "device", "KUN_MODE": 2, "KUN_SKEW": 4, "KUN_STALL": 0}),
    Job(MODULE, "LockLatency", seed=304, cost=program_cost("atomics"),
        env={"KUN_PROG": "atomics", "KUN_MODE": 2, "KUN_SKEW": 2, "KUN_STALL": 0}),
    Job(MODULE, "LockLatency", seed=305,
        env={"KUN_PROG": "load_path", "KUN_MODE": 1, "KUN_SKEW": 3, "KUN_STALL": 0}),
    Job(MODULE, "LockLatency", seed=306,
        env={"KUN_PROG": "drain_epochs", "KUN_MODE": 1, "KUN_SKEW": 1, "KUN_STALL": 0}),
    Job(MODULE, "LockLatency", seed=307,
        env={"KUN_PROG": "drain_epochs", "KUN_MODE": 2, "KUN_SKEW": 4, "KUN_STALL": 0}),
]

XFAIL = {}

# Left to make test-top: the lock program in split mode runs about 97,000
# cycles, and its atomics half keeps the mode 2 atomics run of make test
FULL_ONLY = {"split-atomics-lock": "lock program in split mode, about 97,000 cycles"}


def job_id(job):
    env = job.env
    if job.testcase == "SplitLatency":
        return f"split-{env['KUN_PROG0']}-{env['KUN_PROG1']}"
    return f"mode{env['KUN_MODE']}-{env['KUN_PROG']}-skew{env['KUN_SKEW']}"


def params():
    result = []
    for job in JOBS:
        marks = [pytest.mark.sim(job)]
        if job_id(job) in FULL_ONLY:
            marks.append(pytest.mark.full(FULL_ONLY[job_id(job)]))
        reason = XFAIL.get(job_id(job))
        if reason:
            marks.append(pytest.mark.xfail(strict=False, reason=reason))
        result.append(pytest.param(job, marks=marks, id=job_id(job)))
    return result


@pytest.mark.parametrize("job", params())
def test_latency(sim, job):
    sim(job)
