# =============================================================================
# test_rollback_gaps.py
# Mode switch, atomics and counter writes around rollbacks
# =============================================================================

import pytest

from top_build import Job

MODULE = "cocotb_rollback_gaps"

# Memory latency of the runs whose stimulus does not rest on it
FAST = 10

# name, test case, seed, cost, settings, reason when known to fail
CASES = [
    ("switch-early",  "SwitchThenFault",  61, 2, {"KUN_SKEW": 3, "KUN_PART": "early"},       None),
    ("switch-late",   "SwitchThenFault",  62, 2, {"KUN_SKEW": 2, "KUN_PART": "late"},        None),
    ("atomic-epochs", "AtomicEpochs",     63, 1, {"KUN_SKEW": 4, "KUN_LATENCY": FAST},       None),
    ("trap-counters", "TrapCounterEpoch", 64, 1, {"KUN_SKEW": 1, "KUN_LATENCY": FAST},       None),
]


def params():
    result = []
    for name, testcase, seed, cost, env, reason in CASES:
        job = Job(MODULE, testcase, seed=seed, cost=cost, env=dict(env))
        marks = [pytest.mark.sim(job)]
        if reason:
            marks.append(pytest.mark.xfail(strict=False, reason=reason))
        result.append(pytest.param(job, marks=marks, id=name))
    return result


@pytest.mark.parametrize("job", params())
def test_rollback_gap(sim, job):
    sim(job)
