# =============================================================================
# test_targets.py
# Stall, undo-bank and gating targets on the top level
# =============================================================================

import json
import re

import pytest

import top_build
from cocotb_targets import BANK_OUT_LIMIT, STALL_LIMIT, TARGETS_FILE
from dv.tb.ref_model import STALL_CAUSES
from test_programs import JOBS as PROGRAM_JOBS
from test_programs import marks_of as program_marks
from top_build import Job

MODULE = "cocotb_targets"
GATING_LIMIT = 0.99
SUMMARY_FILE = top_build.BUILD_DIR / "targets.txt"

PROGRAMS = ["alu_branch", "atomics", "cover", "csr", "device", "fences", "fetch_fault", "fp",
            "lock", "memcpy", "muldiv", "outstanding", "smoke", "store_loop", "stores", "traps"]
SKEWS = (1, 4)

# Relative run times, so that the longest runs start first
COST = {"lock": 8, "store_loop": 8, "memcpy": 8, "alu_branch": 4, "atomics": 2, "device": 2,
        "cover": 2, "muldiv": 2, "traps": 2}

# Runs that miss a target, with the reason (Known Issues, section 2)
SB_FULL = ("causes 0 to 5 reach 7.34% of CNT_CYCLES at skew 1 and 8.32% at skew 4, above the "
           "3% target, which store_loop cannot meet: each store is one W beat, the testbench "
           "memory takes a beat in 70% of cycles, and a full-buffer cycle in which the SoC "
           "takes a beat is cause 0, which leaves about 6.7% (Known Issues, section 2)")
KNOWN = {("store_loop", 1): SB_FULL, ("store_loop", 4): SB_FULL}

# The three longest programs, 34,000 to 93,000 cycles a run, are left to
# make test-targets and make test-top. The per-landing set keeps the other
# 13 at both skews, store_loop among them, so it still measures each target.
LONG = {"alu_branch", "lock", "memcpy"}
FULL_ONLY = "target sweep: alu_branch, lock and memcpy, 34,000 to 93,000 cycles a run"

JOBS = [Job(MODULE, "RollbackTargets", seed=200 + 2 * number + (skew == SKEWS[1]),
            cost=COST.get(name, 1), env={"KUN_PROG": name, "KUN_SKEW": skew})
        for number, name in enumerate(PROGRAMS) for skew in SKEWS]

# Each mode 2 run again on core 0 alone in split mode, with its seed, so the
# memory model answers as in the mode 2 run. The per-landing set keeps
# store_loop, the program nearest the stall limit.
SPLIT_JOBS = {(job.env["KUN_PROG"], job.env["KUN_SKEW"]):
              Job(MODULE, "SplitTargets", seed=job.seed, cost=COST.get(job.env["KUN_PROG"], 1),
                  env={"KUN_PROG": job.env["KUN_PROG"]})
              for job in JOBS}
SPLIT_LANDING = {"store_loop"}
SPLIT_FULL_ONLY = "split-mode cross-check sweep, every program but store_loop"

# The cross-check lists a mode 2 run more than this much longer than its
# split-mode run
SLOWDOWN_LIMIT = 1.03

# Pairs above that limit, with the reason (Known Issues, section 2)
LOAD_PATH = "lockstep load and fetch paths longer than split mode's (Interface, Request Latency)"
DRAIN_WAIT = ("drain points wait for older epochs and the trailing copy, and device and "
              "atomic accesses take the longer lockstep path (Interface, Drain Points)")
SLOWER = {
    ("alu_branch", 1): LOAD_PATH,
    ("alu_branch", 4): LOAD_PATH,
    ("memcpy", 1): LOAD_PATH,
    ("memcpy", 4): LOAD_PATH,
    ("outstanding", 1): LOAD_PATH,
    ("outstanding", 4): LOAD_PATH,
    ("atomics", 4): DRAIN_WAIT,
    ("cover", 1): DRAIN_WAIT,
    ("cover", 4): DRAIN_WAIT,
    ("device", 1): DRAIN_WAIT,
    ("device", 4): DRAIN_WAIT,
    ("fences", 1): DRAIN_WAIT,
    ("fences", 4): DRAIN_WAIT,
}

# The split-mode gating figure is the one SplitPrograms measures, so its
# runs are shared with test_programs.py rather than run again.
GATING_JOBS = [job for job in PROGRAM_JOBS if job.testcase == "SplitPrograms"]
GATING_LINE = re.compile(r"GATING split mode: (\d+) of (\d+) cycles gated")


def job_id(job):
    if job.testcase == "SplitTargets":
        pair = next(key for key, split in SPLIT_JOBS.items() if split.seed == job.seed)
        return f"split-{pair[0]}-skew{pair[1]}"
    if job.testcase == "SplitPrograms":
        env = job.env
        extra = "".join(f"-{key[4:].lower()}{value}" for key, value in sorted(env.items())
                        if key not in ("KUN_PROG0", "KUN_PROG1"))
        return f"gating-{env['KUN_PROG0']}-{env['KUN_PROG1']}{extra}"
    return f"{job.env['KUN_PROG']}-skew{job.env['KUN_SKEW']}"


def figures_of(job):
    path = top_build.RUN_DIR / job.name / TARGETS_FILE
    return json.loads(path.read_text()) if path.exists() else None


def gating_of(job):
    """Gated and total cycles from the run's log, or None."""
    try:
        text = (top_build.RUN_DIR / job.name / "sim.log").read_text(errors="replace")
    except OSError:
        return None
    found = GATING_LINE.findall(text)
    return tuple(int(value) for value in found[-1]) if found else None


def params():
    result = []
    for job in JOBS:
        marks = [pytest.mark.sim(job)]
        reason = KNOWN.get((job.env["KUN_PROG"], job.env["KUN_SKEW"]))
        if reason:
            marks.append(pytest.mark.xfail(strict=False, reason=reason))
        if job.env["KUN_PROG"] in LONG:
            marks.append(pytest.mark.full(FULL_ONLY))
        result.append(pytest.param(job, marks=marks, id=job_id(job)))
    return result


@pytest.mark.parametrize("job", params())
def test_rollback_targets(sim, job):
    sim(job)


def split_params():
    result = []
    for (name, _), job in SPLIT_JOBS.items():
        marks = [pytest.mark.sim(job)]
        if name not in SPLIT_LANDING:
            marks.append(pytest.mark.full(SPLIT_FULL_ONLY))
        result.append(pytest.param(job, marks=marks, id=job_id(job)))
    return result


@pytest.mark.parametrize("job", split_params())
def test_split_targets(sim, job):
    sim(job)


@pytest.mark.parametrize("job", [pytest.param(job, marks=program_marks(job), id=job_id(job))
                                 for job in GATING_JOBS])
def test_split_gating(sim_pool, job):
    """Only the gating figure is judged here. The rest of the run is
    judged by test_programs.py."""
    result = sim_pool.result(job)
    gating = gating_of(job)
    if gating is None:
        pytest.fail(f"{job.name} printed no gating figure: {result.message}\nlog {result.log}",
                    pytrace=False)
    gated, cycles = gating
    if gated < GATING_LIMIT * cycles:
        pytest.fail(f"{job.name}: checking clock gated {gated} of {cycles} cycles, below "
                    f"{100 * GATING_LIMIT:.0f}%", pytrace=False)


@pytest.mark.merge_last
def test_target_summary(sim_pool, capsys):
    """One line per figure, over every run of this file, for the README."""
    selected = {job.name for job in sim_pool.jobs}
    missing, stall, banks, gating, pairs = [], [], [], [], []
    for job in [job for job in JOBS if job.name in selected]:
        sim_pool.result(job)
        figures = figures_of(job)
        if figures is None or figures.get("stall_share") is None:
            missing.append(job.name)
            continue
        label = job_id(job)
        stall.append((figures["stall_share"], label, figures))
        banks.append((figures["bank_out_share"], label))
        key = (job.env["KUN_PROG"], job.env["KUN_SKEW"])
        split = SPLIT_JOBS[key]
        if split.name in selected:
            sim_pool.result(split)
            split_figures = figures_of(split)
            if split_figures is None or not split_figures.get("cycles"):
                missing.append(split.name)
                continue
            pairs.append((key, figures["cycles"], split_figures["cycles"]))
    for job in [job for job in GATING_JOBS if job.name in selected]:
        sim_pool.result(job)
        found = gating_of(job)
        if found is None or not found[1]:
            missing.append(job.name)
            continue
        gating.append((found[0] / found[1], job_id(job)))

    lines = []
    if stall:
        worst = max(stall)
        causes = [sum(item[2]["stalls"][k] for item in stall) for k in range(len(STALL_CAUSES))]
        cycles = sum(item[2]["cycles"] for item in stall)
        shares = ", ".join(f"{name} {100 * count / cycles:.2f}%"
                           for name, count in zip(STALL_CAUSES, causes))
        lines.append(f"TARGET stall, {top_build.TARGET}: every cause but BUS at most "
                     f"{100 * worst[0]:.2f}% of CNT_CYCLES ({worst[1]}), "
                     f"limit {100 * STALL_LIMIT:.0f}%, {len(stall)} error-free mode 2 runs; all runs by cause {shares}")
    if banks:
        lowest = min(banks)
        lines.append(f"TARGET undo banks, {top_build.TARGET}: out of the active state for at least "
                     f"{100 * lowest[0]:.1f}% of bank-cycles ({lowest[1]}), limit "
                     f"{100 * BANK_OUT_LIMIT:.0f}%, {len(banks)} error-free mode 2 runs")
    if gating:
        lowest = min(gating)
        lines.append(f"TARGET gating, {top_build.TARGET}: checking clock gated for at least "
                     f"{100 * lowest[0]:.2f}% of cycles in split mode ({lowest[1]}), limit "
                     f"{100 * GATING_LIMIT:.0f}%, {len(gating)} SplitPrograms runs")
    unlisted = []
    if pairs:
        lines.append(f"CROSS-CHECK mode 2 against split mode, {top_build.TARGET}: program, skew, "
                     f"mode 2 cycles, split cycles, ratio (limit {SLOWDOWN_LIMIT:.2f})")
        for (name, skew), cycles, split_cycles in sorted(pairs):
            ratio = cycles / split_cycles
            flag = ""
            if ratio > SLOWDOWN_LIMIT:
                flag = "  above" if (name, skew) in SLOWER else "  above, not listed"
                if (name, skew) not in SLOWER:
                    unlisted.append(f"{name} skew {skew} ({ratio:.3f})")
            lines.append(f"  {name:<12} {skew}  {cycles:>7}  {split_cycles:>7}  {ratio:.3f}{flag}")
    text = "\n".join(lines)
    top_build.BUILD_DIR.mkdir(parents=True, exist_ok=True)
    SUMMARY_FILE.write_text(text + "\n")
    with capsys.disabled():
        print(f"\n{text}\n")
    if missing:
        pytest.fail(f"no figure from {missing}", pytrace=False)
    if unlisted:
        pytest.fail(f"mode 2 runs more than {100 * (SLOWDOWN_LIMIT - 1):.0f}% longer than their "
                    f"split-mode runs and not listed in SLOWER: {', '.join(unlisted)}",
                    pytrace=False)
