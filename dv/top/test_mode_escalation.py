# =============================================================================
# test_mode_escalation.py
# Escalations that end a mode change on the top level
# =============================================================================

import pytest

from top_build import Job

MODULE = "cocotb_mode_escalation"

# test case, seed, cost, settings. KUN_CORE is the core that withholds its
# acknowledge, leading and trailing in turn.
CASES = [
    ("ChangeEscalation", 160, 1, {"KUN_CHANGE": "entry_halt",  "KUN_SKEW": 1, "KUN_CORE": 0}),
    ("ChangeEscalation", 161, 1, {"KUN_CHANGE": "entry_halt",  "KUN_SKEW": 4, "KUN_CORE": 1}),
    ("ChangeEscalation", 162, 1, {"KUN_CHANGE": "entry_inv",   "KUN_SKEW": 1, "KUN_CORE": 1}),
    ("ChangeEscalation", 163, 1, {"KUN_CHANGE": "entry_inv",   "KUN_SKEW": 4, "KUN_CORE": 0}),
    ("ChangeEscalation", 164, 1, {"KUN_CHANGE": "switch_up",   "KUN_SKEW": 1}),
    ("ChangeEscalation", 165, 1, {"KUN_CHANGE": "switch_up",   "KUN_SKEW": 4}),
    ("ChangeEscalation", 166, 1, {"KUN_CHANGE": "switch_down", "KUN_SKEW": 1, "KUN_CORE": 1}),
    ("ChangeEscalation", 167, 1, {"KUN_CHANGE": "switch_down", "KUN_SKEW": 4, "KUN_CORE": 0}),
    ("ChangeEscalation", 168, 1, {"KUN_CHANGE": "exit",        "KUN_SKEW": 1, "KUN_CORE": 0}),
    ("ChangeEscalation", 169, 1, {"KUN_CHANGE": "exit",        "KUN_SKEW": 4, "KUN_CORE": 1}),
    ("SwitchBoundaryEscalation", 170, 1, {"KUN_SKEW": 1}),
    ("SwitchBoundaryEscalation", 171, 1, {"KUN_SKEW": 4}),
]

# Cases that fail on a design failure, with the reason (Known Issues, section 2)
XFAIL = {}


def job_id(job):
    extra = "-".join(f"{key[4:].lower()}{value}" for key, value in sorted(job.env.items()))
    return f"{job.testcase}-{extra}-s{job.seed}"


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
def test_mode_escalation(sim, job):
    sim(job)
