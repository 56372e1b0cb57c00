# =============================================================================
# test_random.py
# Random memory-ordering programs on the top level
# =============================================================================

import os

import pytest

from top_build import Job

MODULE = "cocotb_random"
COST = 3

# Split mode: one program seed per core
SPLIT = [(1, 2), (3, 4), (5, 6), (7, 8), (9, 10)]

# Mode 1: program seed, skew and extra settings. The short-run seeds keep
# store runs to 50 stores, so that most of them get past the store-buffer
# issue below and check the rest of the program.
LOCK = [(21, 1, {}), (22, 2, {}), (23, 3, {}), (24, 4, {}), (25, 1, {}), (26, 2, {}),
        (27, 3, {}), (28, 4, {}), (29, 1, {}), (2, 1, {"KUN_GROUPS": 0})]
LOCK += [(seed, skew, {"KUN_RUN_LIMIT": 50}) for seed, skew in ((31, 1), (32, 2), (33, 3), (34, 4))]

# KUN_RANDOM_SEEDS=n adds n lockstep seeds from KUN_RANDOM_BASE (1000 by
# default) on, the skew cycling through 1 to 4, and n split pairs from twice
# that base on.
SWEEP = int(os.environ.get("KUN_RANDOM_SEEDS", 0))
BASE = int(os.environ.get("KUN_RANDOM_BASE", 1000))
SPLIT += [(2 * (BASE + number), 2 * (BASE + number) + 1) for number in range(SWEEP)]
LOCK += [(BASE + number, 1 + number % 4, {}) for number in range(SWEEP)]

# Runs that fail on an open RTL issue (Known Issues, section 2)
STORE_RUN = ("a run of single-beat stores fills the store buffer and the store-buffer "
             "assertion verified_run_from_head fails")
STUCK_STORE = ("after a run that fills the store buffer its last store is never written and the "
               "AMO behind it hangs")
KNOWN = {}

# The per-landing set runs the first two split pairs, seeds 21 to 24 (one
# per skew), the seed cut to its first store run and one short-run seed.
# The other fixed seeds and the added ones run in make test-random and
# make test-top.
LANDING = {"split-1-2", "split-3-4", "lock-21-skew1", "lock-22-skew2", "lock-23-skew3",
           "lock-24-skew4", "lock-2-skew1-groups0", "lock-31-skew1-run_limit50"}
SWEEP_REASON = "random seed sweep"


def split_job(first, second):
    return Job(MODULE, "RandomSplit", seed=first, cost=COST,
               env={"KUN_RAND0": first, "KUN_RAND1": second})


def lock_job(seed, skew, **extra):
    env = {"KUN_RAND": seed, "KUN_SKEW": skew}
    env.update(extra)
    return Job(MODULE, "RandomLock", seed=seed, cost=COST, env=env)


JOBS = [split_job(first, second) for first, second in SPLIT]
JOBS += [lock_job(seed, skew, **extra) for seed, skew, extra in LOCK]


def job_id(job):
    env = job.env
    if job.testcase == "RandomSplit":
        return f"split-{env['KUN_RAND0']}-{env['KUN_RAND1']}"
    extra = "".join(f"-{key[4:].lower()}{value}" for key, value in sorted(env.items())
                    if key not in ("KUN_RAND", "KUN_SKEW"))
    return f"lock-{env['KUN_RAND']}-skew{env['KUN_SKEW']}{extra}"


def params():
    result = []
    for job in JOBS:
        marks = [pytest.mark.sim(job)]
        if job_id(job) in KNOWN:
            marks.append(pytest.mark.xfail(strict=False, reason=KNOWN[job_id(job)]))
        if job_id(job) not in LANDING:
            marks.append(pytest.mark.full(SWEEP_REASON))
        result.append(pytest.param(job, marks=marks, id=job_id(job)))
    return result


@pytest.mark.parametrize("job", params())
def test_random(sim, job):
    sim(job)
