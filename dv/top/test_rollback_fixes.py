# =============================================================================
# test_rollback_fixes.py
# Reservation, retry count and distance count across rollbacks
# =============================================================================

import pytest

from top_build import Job

MODULE = "cocotb_rollback_fixes"

# test case, seed, skew, cost
CASES = [
    ("ReservationAfterRollback", 601, 3, 1),
    ("RetryClearAtDetection",    602, 2, 2),
    ("DistanceFromEntry",        603, 1, 1),
]


def params():
    result = []
    for testcase, seed, skew, cost in CASES:
        job = Job(MODULE, testcase, seed=seed, cost=cost, env={"KUN_SKEW": skew})
        result.append(pytest.param(job, marks=pytest.mark.sim(job), id=f"{testcase}-skew{skew}"))
    return result


@pytest.mark.parametrize("job", params())
def test_rollback_fix(sim, job):
    sim(job)
