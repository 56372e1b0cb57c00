# =============================================================================
# test_targets.py
# Stall, undo-bank and gating targets on the top level
# =============================================================================

import json
import re

import pytest

import top_build
from cocotb_targets import BANK_OUT_LIMIT, CLASSES, STALL_LIMIT, TARGETS_FILE
from dv.tb.ref_model import STALL_CAUSES
from test_programs import JOBS as PROGRAM_JOBS
from test_programs import marks_of as program_marks
from top_build import Job, program_cost

MODULE = "cocotb_targets"
GATING_LIMIT = 0.99
SUMMARY_FILE = top_build.BUILD_DIR / "targets.txt"
ACCOUNTS_FILE = top_build.BUILD_DIR / "crosscheck.txt"

PROGRAMS = ["alu_branch", "atomics", "cover", "csr", "device", "fences", "fetch_fault", "fp",
            "lock", "memcpy", "muldiv", "outstanding", "smoke", "store_loop", "stores", "traps"]
SKEWS = (1, 4)

# Two memory settings, both at 40 cycles of latency. The full-rate runs keep
# every ready high and give the figure of the stall target. The others lower
# each ready in 30% of cycles, which binds store_loop to the W channel.
FULL_RATE = {"KUN_STALL": 0}

# Runs that miss a target, with the reason (Known Issues, section 2)
SB_FULL = ("causes 0 to 5 reach 3.84% of CNT_CYCLES at skew 1 and 5.20% at skew 4 with each "
           "ready lowered in 30% of cycles, above 3% (Known Issues, section 2)")
KNOWN = {("store_loop", 1, False): SB_FULL, ("store_loop", 4, False): SB_FULL}

# The three longest programs, 34,000 to 93,000 cycles a run, are left to
# make test-targets and make test-top. The per-landing set keeps the other
# 13 at both skews, store_loop among them, so it still measures each target.
LONG = {"alu_branch", "lock", "memcpy"}
FULL_ONLY = "target sweep: alu_branch, lock and memcpy, 34,000 to 93,000 cycles a run"

# The per-landing set takes five full-rate runs: store_loop, the program
# nearest the stall limit, at both skews, and three short programs with
# loads, drain points and device accesses.
RATE_LANDING = {("store_loop", 1), ("store_loop", 4), ("fences", 4), ("outstanding", 1),
                ("device", 1)}
RATE_FULL_ONLY = "full-rate target sweep, every run but five"


def key_of(job):
    return (job.env["KUN_PROG"], job.env["KUN_SKEW"], "KUN_STALL" in job.env)


JOBS = [Job(MODULE, "RollbackTargets", seed=200 + 2 * number + (skew == SKEWS[1]),
            cost=program_cost(name), env={"KUN_PROG": name, "KUN_SKEW": skew})
        for number, name in enumerate(PROGRAMS) for skew in SKEWS]
JOBS += [Job(MODULE, "RollbackTargets", seed=300 + 2 * number + (skew == SKEWS[1]),
             cost=program_cost(name), env={"KUN_PROG": name, "KUN_SKEW": skew, **FULL_RATE})
         for number, name in enumerate(PROGRAMS) for skew in SKEWS]

# Each mode 2 run again on core 0 alone in split mode, with its seed and
# memory setting, so the memory model answers as in the mode 2 run. The
# per-landing set keeps store_loop with backpressure.
SPLIT_JOBS = {key_of(job):
              Job(MODULE, "SplitTargets", seed=job.seed, cost=program_cost(job.env["KUN_PROG"]),
                  env={key: value for key, value in job.env.items() if key != "KUN_SKEW"})
              for job in JOBS}
SPLIT_LANDING = {("store_loop", 1, False), ("store_loop", 4, False)}
SPLIT_FULL_ONLY = "split-mode cross-check sweep, every run but store_loop with backpressure"

# The cross-check lists a mode 2 run more than this much longer than its
# split-mode run
SLOWDOWN_LIMIT = 1.03

# Pairs above that limit, with the request class whose retirement waits
# grew most in the port accounts (Known Issues, section 2). The alu_branch
# and memcpy pairs with backpressure were measured before the lockstep load
# read moved beside the lookup and have not been run since.
LOADS = "normal loads: port to AR 8 cycles against 3 to 4 before the read moved beside the lookup"
FETCHES = ("fetches: port to AR 2 cycles against 1, and the 4-cycle skew, in a run of under "
           "250 cycles")
FENCES = ("fences: each waits for the stores of the epoch it closes to verify, drain and be "
          "acknowledged")
DEVICE_LOADS = "device loads: port to AR 32 to 35 cycles against 17 to 18"
SLOWER = {("csr", 4, True): FETCHES}
for rate in (True, False):
    for skew in SKEWS:
        SLOWER.update({("cover", skew, rate): FENCES, ("fences", skew, rate): FENCES,
                       ("outstanding", skew, rate): FENCES, ("device", skew, rate): DEVICE_LOADS})
for skew in SKEWS:
    SLOWER.update({("alu_branch", skew, False): LOADS, ("memcpy", skew, False): LOADS})

# The split-mode gating figure is the one SplitPrograms measures, so its
# runs are shared with test_programs.py rather than run again.
GATING_JOBS = [job for job in PROGRAM_JOBS if job.testcase == "SplitPrograms"]
GATING_LINE = re.compile(r"GATING split mode: (\d+) of (\d+) cycles gated")


def job_id(job):
    if job.testcase == "SplitTargets":
        key = next(key for key, split in SPLIT_JOBS.items() if split.seed == job.seed)
        return f"split-{key[0]}-skew{key[1]}" + ("-full" if key[2] else "")
    if job.testcase == "SplitPrograms":
        env = job.env
        extra = "".join(f"-{key[4:].lower()}{value}" for key, value in sorted(env.items())
                        if key not in ("KUN_PROG0", "KUN_PROG1"))
        return f"gating-{env['KUN_PROG0']}-{env['KUN_PROG1']}{extra}"
    return f"{job.env['KUN_PROG']}-skew{job.env['KUN_SKEW']}" + ("-full" if key_of(job)[2] else "")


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
        key = key_of(job)
        marks = [pytest.mark.sim(job)]
        reason = KNOWN.get(key)
        if reason:
            marks.append(pytest.mark.xfail(strict=False, reason=reason))
        if key[2] and key[:2] not in RATE_LANDING:
            marks.append(pytest.mark.full(RATE_FULL_ONLY))
        elif not key[2] and key[0] in LONG:
            marks.append(pytest.mark.full(FULL_ONLY))
        result.append(pytest.param(job, marks=marks, id=job_id(job)))
    return result


@pytest.mark.parametrize("job", params())
def test_rollback_targets(sim, job):
    sim(job)


def split_params():
    result = []
    for key, job in SPLIT_JOBS.items():
        marks = [pytest.mark.sim(job)]
        if key not in SPLIT_LANDING:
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


def mean(total, count):
    return total / count if count else 0.0


def class_deltas(figures, split_figures):
    """Retirement-wait cycles per class, mode 2 less split mode, largest
    first."""
    ours = figures["accounts"]["classes"]
    theirs = split_figures["accounts"]["classes"]
    return sorted(((ours[kind]["retire_wait"] - theirs[kind]["retire_wait"], kind)
                   for kind in CLASSES), reverse=True)


def measured_cause(figures, split_figures):
    """The classes whose retirement waits grew most from split mode to
    mode 2, each with its mean port-to-AR (or port-to-response) time in
    both modes."""
    ours = figures["accounts"]["classes"]
    theirs = split_figures["accounts"]["classes"]
    parts = []
    for delta, kind in class_deltas(figures, split_figures)[:2]:
        if delta <= 0:
            break
        mine, other = ours[kind], theirs[kind]
        if mine["with_ar"] and other["with_ar"]:
            path = (f"to AR {mean(mine['to_ar'], mine['with_ar']):.1f} against "
                    f"{mean(other['to_ar'], other['with_ar']):.1f}")
        else:
            path = (f"to response {mean(mine['to_response'], mine['count']):.1f} against "
                    f"{mean(other['to_response'], other['count']):.1f}")
        parts.append(f"{kind} {delta:+d} ({path})")
    return ", ".join(parts) or "no class"


def account_rows(label, figures, split_figures):
    """Per class: accesses, mean cycles from the handshake to the response,
    to AR, AR to data and data to response, port-held and retirement-wait
    cycles, mode 2 then split mode."""
    rows = [f"{label}: {figures['cycles']} against {split_figures['cycles']} cycles, core model "
            f"stalls {figures['accounts']['core_stalls']} against "
            f"{split_figures['accounts']['core_stalls']}"]
    for kind in CLASSES:
        cells = []
        for sums in (figures["accounts"]["classes"][kind],
                     split_figures["accounts"]["classes"][kind]):
            cells.append(f"{sums['count']:>5} {mean(sums['to_response'], sums['count']):6.1f} "
                         f"{mean(sums['to_ar'], sums['with_ar']):5.1f} "
                         f"{mean(sums['ar_to_data'], sums['with_ar']):5.1f} "
                         f"{mean(sums['data_to_response'], sums['with_ar']):5.1f} "
                         f"{sums['held']:>6} {sums['retire_wait']:>6}")
        rows.append(f"  {kind:<12} {cells[0]}  |  {cells[1]}")
    return rows


RATE_NAMES = {True: "full rate", False: "30% backpressure"}


@pytest.mark.merge_last
def test_target_summary(sim_pool, capsys):
    """One line per figure, over every run of this file, for the README."""
    selected = {job.name for job in sim_pool.jobs}
    missing, banks, gating = [], [], []
    stall = {True: [], False: []}
    pairs = {True: [], False: []}
    for job in [job for job in JOBS if job.name in selected]:
        sim_pool.result(job)
        figures = figures_of(job)
        if figures is None or figures.get("stall_share") is None:
            missing.append(job.name)
            continue
        label = job_id(job)
        key = key_of(job)
        stall[key[2]].append((figures["stall_share"], label, figures))
        banks.append((figures["bank_out_share"], label))
        split = SPLIT_JOBS[key]
        if split.name in selected:
            sim_pool.result(split)
            split_figures = figures_of(split)
            if split_figures is None or not split_figures.get("cycles") \
                    or "accounts" not in split_figures:
                missing.append(split.name)
                continue
            pairs[key[2]].append((key, figures, split_figures))
    for job in [job for job in GATING_JOBS if job.name in selected]:
        sim_pool.result(job)
        found = gating_of(job)
        if found is None or not found[1]:
            missing.append(job.name)
            continue
        gating.append((found[0] / found[1], job_id(job)))

    lines, details, unlisted = [], [], []
    for full in (True, False):
        runs = stall[full]
        if not runs:
            continue
        worst = max(runs)
        causes = [sum(item[2]["stalls"][k] for item in runs) for k in range(len(STALL_CAUSES))]
        cycles = sum(item[2]["cycles"] for item in runs)
        shares = ", ".join(f"{name} {100 * count / cycles:.2f}%"
                           for name, count in zip(STALL_CAUSES, causes))
        lines.append(f"TARGET stall, {RATE_NAMES[full]}, {top_build.TARGET}: every cause but BUS "
                     f"at most {100 * worst[0]:.2f}% of CNT_CYCLES ({worst[1]}), limit "
                     f"{100 * STALL_LIMIT:.0f}%, {len(runs)} error-free mode 2 runs; all runs "
                     f"by cause {shares}")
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
    for full in (True, False):
        if not pairs[full]:
            continue
        lines.append(f"CROSS-CHECK mode 2 against split mode, {RATE_NAMES[full]}, "
                     f"{top_build.TARGET}: program, skew, mode 2 cycles, split cycles, ratio "
                     f"(limit {SLOWDOWN_LIMIT:.2f}), retirement-wait cycles gained by class")
        for key, figures, split_figures in sorted(pairs[full], key=lambda pair: pair[0]):
            name, skew, _ = key
            cycles, split_cycles = figures["cycles"], split_figures["cycles"]
            ratio = cycles / split_cycles
            flag = ""
            if ratio > SLOWDOWN_LIMIT:
                flag = "  above" if key in SLOWER else "  above, not listed"
                if key not in SLOWER:
                    unlisted.append(f"{job_id(SPLIT_JOBS[key])[6:]} ({ratio:.3f})")
            lines.append(f"  {name:<12} {skew}  {cycles:>7}  {split_cycles:>7}  {ratio:.3f}  "
                         f"{measured_cause(figures, split_figures)}{flag}")
            details += account_rows(f"{name} skew {skew}, {RATE_NAMES[full]}", figures,
                                    split_figures)
    text = "\n".join(lines)
    top_build.BUILD_DIR.mkdir(parents=True, exist_ok=True)
    SUMMARY_FILE.write_text(text + "\n")
    if details:
        heading = ("Per class, mode 2 | split mode: accesses, mean cycles port to response, "
                   "port to AR, AR to last R, last R to response, port-held cycles, "
                   "retirement-wait cycles")
        ACCOUNTS_FILE.write_text("\n".join([heading] + details) + "\n")
    with capsys.disabled():
        print(f"\n{text}\n")
    if missing:
        pytest.fail(f"no figure from {missing}", pytrace=False)
    if unlisted:
        pytest.fail(f"mode 2 runs more than {100 * (SLOWDOWN_LIMIT - 1):.0f}% longer than their "
                    f"split-mode runs and not listed in SLOWER: {', '.join(unlisted)}",
                    pytrace=False)
