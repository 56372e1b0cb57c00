# =============================================================================
# test_programs.py
# Split-mode programs, bus errors and reset on the top level
# =============================================================================

import pytest

from top_build import Job, program_cost

# Every program runs in one pair. Seeds are fixed.
PAIRS = [
    ("alu_branch", "fp", 1),
    ("atomics", "memcpy", 2),
    ("csr", "store_loop", 3),
    ("device", "lock", 4),
    ("fences", "muldiv", 5),
    ("stores", "smoke", 6),
    ("traps", "fetch_fault", 7),
]


def program_job(testcase, first, second, seed, **extra):
    env = {"KUN_PROG0": first, "KUN_PROG1": second}
    env.update(extra)
    cost = program_cost(first, second) + (2 if testcase == "ResetMidProgram" else 0)
    return Job("cocotb_programs", testcase, seed=seed, env=env, cost=cost)


JOBS = [program_job("SplitPrograms", first, second, seed) for first, second, seed in PAIRS]
JOBS += [
    program_job("SplitPrograms", "lock", "atomics", 8, KUN_EXCL="0"),
    program_job("SplitPrograms", "device", "memcpy", 9, KUN_STALL="0.7"),
    program_job("SplitPrograms", "lock", "muldiv", 13, KUN_XFAIL="0.25"),
    program_job("WriteErrorLastStore", "stores", "alu_branch", 10),
    program_job("WriteErrorMidProgram", "fp", "memcpy", 11),
    program_job("ResetMidProgram", "memcpy", "lock", 12),
]


# Runs of the lock program, left to make test-top. Each runs 98,000 to
# 117,000 cycles, which is over half of the per-landing test stage.
LONG = "lock program in split mode, about 100,000 cycles a run"
FULL_ONLY = {job.name: LONG for job in JOBS
             if "lock" in (job.env["KUN_PROG0"], job.env["KUN_PROG1"])}


def job_id(job):
    env = job.env
    extra = "".join(f"-{key[4:].lower()}{value}" for key, value in sorted(env.items())
                    if key not in ("KUN_PROG0", "KUN_PROG1"))
    return f"{job.testcase}-{env['KUN_PROG0']}-{env['KUN_PROG1']}{extra}-s{job.seed}"


def marks_of(job):
    """The sim marker, and the full marker of a run left to make test-top."""
    marks = [pytest.mark.sim(job)]
    if job.name in FULL_ONLY:
        marks.append(pytest.mark.full(FULL_ONLY[job.name]))
    return marks


@pytest.mark.parametrize("job", [pytest.param(job, marks=marks_of(job), id=job_id(job))
                                 for job in JOBS])
def test_programs(sim, job):
    sim(job)
