# =============================================================================
# test_review_cases.py
# Directed top-level cases for exit, halt acknowledge and escalation
# =============================================================================

import pytest

from top_build import Job

MODULE = "cocotb_review_cases"

# test case, seed, skew, cost
CASES = [
    ("ExitAtDrainPoint",   31, 2, 2),
    ("SplitAckResponses",  32, 3, 2),
    ("VerifyAtEscalation", 33, 2, 1),
]


def params():
    result = []
    for testcase, seed, skew, cost in CASES:
        job = Job(MODULE, testcase, seed=seed, cost=cost, env={"KUN_SKEW": skew})
        result.append(pytest.param(job, marks=pytest.mark.sim(job), id=testcase))
    return result


@pytest.mark.parametrize("job", params())
def test_review_case(sim, job):
    sim(job)
