# =============================================================================
# test_counterexamples.py
# Directed top-level tests from the model counterexamples
# =============================================================================

import pytest

from top_build import Job

MODULE = "cocotb_counterexamples"

# Memory latency of the runs whose stimulus does not rest on it, to keep the
# per-landing time down
FAST = 10

# trace: test case, seed, cost, extra settings per run, reason when known to fail.
# A trace with parts that fail for different reasons is given one row per part.
CASES = [
    ("RB-1",          "FrozenTarget",          11, 2, [{"KUN_LATENCY": FAST}],                       None),
    ("RB-2",          "LoadAfterAck",          12, 2, [{}],                                          None),
    ("RB-3",          "ReplayBeforeInterrupt", 13, 2, [{"KUN_LATENCY": FAST}],                       None),
    ("RB-4-device",   "QuiesceOnAccess",       14, 2, [{"KUN_PART": "device", "KUN_LATENCY": FAST}], None),
    ("RB-4-amo",      "QuiesceOnAccess",       14, 2, [{"KUN_PART": "amo", "KUN_LATENCY": FAST}],    None),
    ("RB-5",          "DrainDeviceLoad",       15, 2, [{"KUN_LATENCY": FAST}],                       None),
    ("RB-6",          "DrainCancel",           16, 2, [{"KUN_LATENCY": FAST}],                       None),
    ("RB-7",          "BroadcastFirst",        17, 2, [{}],                                          None),
    ("RB-8",          "ModeAfterReplay",       18, 2, [{"KUN_LATENCY": FAST}],                       None),
    ("RB-9",          "SquashFirst",           19, 2, [{}],                                          None),
    ("SG-1",          "KillInflight",          21, 2, [{}],                                          None),
    ("SG-2",          "VerifiedBit",           22, 2, [{}],                                          None),
    ("SG-3",          "StoreThreshold",        23, 2, [{}],                                          None),
    ("SG-4-slot",     "ThresholdStall",        24, 2, [{"KUN_PART": "slot"}],                        None),
    ("SG-4-mismatch", "ThresholdStall",        24, 1, [{"KUN_PART": "mismatch"}],                    None),
    ("SG-5",          "SquashWait",            25, 1, [{}],                                          None),
]


def jobs_of(testcase, seed, cost, settings):
    return [Job(MODULE, testcase, seed=seed, cost=cost, env=dict(extra))
            for extra in settings]


def params():
    result = []
    for trace, testcase, seed, cost, settings, reason in CASES:
        jobs = jobs_of(testcase, seed, cost, settings)
        marks = [pytest.mark.sim(job) for job in jobs]
        if reason:
            marks.append(pytest.mark.xfail(strict=False, reason=reason))
        result.append(pytest.param(jobs, marks=marks, id=trace))
    return result


@pytest.mark.parametrize("jobs", params())
def test_counterexample(sim_pool, sim, jobs):
    for job in jobs:
        sim_pool.submit(job)
    for job in jobs:
        sim(job)
