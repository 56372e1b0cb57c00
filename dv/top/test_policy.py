# =============================================================================
# test_policy.py
# Boundary policy in lockstep with rollback
# =============================================================================

from types import SimpleNamespace

import pytest

from dv.tb import kun_types as kt
from dv.tb.policy_ref import (DEVICE, DRAIN, INSTRUCTION, INTERRUPT, POST_ROLLBACK,
                              STORE_THRESHOLD, PolicyModel, PolicyRegs)
from top_build import Job

MODULE = "cocotb_policy"
# test case, seed, settings, expected-failure reason
CASES = [
    ("PolicyDistance",      501, {"KUN_SKEW": 2},                        None),
    ("PolicyUtilization",   511, {"KUN_SKEW": 3, "KUN_UTIL": "raise"},   None),
    ("PolicyUtilization",   512, {"KUN_SKEW": 1, "KUN_UTIL": "control"}, None),
    ("PolicyTriggers",      521, {"KUN_SKEW": 4},                        None),
    ("InterruptBoundaries", 531, {"KUN_SKEW": 3},                        None),
    ("InterruptReplay",     532, {"KUN_SKEW": 2},                        None),
    ("PolicyReplay",        541, {"KUN_SKEW": 2},                        None),
    ("PolicyRetry",         551, {"KUN_SKEW": 1},                        None),
    ("PolicyRetry",         552, {"KUN_SKEW": 4, "KUN_RETRY": "recover"}, None),
    ("ModeChanges",         561, {"KUN_SKEW": 3},                        None),
    ("StoreHold",           571, {"KUN_SKEW": 2},                        None),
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
def test_policy(sim, job):
    sim(job)


# -----------------------------------------------------------------------------
# Reference model against the rules of the specification
# -----------------------------------------------------------------------------


def step(index, op=None, addr=0, trap=None):
    access = None if op is None else SimpleNamespace(
        op=op, addr=addr, is_drain=op in (kt.DOP_AMO, kt.DOP_LR, kt.DOP_SC, kt.DOP_FENCE,
                                          kt.DOP_FENCE_I))
    return SimpleNamespace(index=index, access=access, trap=trap)


def trace(length, special=()):
    kinds = dict(special)
    steps = []
    for index in range(length):
        op, addr, trap = kinds.get(index, (None, 0, None))
        steps.append(step(index, op, addr, trap))
    return SimpleNamespace(steps=steps)


def test_out_of_range_values():
    regs = PolicyRegs(dist_min=0, dist_max=0, mark1=5, mark2=2, store_thresh=0, store_age=0)
    assert (regs.low, regs.high, regs.half) == (1, 1, 1)
    assert regs.second_mark == 5
    assert (regs.threshold, regs.age) == (1, 1)
    regs = PolicyRegs(dist_min=300, dist_max=100)
    assert regs.high == 300 and regs.half == 150


def test_distance_marks():
    regs = PolicyRegs(dist_min=10, dist_max=100, mark1=2, mark2=4)
    model = PolicyModel(trace(600), regs)
    model.finish()
    starts = [epoch.start for epoch in model.epochs]
    assert starts[:7] == [0, 10, 60, 110, 210, 310, 410]
    assert model.boundaries()[0] == (10, (INSTRUCTION,))


def test_rollback_clears_the_count():
    regs = PolicyRegs(dist_min=10, dist_max=100, mark1=2, mark2=4)
    model = PolicyModel(trace(600), regs)
    epoch = model.epoch_of(150)
    assert (epoch.start, epoch.end, epoch.ident) == (110, 210, 3)
    model.rollback(110)
    model.advance(200)
    assert [(epoch.start, epoch.end) for epoch in model.epochs[3:6]] == [
        (110, 111), (111, 121), (121, 171)]
    assert model.epochs[3].triggers == (POST_ROLLBACK,)
    assert [epoch.ident for epoch in model.epochs[3:6]] == [3, 4, 5]


def test_raised_distance():
    regs = PolicyRegs(dist_min=10, dist_max=100, mark1=1000, mark2=1000)
    model = PolicyModel(trace(300), regs, raised=lambda count: 20 <= count < 30)
    model.finish()
    assert [epoch.start for epoch in model.epochs[:5]] == [0, 10, 20, 70, 80]
    assert regs.raised(7, 49) and not regs.raised(6, 64) and not regs.raised(8, 48)


def test_bracketing_and_threshold():
    ranges = [(0x1000, 0x1FFF)]
    special = {5: (kt.DOP_STORE, 0x1000, None), 12: (kt.DOP_FENCE, 0, None),
               20: (kt.DOP_LOAD, 0x1008, None), 30: (kt.DOP_STORE, 0x8000, None),
               31: (kt.DOP_STORE, 0x8008, None), 40: (None, 0, SimpleNamespace(intr=1))}
    regs = PolicyRegs(dist_min=1000, dist_max=1000, store_thresh=2)
    model = PolicyModel(trace(50, special), regs, ranges)
    model.finish()
    assert model.boundaries()[:-1] == [
        (5, (DEVICE,)), (6, (DEVICE,)), (12, (DRAIN,)), (13, (DRAIN,)), (20, (DRAIN,)),
        (21, (DRAIN,)), (32, (STORE_THRESHOLD,)), (40, (INTERRUPT,))]
