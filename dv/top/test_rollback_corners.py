# =============================================================================
# test_rollback_corners.py
# Rollback corner cases, retries and resets in mode 2
# =============================================================================

import os

import pytest

from top_build import Job

MODULE = "cocotb_rollback_corners"

# Memory latency of the runs whose stimulus does not rest on it, to keep the
# per-landing time down. The sweep runs keep the default of 40.
FAST = 10

# name, test case, seed, cost, settings, reason when known to fail
CASES = [
    ("drain-slverr",        "MismatchDrainWriteError",   41, 2, {"KUN_SKEW": 2},                                      None),
    ("device-replay",       "DeviceReadReplay",          42, 2, {"KUN_SKEW": 3, "KUN_LATENCY": FAST},                 None),
    ("undo-ecc-single",     "UndoEcc",                   43, 2, {"KUN_SKEW": 1, "KUN_PART": "single"},                None),
    ("undo-ecc-double",     "UndoEcc",                   44, 1, {"KUN_SKEW": 4, "KUN_PART": "double"},                None),
    ("irq-boundary",        "InterruptBoundaryRollback", 45, 4, {"KUN_SKEW": 2, "KUN_LATENCY": FAST},                 None),
    ("split-to-rollback",   "SplitToRollback",           46, 2, {"KUN_SKEW": 4, "KUN_LATENCY": FAST},                 None),
    ("banks-waking",        "BanksWaking",               47, 2, {"KUN_SKEW": 3},                                      None),
    ("retry-limit-2",       "RetryLimit",                48, 1, {"KUN_SKEW": 2, "KUN_RETRY": 2, "KUN_LATENCY": FAST}, None),
    ("retry-limit-1",       "RetryLimit",                49, 1, {"KUN_SKEW": 4, "KUN_RETRY": 1, "KUN_LATENCY": FAST}, None),
    ("transients-recover",  "TransientsRecover",         50, 2, {"KUN_SKEW": 1, "KUN_LATENCY": FAST},                 None),
    ("second-in-restore",   "SecondFault",               51, 2, {"KUN_SKEW": 3, "KUN_PART": "restore"},               None),
    ("second-after-resume", "SecondFault",               52, 2, {"KUN_SKEW": 2, "KUN_PART": "resume"},                None),
    ("reset-halt",          "ResetInRollback",           53, 1, {"KUN_STEP": "halt"},                                 None),
    ("reset-quiesce",       "ResetInRollback",           54, 1, {"KUN_STEP": "quiesce"},                              None),
    ("reset-restore",       "ResetInRollback",           55, 1, {"KUN_STEP": "restore"},                              None),
    ("reset-invalidate",    "ResetInRollback",           56, 1, {"KUN_STEP": "invalidate"},                           None),
    ("reset-resume",        "ResetInRollback",           57, 1, {"KUN_STEP": "resume"},                               None),
]

# KUN_CORNER_SWEEP=n repeats every case on n more seeds, the skew cycling
# through 1 to 4
SWEEP = int(os.environ.get("KUN_CORNER_SWEEP", "0"))
SWEEP_BASE = 4000


def params():
    result = []
    for name, testcase, seed, cost, env, reason in CASES:
        runs = [(name, seed, dict(env))]
        for number in range(SWEEP):
            settings = {key: value for key, value in env.items() if key != "KUN_LATENCY"}
            settings["KUN_SKEW"] = 1 + number % 4
            runs.append((f"{name}-sweep{number}", SWEEP_BASE + 100 * number + seed, settings))
        for ident, run_seed, settings in runs:
            job = Job(MODULE, testcase, seed=run_seed, cost=cost, env=settings)
            marks = [pytest.mark.sim(job)]
            if reason:
                marks.append(pytest.mark.xfail(strict=False, reason=reason))
            result.append(pytest.param(job, marks=marks, id=ident))
    return result


@pytest.mark.parametrize("job", params())
def test_rollback_corner(sim, job):
    sim(job)
