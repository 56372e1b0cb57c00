# =============================================================================
# test_ecc.py
# Upsets and escalations in lockstep with rollback
# =============================================================================

import pytest

from top_build import Job

MODULE = "cocotb_ecc"

# test case, seed, settings, expected-failure reason
CASES = [
    ("EccShadowSingle",  601, {"KUN_SKEW": 2},                 None),
    ("EccScrub",         602, {"KUN_SKEW": 3},                 None),
    ("EccBufferSingle",  603, {"KUN_SKEW": 1},                 None),
    ("EccUndoSingle",    604, {"KUN_SKEW": 4},                 None),
    ("EccBufferDouble",  605, {"KUN_SKEW": 2},                 None),
    ("EccShadowDouble",  606, {"KUN_SKEW": 3},                 None),
    ("EccUndoDouble",    607, {"KUN_SKEW": 1},                 None),
    ("EccAddressSingle", 608, {"KUN_SKEW": 2},                 None),
    ("EccAddressDouble", 610, {"KUN_SKEW": 4},                 None),
    ("EccStrobeSingle",  611, {"KUN_SKEW": 1, "KUN_COPY": 0}, None),
    ("EccStrobeSingle",  612, {"KUN_SKEW": 2, "KUN_COPY": 1}, None),
    ("EccStrobeSingle",  613, {"KUN_SKEW": 3, "KUN_COPY": 2}, None),
    ("WriteErrorRollback", 614, {"KUN_SKEW": 3},               None),
    ("AckTimeoutRollback", 615, {"KUN_SKEW": 2},               None),
    ("DeviceStoreAlone",   616, {"KUN_SKEW": 3},               None),
    ("DeviceStoreBehindBurst", 617, {"KUN_SKEW": 4, "KUN_B_LATENCY": 200}, None),
]


def job_id(job):
    extra = "-".join(f"{key[4:].lower()}{value}" for key, value in sorted(job.env.items()))
    return f"{job.testcase}-{extra}-s{job.seed}"


def params():
    result = []
    for testcase, seed, env, reason in CASES:
        job = Job(MODULE, testcase, seed=seed, cost=1, env=dict(env))
        marks = [pytest.mark.sim(job)]
        if reason:
            marks.append(pytest.mark.xfail(strict=False, reason=reason))
        result.append(pytest.param(job, marks=marks, id=job_id(job)))
    return result


@pytest.mark.parametrize("job", params())
def test_ecc(sim, job):
    sim(job)
