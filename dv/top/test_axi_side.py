# =============================================================================
# test_axi_side.py
# AXI error, reorder and replay cases on the top level
# =============================================================================

import pytest

from top_build import Job

MODULE = "cocotb_axi_side"
SLVERR = 2
DECERR = 3

# name, test case, seed, cost (about 8 s of CPU a unit), settings
CASES = [
    ("amo-werr-split0-slverr", "AtomicErrorSplit",  90, 3,
     {"KUN_PROG0": "atomics", "KUN_PROG1": "smoke", "KUN_CORE": 0, "KUN_RESP": SLVERR}),
    ("amo-werr-split1-decerr", "AtomicErrorSplit",  91, 3,
     {"KUN_PROG0": "smoke", "KUN_PROG1": "atomics", "KUN_CORE": 1, "KUN_RESP": DECERR}),
    ("amo-werr-mode1-slverr",  "AtomicErrorLock",   92, 4,
     {"KUN_MODE": 1, "KUN_SKEW": 2, "KUN_RESP": SLVERR}),
    ("amo-werr-mode2-decerr",  "AtomicErrorLock",   93, 4,
     {"KUN_MODE": 2, "KUN_SKEW": 3, "KUN_RESP": DECERR}),
    ("amo-rerr-split0-decerr", "AtomicErrorSplit",  99, 3,
     {"KUN_PROG0": "atomics", "KUN_PROG1": "smoke", "KUN_CORE": 0, "KUN_RESP": DECERR,
      "KUN_PART": "read"}),
    ("amo-rerr-mode1-slverr",  "AtomicErrorLock",  100, 4,
     {"KUN_MODE": 1, "KUN_SKEW": 4, "KUN_RESP": SLVERR, "KUN_PART": "read"}),
    ("decerr-split",           "DecodeErrorSplit",      101, 2,
     {"KUN_PROG0": "traps", "KUN_PROG1": "fetch_fault"}),
    ("decerr-mode1-traps",     "DecodeErrorLock",       102, 3,
     {"KUN_MODE": 1, "KUN_SKEW": 3, "KUN_PROG": "traps"}),
    ("decerr-mode2-fetch",     "DecodeErrorLock",       103, 1,
     {"KUN_MODE": 2, "KUN_SKEW": 2, "KUN_PROG": "fetch_fault"}),
    ("reorder-split",          "ReorderedResponsesSplit", 94, 4,
     {"KUN_PROG0": "atomics", "KUN_PROG1": "atomics"}),
    ("reorder-mode1",          "ReorderedResponsesLock", 95, 3,
     {"KUN_MODE": 1, "KUN_SKEW": 1}),
    ("reorder-mode2",          "ReorderedResponsesLock", 96, 3,
     {"KUN_MODE": 2, "KUN_SKEW": 4}),
    ("shape-mode1-device",     "WriteShapeLock",        104, 5,
     {"KUN_MODE": 1, "KUN_SKEW": 2, "KUN_PROG": "device"}),
    ("shape-mode1-stores",     "WriteShapeLock",        105, 2,
     {"KUN_MODE": 1, "KUN_SKEW": 1, "KUN_PROG": "stores"}),
    ("device-rerr-replay",     "DeviceReadErrorReplay",  97, 3,
     {"KUN_SKEW": 2, "KUN_RESP": SLVERR, "KUN_LATENCY": 10}),
    ("device-rerr-replay-dec", "DeviceReadErrorReplay",  98, 3,
     {"KUN_SKEW": 4, "KUN_RESP": DECERR, "KUN_LATENCY": 10}),
]

# Cases that fail on a design failure, with the reason (Known Issues, section 2)
XFAIL = {}


def params():
    result = []
    for name, testcase, seed, cost, env in CASES:
        job = Job(MODULE, testcase, seed=seed, cost=cost, env=dict(env))
        marks = [pytest.mark.sim(job)]
        reason = XFAIL.get(name)
        if reason:
            marks.append(pytest.mark.xfail(strict=False, reason=reason))
        result.append(pytest.param(job, marks=marks, id=name))
    return result


@pytest.mark.parametrize("job", params())
def test_axi_side(sim, job):
    sim(job)
