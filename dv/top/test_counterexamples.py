# =============================================================================
# test_counterexamples.py
# Directed top-level tests from the model counterexamples
# =============================================================================

import json

import pytest

import top_build
from cocotb_counterexamples import BACKLOG_FILE, RB11_FILE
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
    ("RB-10-skew4",   "TrailLine",             26, 1, [{"KUN_PART": "rollback"}],                    None),
    ("RB-10-skew3",   "TrailLine",             26, 1, [{"KUN_PART": "rollback", "KUN_SKEW": 3}],     None),
    ("RB-10-skew2",   "TrailLine",             26, 1, [{"KUN_PART": "rollback", "KUN_SKEW": 2}],     None),
    ("RB-10-skew1",   "TrailLine",             26, 1, [{"KUN_PART": "rollback", "KUN_SKEW": 1}],     None),
    ("RB-10-load",    "TrailLine",             26, 1, [{"KUN_PART": "load"}],                        None),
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


# RB-11: fetch fault offsets from the cycle in which the leading core
# completes the epoch. The epoch first verified at offset 9 at skew 4, and
# the sweep reaches six cycles either side, so a signature or compare
# pipeline that changes by a few cycles still moves the outcome inside it.
RB11_OFFSETS = range(3, 16)
RB11_JOBS = [Job(MODULE, "VerifyAtDetection", seed=27, cost=1, env={"KUN_OFFSET": offset})
             for offset in RB11_OFFSETS]


def rb11_record(job):
    path = top_build.RUN_DIR / job.name / RB11_FILE
    return json.loads(path.read_text()) if path.exists() else None


@pytest.mark.parametrize("jobs", [pytest.param(RB11_JOBS, id="RB-11",
                                               marks=[pytest.mark.sim(job) for job in RB11_JOBS])])
def test_rb11_sweep(sim_pool, sim, jobs):
    """Every run passes on its own, and across the sweep the epoch E is
    the target for every detection before some cycle and verifies for every
    detection from it on, which the rule allows only at one cycle, so that
    both outcomes show that the cycle of E's last compare was hit."""
    for job in jobs:
        sim_pool.submit(job)
    failures = []
    for job in jobs:
        try:
            sim(job)
        except BaseException as error:
            failures.append(f"{job.name}: {error}")
    records = [rb11_record(job) for job in jobs]
    lines = [f"offset {r['offset']}: detection {r.get('after')} cycles after the leading core "
             f"completed E, restored count {r['restored']} (E [{r['start']}, {r['end']}))"
             for r in records if r]
    missing = [job.name for job, record in zip(jobs, records) if record is None]
    if missing:
        failures.append(f"no result from {missing}")
    known = [r for r in records if r and r.get("after") is not None]
    rolled = [r["after"] for r in known if r["restored"] == r["start"]]
    kept = [r["after"] for r in known if r["restored"] == r["end"]]
    if not rolled or not kept:
        failures.append("the sweep did not reach the cycle of E's last compare: E was "
                        f"{'never' if not kept else 'always'} verified at detection")
    elif max(rolled) >= min(kept):
        failures.append(f"E rolled back for detections up to {max(rolled)} cycles after the "
                        f"leading core completed it, but verified for one at {min(kept)}")
    if failures:
        pytest.fail("\n".join(failures + lines), pytrace=False)


# Stores written after an escalation (interface, section 5.7): fetch fault
# offsets from the release of the held B responses. The epochs from the one
# holding the burst's last stores to the last spaced store were first
# written at offsets 14 to 19, and the sweep reaches four cycles either side.
BACKLOG_OFFSETS = range(10, 24)
BACKLOG_JOBS = [Job(MODULE, "EscalationBacklog", seed=28, cost=1, env={"KUN_OFFSET": offset})
                for offset in BACKLOG_OFFSETS]

# The same in mode 2, offsets of the SLVERR handshake from the release. The
# same epochs were first written at offsets 15 to 20.
BACKLOG_SLVERR = range(11, 25)
BACKLOG_SLVERR_JOBS = [Job(MODULE, "EscalationBacklog", seed=28, cost=1,
                           env={"KUN_PART": "slverr", "KUN_OFFSET": offset})
                       for offset in BACKLOG_SLVERR]


def backlog_record(job):
    path = top_build.RUN_DIR / job.name / BACKLOG_FILE
    return json.loads(path.read_text()) if path.exists() else None


@pytest.mark.parametrize("jobs", [
    pytest.param(BACKLOG_JOBS, id="escalation-backlog-fetch",
                 marks=[pytest.mark.sim(job) for job in BACKLOG_JOBS]),
    pytest.param(BACKLOG_SLVERR_JOBS, id="escalation-backlog-slverr",
                 marks=[pytest.mark.sim(job) for job in BACKLOG_SLVERR_JOBS])])
def test_escalation_backlog(sim_pool, sim, jobs):
    """Every run passes on its own. Across the sweep an epoch's stores,
    once written for some detection cycle, are written for every later
    one. An epoch is written for detection d exactly when it verified by
    d + 1, so each epoch with stores gets bounds on its verify cycle from
    the runs that did and did not write it. Epochs verify in order and at
    most one per cycle, so two epochs k apart in the model's list must be
    able to verify at least k cycles apart within their bounds."""
    for job in jobs:
        sim_pool.submit(job)
    failures = []
    for job in jobs:
        try:
            sim(job)
        except BaseException as error:
            failures.append(f"{job.name}: {error}")
    records = sorted((r for r in (backlog_record(job) for job in jobs) if r),
                     key=lambda r: r["detection"])
    lines = [f"offset {r['offset']}: detection {r['detection'] - r['released']} cycles after the "
             f"release, {r['written']} stores written, youngest written epoch {r['youngest']}"
             for r in records]
    if len(records) != len(jobs):
        failures.append(f"{len(jobs) - len(records)} runs left no result")
    for earlier, later in zip(records, records[1:]):
        if later["written"] < earlier["written"]:
            failures.append(f"{earlier['written']} stores written for detection "
                            f"{earlier['detection']}, {later['written']} for {later['detection']}")

    # Verify cycle bounds of each epoch with stores
    epochs = sorted({epoch for r in records for epoch in r["store_of"] if epoch is not None})
    bounds = {}
    for epoch in epochs:
        written = [r["detection"] for r in records if r["youngest"] is not None
                   and r["youngest"] >= epoch]
        waiting = [r["detection"] for r in records if r["youngest"] is None
                   or r["youngest"] < epoch]
        if written and waiting:
            bounds[epoch] = (max(waiting) + 2, min(written) + 1)
    pairs = sorted(bounds.items())
    for number, (older, (low_older, _)) in enumerate(pairs):
        for younger, (_, high_younger) in pairs[number + 1:]:
            if high_younger - low_older < younger - older:
                failures.append(f"epoch {older} verified no earlier than {low_older}, epoch "
                                f"{younger} no later than {high_younger}, but {younger - older} "
                                f"epochs verify in no fewer cycles")
    if len(bounds) < 2:
        failures.append(f"the sweep bounded the verify cycle of fewer than two epochs with "
                        f"stores: {bounds}")
    released = records[0]["released"] if records else 0
    latest = records[-1]["trail_stores"] if records else {}
    for epoch, (low, high) in sorted(bounds.items()):
        stores = [number for number, owner in enumerate(records[-1]["store_of"])
                  if owner == epoch]
        lines.append(f"epoch {epoch}: verified {low - released} to {high - released} cycles after "
                     f"the release, its last store presented by the trailing core at "
                     f"{latest.get(str(stores[-1])) if stores else None}")
    if failures:
        pytest.fail("\n".join(failures + lines), pytrace=False)
    print("\n".join(lines))
