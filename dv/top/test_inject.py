# =============================================================================
# test_inject.py
# Single transient injection campaign in mode 2
# =============================================================================

import json
import os

import pytest

import top_build
from cocotb_inject import INJECT_FILE
from dv.tb.inject import (ESCALATED, MASKED, RECOVERED, SILENT, Injection,
                          summary_line, tally, unclassified_of)
from dv.tb.lockstep import ERR_CRC
from top_build import Job

MODULE = "cocotb_inject"
RECOVERED_LIMIT = 0.99
CAMPAIGN_SIZE = 1000
SUMMARY_FILE = top_build.BUILD_DIR / "inject.txt"
FULL = os.environ.get("KUN_INJECT_FULL") == "1"
TARGET = "make inject" if FULL else top_build.TARGET

# Per-landing subset: short programs, one per skew, 48 injections. Each run
# takes about 75 s of CPU, so it is costed as a long program is.
SUBSET = [("fp", 1, 13), ("stores", 2, 12), ("fences", 3, 11), ("csr", 4, 12)]
SUBSET_COST = 9

# Full campaign: every program at every skew. A fault that escalates starts
# the program again from reset, which can cost the whole program's run, so
# the long programs get fewer faults.
PROGRAMS = {"alu_branch": 3, "atomics": 12, "cover": 16, "csr": 24, "device": 10, "fences": 24,
            "fetch_fault": 24, "fp": 24, "lock": 2, "memcpy": 3, "muldiv": 24,
            "outstanding": 24, "smoke": 24, "store_loop": 10, "stores": 24, "traps": 24}
CAMPAIGN = [(name, skew, count) for name, count in PROGRAMS.items() for skew in (1, 2, 3, 4)]

COST = {"lock": 12, "alu_branch": 6, "memcpy": 6, "store_loop": 5, "device": 4, "atomics": 4,
        "cover": 3, "muldiv": 3, "traps": 3}

# Faults of the campaign run again with KUN_INJECT_STRICT: program, skew,
# seed, injections of the run, fault number, whether the faults before it
# are replayed too, the cause that must detect it with a rollback (none when
# masking is allowed too), and the reason when it fails (Known Issues,
# section 2). A fault alone fires at its share of the program, but not on
# the instruction that it hit in the campaign, whose earlier rollbacks moved
# it. The first case rolls back to the lockstep-entry epoch with the
# program's first stores in the buffer. The second raises a fetch valid on
# core 0 just before detection, whose line must not reach AR after the halt.
# The third clears bit last of the leading core's lane 1 record, so the
# trailing retirement count passes the leading one, which is a signature
# mismatch.
CASES = [("fp", 1, 500, 13, 0, False, None, None),
         ("fences", 3, 502, 11, 7, False, None, None),
         ("atomics", 4, 5007, 12, 5, True, ERR_CRC, None)]

# Runs of the campaigns that fail on a design failure, with the reason
KNOWN = {}


def jobs(runs, base, cost=None):
    return [Job(MODULE, "InjectCampaign", seed=base + number, cost=cost or COST.get(name, 1),
                env={"KUN_PROG": name, "KUN_SKEW": skew, "KUN_INJECTIONS": count})
            for number, (name, skew, count) in enumerate(runs)]


JOBS = jobs(CAMPAIGN, 5000) if FULL else jobs(SUBSET, 500, SUBSET_COST)


def job_id(job):
    env = job.env
    return f"{env['KUN_PROG']}-skew{env['KUN_SKEW']}-n{env['KUN_INJECTIONS']}-s{job.seed}"


def injections_of(job):
    path = top_build.RUN_DIR / job.name / INJECT_FILE
    if not path.exists():
        return None
    result = json.loads(path.read_text())
    names = set(Injection.__dataclass_fields__)
    return [Injection(**{key: value for key, value in entry.items() if key in names})
            for entry in result["injections"]]


def run_params():
    result = []
    for job in JOBS:
        marks = [pytest.mark.sim(job)]
        reason = KNOWN.get((job.env["KUN_PROG"], job.env["KUN_SKEW"], job.seed))
        if reason:
            marks.append(pytest.mark.xfail(strict=False, reason=reason))
        result.append(pytest.param(job, marks=marks, id=job_id(job)))
    return result


@pytest.mark.parametrize("job", run_params())
def test_inject_run(sim, job):
    """The run itself: no testbench failure, no AXI protocol error and no
    mismatch against Spike that no fault can explain."""
    sim(job)


def case_params():
    result = []
    for name, skew, seed, count, number, replay, cause, reason in CASES:
        only = ",".join(str(fault) for fault in range(number + 1)) if replay else number
        env = {"KUN_PROG": name, "KUN_SKEW": skew, "KUN_INJECTIONS": count,
               "KUN_INJECT_ONLY": only, "KUN_INJECT_STRICT": 1}
        if cause is not None:
            env.update(KUN_INJECT_DETECT=number, KUN_INJECT_CAUSE=cause)
        job = Job(MODULE, "InjectCampaign", seed=seed, cost=COST.get(name, 1), env=env)
        marks = [pytest.mark.sim(job)]
        if reason:
            marks.append(pytest.mark.xfail(strict=False, reason=reason))
        result.append(pytest.param(job, marks=marks, id=f"{name}-skew{skew}-s{seed}-fault{number}"))
    return result


@pytest.mark.parametrize("job", case_params())
def test_inject_case(sim, job):
    """One fault of the campaign, alone or after the faults before it, each
    of which must be recovered or masked, and the last, when a cause is
    given, detected with that cause and rolled back."""
    sim(job)


@pytest.mark.merge_last
def test_inject_campaign(sim_pool, capsys):
    """Classifies every injection of the runs above that fired and fails
    below 99% recovered or masked, or on any silent corruption.

    Several faults share one run, and their outcomes stay apart because the
    run arms a fault only after the window of the one before has closed.
    A window closes at an escalation, or at a rollback's resume followed by
    two more verified epochs (so the retry counter has been cleared and
    the program has moved past the restore point), or, with no rollback,
    once CNT_EPOCHS has risen by eight or a drain point presented after the
    fault has been answered, which proves that the epoch open at the fault
    has verified. Evidence against Spike (a core model message, the first
    wrong write on AXI, an extra device read, the final image) is given to
    the latest fault that fired before it. A fault whose rollback left a
    failed SC behind, and every later fault up to the next program start,
    is classified by the ports alone and printed.
    """
    selected = {job.name for job in sim_pool.jobs}
    runs = [job for job in JOBS if job.name in selected]
    injections, missing = [], []
    for job in runs:
        sim_pool.result(job)
        found = injections_of(job)
        if found is None:
            missing.append(job.name)
        else:
            injections += found
    fired, counts, share, _ = tally(injections)
    lines = [f"{item.outcome}{', not checked against Spike' if item.unchecked else ''}: "
             f"{item.where()}, {item.detail}; {'; '.join(item.notes[:3])}"
             for item in injections if item.outcome not in (RECOVERED, MASKED) or item.unchecked]
    lines.append(summary_line(injections, TARGET, len(runs)))
    if missing:
        lines.append(f"runs that left no {INJECT_FILE}, whose faults are not counted: {missing}")
    text = "\n".join(lines)
    top_build.BUILD_DIR.mkdir(parents=True, exist_ok=True)
    SUMMARY_FILE.write_text(text + "\n")
    with capsys.disabled():
        print(f"\n{text}\n")

    problems = []
    if missing:
        problems.append(f"runs left no {INJECT_FILE}: {missing}")
    if not fired:
        problems.append("no injection fired")
    unclassified = unclassified_of(injections)
    if unclassified:
        problems.append(f"{len(unclassified)} injections with no outcome, first "
                        f"{unclassified[0].where()}")
    if counts[SILENT]:
        problems.append(f"{counts[SILENT]} silent corruptions")
    if share < RECOVERED_LIMIT:
        problems.append(f"{100 * share:.1f}% recovered or masked, below "
                        f"{100 * RECOVERED_LIMIT:.0f}% ({counts[ESCALATED]} escalated)")
    if FULL and len(fired) < CAMPAIGN_SIZE:
        problems.append(f"{len(fired)} injections fired, the campaign needs {CAMPAIGN_SIZE}")
    if problems:
        pytest.fail("; ".join(problems), pytrace=False)
