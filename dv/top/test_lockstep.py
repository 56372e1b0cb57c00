# =============================================================================
# test_lockstep.py
# Detection-only lockstep tests on the top level
# =============================================================================

import os

import pytest

from top_build import Job, program_cost

# Programs per skew for the default run. KUN_LOCK_ALL=1 runs every program
# at every skew.
PROGRAMS = [
    ("fences", 1, 21),
    ("fp", 1, 22),
    ("atomics", 2, 23),
    ("csr", 2, 24),
    ("device", 3, 25),
    ("traps", 3, 26),
    ("stores", 4, 27),
    ("smoke", 4, 28),
]
ALL_PROGRAMS = ["alu_branch", "atomics", "csr", "device", "fences", "fetch_fault", "fp", "lock",
                "memcpy", "muldiv", "smoke", "store_loop", "stores", "traps"]
if os.environ.get("KUN_LOCK_ALL") == "1":
    PROGRAMS = [(name, skew, 100 + 4 * number + skew)
                for number, name in enumerate(ALL_PROGRAMS) for skew in (1, 2, 3, 4)]

CASES = ["op", "id", "addr", "size", "data", "amo", "order", "pc", "store_data", "data_valid",
         "fetch_id", "fetch_addr", "fetch_valid", "crc", "crc_late", "watchdog", "lead_late"]


def lock_job(testcase, seed, skew, cost=1, **env):
    values = {"KUN_SKEW": skew}
    values.update(env)
    return Job("cocotb_lockstep", testcase, seed=seed, env=values, cost=cost)


JOBS = [lock_job("LockProgram", seed, skew, program_cost(name), KUN_PROG=name)
        for name, skew, seed in PROGRAMS]
JOBS += [lock_job("LockMismatch", 40 + number, 1 + number % 4, KUN_CASE=case)
         for number, case in enumerate(CASES)]
# Relative run times on the scale of the program runs' costs (PROGRAM_COST)
JOBS += [
    lock_job("ModeSwitch", 60, 2, 7, KUN_PROG0="stores", KUN_PROG1="fp", KUN_PROGL="muldiv"),
    lock_job("ModeSwitch", 61, 4, 5, KUN_PROG0="atomics", KUN_PROG1="stores", KUN_PROGL="fp"),
    lock_job("LockstepExit", 66, 1, 8, KUN_PROG0="muldiv", KUN_PROG1="muldiv", KUN_PROGL="muldiv"),
    lock_job("LaneSplitBoundary", 62, 3),
    lock_job("SlowDeviceStores", 63, 2, 3),
    lock_job("StoreBufferRun", 64, 3),
    lock_job("BracketedDeviceStore", 65, 1, 50),
]


# Left to make test-lockstep and make test-top: the longest directed run
FULL_ONLY = {"BracketedDeviceStore": "long directed run, BracketedDeviceStore, 73,000 cycles"}


# Cases that fail on a design failure, with the reason (Known Issues, section 2)
KNOWN = {}


def marks_of(job):
    marks = [pytest.mark.sim(job)]
    if job.testcase in FULL_ONLY:
        marks.append(pytest.mark.full(FULL_ONLY[job.testcase]))
    reason = KNOWN.get(job.env.get("KUN_CASE"))
    if reason:
        marks.append(pytest.mark.xfail(strict=False, reason=reason))
    return marks


def job_id(job):
    extra = "-".join(str(value) for key, value in sorted(job.env.items()) if key != "KUN_SKEW")
    name = f"{job.testcase}-{extra}" if extra else job.testcase
    return f"{name}-skew{job.env['KUN_SKEW']}-s{job.seed}"


@pytest.mark.parametrize("job", [pytest.param(job, marks=marks_of(job), id=job_id(job))
                                 for job in JOBS])
def test_lockstep(sim, job):
    sim(job)
