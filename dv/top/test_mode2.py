# =============================================================================
# test_mode2.py
# Mode 2 corner cases and scan test mode on the top level
# =============================================================================

import json

import pytest

import top_build
from top_build import Job

MODULE = "cocotb_mode2"
RESULT_FILE = "results.json"

# test case, seed, cost, settings
CASES = [
    ("RollbackEpochs",    120, 1, {"KUN_SKEW": 4, "KUN_DIST": 1}),
    ("RollbackEpochs",    121, 1, {"KUN_SKEW": 4, "KUN_DIST": 5}),
    ("RollbackEpochs",    122, 1, {"KUN_SKEW": 3, "KUN_DIST": 6}),
    ("RollbackEpochs",    123, 1, {"KUN_SKEW": 2, "KUN_DIST": 8}),
    ("RollbackStalls",    124, 2, {"KUN_SKEW": 2, "KUN_CASE": "amo", "KUN_PROG": "drain_behind",
                                   "KUN_PAST_DRAIN": 1}),
    ("RollbackStalls",    126, 1, {"KUN_SKEW": 4, "KUN_CASE": "order_fence",
                                   "KUN_PAST_DRAIN": 1}),
    ("SwitchRollback",    127, 2, {"KUN_SKEW": 1}),
    ("DrainBehindStores", 128, 2, {"KUN_SKEW": 2, "KUN_STALL": 0.8, "KUN_SHARE": 0.7,
                                   "KUN_HOLD_AT_HALT": 1, "KUN_NEED_STALL": "4"}),
    ("AckTimeoutHeld",    129, 2, {"KUN_SKEW": 3}),
    ("HeldThroughHalt",   132, 1, {"KUN_SKEW": 1, "KUN_FETCH_THROUGH_HALT": 1}),
    ("HeldThroughHalt",   133, 1, {"KUN_SKEW": 4, "KUN_FETCH_THROUGH_HALT": 1}),
    ("HeldThroughHalt",   134, 1, {"KUN_SKEW": 2, "KUN_DATA_THROUGH_HALT": 1}),
]

# Runs with test_mode_i low and high that must give the same results
TEST_MODE_CASES = [
    ("SplitTestMode",    130, 1, {"KUN_PROG0": "stores", "KUN_PROG1": "atomics"}),
    ("RollbackTestMode", 131, 1, {"KUN_SKEW": 2, "KUN_CASE": "store_data"}),
]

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


def scan_mode_params():
    result = []
    for testcase, seed, cost, env in TEST_MODE_CASES:
        low = Job(MODULE, testcase, seed=seed, cost=cost, env=dict(env, KUN_TEST_MODE=0))
        high = Job(MODULE, testcase, seed=seed, cost=cost, env=dict(env, KUN_TEST_MODE=1))
        ident = f"{testcase}-s{seed}"
        marks = [pytest.mark.sim(low)]
        reason = XFAIL.get(ident)
        if reason:
            marks.append(pytest.mark.xfail(strict=False, reason=reason))
        result.append(pytest.param((low, high), marks=marks, id=ident))
    return result


@pytest.mark.parametrize("job", params())
def test_mode2(sim, job):
    sim(job)


def read_results(job):
    path = top_build.run_dir(job.config) / job.name / RESULT_FILE
    if not path.exists():
        pytest.fail(f"{job.name} wrote no {RESULT_FILE}", pytrace=False)
    return json.loads(path.read_text())


@pytest.mark.parametrize("pair", scan_mode_params())
def test_scan_mode(sim, pair):
    """test_mode_i holds every clock gate open and changes nothing else, so
    both runs end with the same memory, registers and counters apart from
    CNT_GATED, which counts no gated cycle with the input high."""
    low, high = pair
    sim(low)
    sim(high)
    first, second = read_results(low), read_results(high)
    errors = []
    gated = (first["counters"].pop("CNT_GATED"), second["counters"].pop("CNT_GATED"))
    for key in sorted(set(first) | set(second)):
        if first.get(key) != second.get(key):
            errors.append(f"{key}: {first.get(key)} with test_mode_i low, {second.get(key)} high")
    if gated[1]:
        errors.append(f"CNT_GATED {gated[1]} with test_mode_i high, expected 0")
    if low.testcase == "SplitTestMode" and not gated[0]:
        errors.append("CNT_GATED 0 in split mode with test_mode_i low, so the comparison shows "
                      "nothing")
    if errors:
        pytest.fail("\n".join(errors), pytrace=False)
