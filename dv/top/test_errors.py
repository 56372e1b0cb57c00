# =============================================================================
# test_errors.py
# Bus error and corner-case tests on the top level
# =============================================================================

import pytest

from top_build import Job

MODULE = "cocotb_errors"
SLVERR = 2
DECERR = 3

# test case, seed, cost, settings. A cost unit is about 8 s of CPU (the
# program costs of top_build), and the store_loop and memcpy runs with slow
# memory take 160 to 230 s.
CASES = [
    ("WriteErrorFence",        70,  1, {"KUN_SKEW": 1, "KUN_RESP": SLVERR}),
    ("WriteErrorFence",        71,  1, {"KUN_SKEW": 4, "KUN_RESP": DECERR, "KUN_FENCE": 6}),
    ("WriteErrorStream",       72,  2, {"KUN_SKEW": 3, "KUN_RESP": SLVERR}),
    ("WriteErrorStream",       73,  2, {"KUN_SKEW": 2, "KUN_RESP": DECERR}),
    ("MismatchThenWriteError", 74,  3, {"KUN_SKEW": 2}),
    ("MismatchThenWriteError", 75,  3, {"KUN_SKEW": 4, "KUN_RESP": DECERR}),
    ("InterruptAtBoundary",    76,  4, {"KUN_SKEW": 1}),
    ("InterruptAtBoundary",    77,  3, {"KUN_SKEW": 3, "KUN_PROG": "fp"}),
    ("ResetInLockstep",        78,  2, {"KUN_SKEW": 2}),
    ("StallCauses",            79,  2, {"KUN_SKEW": 3, "KUN_B_LATENCY": 150}),
    ("StallCauses",            80, 20, {"KUN_SKEW": 1, "KUN_B_LATENCY": 40,
                                        "KUN_PROG": "store_loop", "KUN_STALL": 0.8}),
    ("SlowWriteResponses",     79,  2, {"KUN_SKEW": 3, "KUN_B_LATENCY": 200}),
    ("SlowWriteResponses",     79, 27, {"KUN_SKEW": 3, "KUN_B_LATENCY": 200, "KUN_PROG": "memcpy"}),
    ("SlowWriteResponses",     79, 29, {"KUN_SKEW": 3, "KUN_B_LATENCY": 40, "KUN_PROG": "memcpy",
                                        "KUN_STALL": 0.8}),
    ("DeviceFetch",            81,  1, {"KUN_SKEW": 3}),
    ("AckTimeout",             82,  1, {"KUN_SKEW": 2, "KUN_MODE": 0}),
    ("AckTimeout",             83,  1, {"KUN_SKEW": 3, "KUN_MODE": 1}),
    ("LockNoMonitor",          84,  2, {"KUN_SKEW": 2}),
]

XFAIL = {}

# Left to make test-top: memcpy with every B response 200 cycles late, beside
# the same program at 40 cycles with stalled readies and the short program at
# 200 cycles in make test
FULL_ONLY = {"SlowWriteResponses-b_latency200-progmemcpy-skew3-s79":
             "memcpy with B responses 200 cycles late, about 34,000 cycles"}


def job_id(job):
    extra = "-".join(f"{key[4:].lower()}{value}" for key, value in sorted(job.env.items()))
    return f"{job.testcase}-{extra}-s{job.seed}"


def params():
    result = []
    for testcase, seed, cost, env in CASES:
        job = Job(MODULE, testcase, seed=seed, cost=cost, env=dict(env))
        marks = [pytest.mark.sim(job)]
        if job_id(job) in FULL_ONLY:
            marks.append(pytest.mark.full(FULL_ONLY[job_id(job)]))
        reason = XFAIL.get(job_id(job))
        if reason:
            marks.append(pytest.mark.xfail(strict=False, reason=reason))
        result.append(pytest.param(job, marks=marks, id=job_id(job)))
    return result


@pytest.mark.parametrize("job", params())
def test_errors(sim, job):
    sim(job)
