# =============================================================================
# test_error_log.py
# Error log, self-test and escalation register tests
# =============================================================================

import pytest

from top_build import Job

MODULE = "cocotb_error_log"

# test case, seed, cost, settings
CASES = [
    ("ErrorLogClears", 90, 1, {}),
    ("SelfTestSplit",  91, 1, {}),
    ("SelfTestLive",   92, 1, {"KUN_SKEW": 3, "KUN_MODE": 1}),
    ("SelfTestLive",   93, 1, {"KUN_SKEW": 1, "KUN_MODE": 2}),
    ("EscalationHold", 94, 1, {"KUN_SKEW": 2, "KUN_PHASE": "start"}),
    ("EscalationHold", 95, 1, {"KUN_SKEW": 2, "KUN_PHASE": "change"}),
    ("EscalationHold", 95, 1, {"KUN_SKEW": 4, "KUN_PHASE": "change"}),
]

# Cases that fail on a design failure, with the reason (Known Issues, section 2)
XFAIL = {}


def job_id(job):
    extra = "-".join(f"{key[4:].lower()}{value}" for key, value in sorted(job.env.items()))
    return f"{job.testcase}-{extra}-s{job.seed}" if extra else f"{job.testcase}-s{job.seed}"


def params():
    result = []
    for testcase, seed, cost, env in CASES:
        job = Job(MODULE, testcase, seed=seed, cost=cost, env=dict(env))
        marks = [pytest.mark.sim(job)]
        reason = XFAIL.get(job_id(job))
        if reason:
            marks.append(pytest.mark.xfail(strict=False, reason=reason))
        result.append(pytest.param(job, marks=marks, id=job_id(job)))
    return result


@pytest.mark.parametrize("job", params())
def test_error_log(sim, job):
    sim(job)
