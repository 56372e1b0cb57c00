# =============================================================================
# test_port_faults.py
# Registered halt acknowledge, RREADY, drain points and SCs at detection
# =============================================================================

import json

import pytest

import top_build
from cocotb_port_faults import RESULT_FILE
from top_build import Job

MODULE = "cocotb_port_faults"

# -----------------------------------------------------------------------------
# Registered halt acknowledge
# -----------------------------------------------------------------------------

# name, test case, seed, settings
ACK_CASES = [
    ("split",         "RegisteredAckSplit", 71, {"KUN_PROG0": "stores", "KUN_PROG1": "stores"}),
    ("mode1-skew1",   "RegisteredAck",      72, {"KUN_MODE": 1, "KUN_SKEW": 1}),
    ("mode1-skew4",   "RegisteredAck",      73, {"KUN_MODE": 1, "KUN_SKEW": 4}),
    ("mode2-skew1",   "RegisteredAck",      74, {"KUN_MODE": 2, "KUN_SKEW": 1}),
    ("mode2-skew4",   "RegisteredAck",      75, {"KUN_MODE": 2, "KUN_SKEW": 4}),
]


def ack_params():
    result = []
    for name, testcase, seed, env in ACK_CASES:
        job = Job(MODULE, testcase, seed=seed, cost=2, env=dict(env))
        result.append(pytest.param(job, marks=[pytest.mark.sim(job)], id=name))
    return result


@pytest.mark.parametrize("job", ack_params())
def test_registered_ack(sim, job):
    sim(job)


# -----------------------------------------------------------------------------
# RREADY at a rollback's detection
# -----------------------------------------------------------------------------

READY_JOBS = [Job(MODULE, "ReadyAtDetection", seed=76 + skew, cost=2, env={"KUN_SKEW": skew})
              for skew in (1, 4)]


@pytest.mark.parametrize("job", [
    pytest.param(job, id=f"skew{job.env['KUN_SKEW']}",
                 marks=[pytest.mark.sim(job)])
    for job in READY_JOBS])
def test_rready_at_detection(sim, job):
    sim(job)


# -----------------------------------------------------------------------------
# Drain points at detection
# -----------------------------------------------------------------------------

# Cycles from detection to the cycle in which the drain point would have
# been issued, each run aimed at one. At 0 its read is on AXI by detection
# and runs to its end.
AIMS = (0, 1, 2, 3)

# part, mode
DRAIN_CASES = [("device", 1), ("amo", 1), ("lr", 1), ("device", 2)]


def drain_jobs(part, mode, skew):
    return [Job(MODULE, "DrainAfterDetection", seed=80 + 10 * mode + skew, cost=1,
                env={"KUN_PART": part, "KUN_MODE": mode, "KUN_SKEW": skew, "KUN_AIM": aim})
            for aim in AIMS]


def drain_params():
    result = []
    for part, mode in DRAIN_CASES:
        for skew in (1, 4):
            jobs = drain_jobs(part, mode, skew)
            marks = [pytest.mark.sim(job) for job in jobs]
            result.append(pytest.param(jobs, marks=marks, id=f"{part}-mode{mode}-skew{skew}"))
    return result


def drain_record(job):
    path = top_build.RUN_DIR / job.name / RESULT_FILE
    return json.loads(path.read_text()) if path.exists() else None


@pytest.mark.parametrize("jobs", drain_params())
def test_drain_at_detection(sim_pool, sim, jobs):
    """Every run passes on its own, and together the runs detect the fault
    0 to 3 cycles before the drain point would have been issued."""
    for job in jobs:
        sim_pool.submit(job)
    failures = []
    for job in jobs:
        try:
            sim(job)
        except BaseException as error:
            failures.append(f"{job.name}: {error}")
    records = [drain_record(job) for job in jobs]
    lines = [f"aim {r['aim']}: detection {r['before']} cycles before the drain point would have "
             f"been issued, ARVALID of ID 1000 at {r['reads']} cycles from detection"
             for r in records if r]
    reached = {r["before"] for r in records if r}
    if not set(AIMS) <= reached:
        failures.append(f"the runs detected the fault {sorted(reached)} cycles before the "
                        f"drain point would have been issued, not each of {list(AIMS)}")
    if failures:
        pytest.fail("\n".join(failures + lines), pytrace=False)
    print("\n".join(lines))


# -----------------------------------------------------------------------------
# SCs at detection
# -----------------------------------------------------------------------------

# Cycles from detection to the cycle in which the SC's AW would have been
# presented, per mode, each run aimed at one. At 0 the AW is presented in
# the detection cycle, and at -1 it was accepted in the cycle before. The
# leading core presents the SC 18 (skew 1) or 20 (skew 4) cycles before
# its AW, so the mode 2 sweep starts just ahead of that handshake.
SC_AIMS = {2: tuple(range(-1, 22)), 1: (0, 1, 2, 3)}


def sc_jobs(mode, skew):
    return [Job(MODULE, "ScAtDetection", seed=110 + 10 * mode + skew, cost=1,
                env={"KUN_MODE": mode, "KUN_SKEW": skew, "KUN_AIM": aim})
            for aim in SC_AIMS[mode]]


def sc_cases():
    return [(mode, skew) for mode in (2, 1) for skew in (1, 4)]


def sc_params():
    result = []
    for mode, skew in sc_cases():
        for job in sc_jobs(mode, skew):
            name = f"mode{mode}-skew{skew}-aim{job.env['KUN_AIM']}"
            result.append(pytest.param(job, marks=[pytest.mark.sim(job)], id=name))
    return result


@pytest.mark.parametrize("job", sc_params())
def test_sc_at_detection(sim, job):
    sim(job)


@pytest.mark.parametrize("mode, skew", [pytest.param(mode, skew, id=f"mode{mode}-skew{skew}")
                                        for mode, skew in sc_cases()])
def test_sc_sweep(sim_pool, mode, skew):
    """Together the runs of a case detect the fault at each cycle of the
    sweep, whether or not each run passes its own checks."""
    jobs = sc_jobs(mode, skew)
    for job in jobs:
        sim_pool.submit(job)
    for job in jobs:
        sim_pool.result(job)
    records = [drain_record(job) for job in jobs]
    lines = [f"aim {r['aim']}: detection {r['before']} cycles before the SC's AW would have "
             f"been presented, AWVALID of ID 1000 at {r['aw']} cycles from detection, "
             f"re-executed SC answered {r['answer']}" for r in records if r]
    reached = {r["before"] for r in records if r}
    if not set(SC_AIMS[mode]) <= reached:
        pytest.fail("\n".join([f"the runs detected the fault {sorted(reached)} cycles before "
                               f"the SC's AW would have been presented, not each of "
                               f"{list(SC_AIMS[mode])}"] + lines), pytrace=False)
    print("\n".join(lines))
