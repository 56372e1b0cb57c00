# =============================================================================
# test_counterexamples.py
# Directed top-level tests from the model counterexamples
# =============================================================================

import pytest

from top_build import Job

MODULE = "cocotb_counterexamples"
ROLLBACK = "mode 2 escalates on a mismatch, the rollback sequence is not built"
IO_ASSERT = ("a mismatch while a device load or AMO waits for its response fails the io "
             "assertion access_only_when_busy, in mode 1 too, and mode 2 has no rollback")
THRESHOLD = ("in mode 2 a boundary follows another only after about ten cycles, and the core "
             "model retires stores without waiting to present them, so epochs hold more than "
             "STORE_THRESH stores (CNT_EPOCHS 42 for 80 stores at threshold 1); the mismatch "
             "part passes")
SLVERR = ("in mode 2 epochs hold 3 to 5 stores at threshold 3 for the same reason, so the 32 "
          "stores written, all of verified epochs, are more than three per verified epoch")

# trace: test case, seed, cost, extra settings per run, reason when known to fail
CASES = [
    ("RB-1", "FrozenTarget",          11, 2, [{}],                                       ROLLBACK),
    ("RB-2", "LoadAfterAck",          12, 2, [{}],                                       ROLLBACK),
    ("RB-3", "ReplayBeforeInterrupt", 13, 2, [{}],                                       ROLLBACK),
    ("RB-4", "QuiesceOnAccess",       14, 2, [{"KUN_PART": "device"}, {"KUN_PART": "amo"}], IO_ASSERT),
    ("RB-5", "DrainDeviceLoad",       15, 2, [{}],                                       None),
    ("RB-6", "DrainCancel",           16, 2, [{}],                                       ROLLBACK),
    ("RB-7", "BroadcastFirst",        17, 2, [{}],                                       ROLLBACK),
    ("RB-8", "ModeAfterReplay",       18, 2, [{}],                                       ROLLBACK),
    ("RB-9", "SquashFirst",           19, 2, [{}],                                       ROLLBACK),
    ("SG-1", "KillInflight",          21, 2, [{}],                                       ROLLBACK),
    ("SG-2", "VerifiedBit",           22, 2, [{}],                                       ROLLBACK),
    ("SG-3", "StoreThreshold",        23, 2, [{}],                                       None),
    ("SG-4", "ThresholdStall",        24, 2, [{"KUN_PART": "slot"}, {"KUN_PART": "mismatch"}], THRESHOLD),
    ("SG-5", "SquashWait",            25, 1, [{}],                                       SLVERR),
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
