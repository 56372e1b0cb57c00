# =============================================================================
# test_targets.py
# Stall, undo-bank and gating targets on the top level
# =============================================================================

import json
import re

import pytest

import top_build
from cocotb_targets import BANK_OUT_LIMIT, BANK_PORT, BANKS, CLASSES, STALL_LIMIT, TARGETS_FILE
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

# Runs that fail their own checks, with the reason (Known Issues, section 2)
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
# per-landing set keeps the pairs of its five full-rate runs and of
# store_loop with backpressure.
SPLIT_JOBS = {key_of(job):
              Job(MODULE, "SplitTargets", seed=job.seed, cost=program_cost(job.env["KUN_PROG"]),
                  env={key: value for key, value in job.env.items() if key != "KUN_SKEW"})
              for job in JOBS}
SPLIT_LANDING = {("store_loop", 1, False), ("store_loop", 4, False)}
SPLIT_LANDING |= {(name, skew, True) for name, skew in RATE_LANDING}
SPLIT_FULL_ONLY = ("split-mode pair sweep, every pair but those of the five per-landing "
                   "full-rate runs and of store_loop with backpressure")

# The stall figure of a full-rate run is the larger of the counted share
# (every cause but STALL_BUS over CNT_CYCLES) and the share of its cycles
# that the subsystem adds, 1 - split cycles / mode 2 cycles, so a wait for
# an answer that the subsystem delays counts as stall. With backpressure the
# mode 2 run checks the counted share and the split-mode run's test the
# added share.

# Pairs above the limit, with the request class whose retirement waits grew
# most in the port accounts (Known Issues, section 2)
FENCES = ("fences: each waits for the stores of the epoch it closes to verify, drain and be "
          "acknowledged (Known Issues, section 2)")
DEVICE_LOADS = ("device loads: port to AR 32 to 35 cycles against 17 to 18 (Known Issues, "
                "section 2)")
FETCHES = ("fetches: port to AR 2 cycles against 1, and the 4-cycle skew, in a run of under "
           "250 cycles (Known Issues, section 2)")
SLOWER = {}
for rate in (True, False):
    for skew in SKEWS:
        SLOWER.update({("cover", skew, rate): FENCES, ("fences", skew, rate): FENCES,
                       ("outstanding", skew, rate): FENCES, ("device", skew, rate): DEVICE_LOADS})
SLOWER[("csr", 4, True)] = FETCHES

# The split-mode gating figure is the one SplitPrograms measures, so its
# runs are shared with test_programs.py rather than run again.
GATING_JOBS = [job for job in PROGRAM_JOBS if job.testcase == "SplitPrograms"]
GATING_LINE = re.compile(r"GATING split mode: (\d+) of (\d+) cycles gated")
BANKS_LINE = re.compile(r"BANKS split mode: (.*)")
BANKS_OFF = re.compile(r"(\d+) cycles, cycles not off by slot \[([\d, ]*)\]")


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


def log_of(job):
    try:
        return (top_build.RUN_DIR / job.name / "sim.log").read_text(errors="replace")
    except OSError:
        return ""


def gating_of(job):
    """Gated and total cycles from the run's log, or None."""
    found = GATING_LINE.findall(log_of(job))
    return tuple(int(value) for value in found[-1]) if found else None


def split_banks_of(job):
    """Cycles and the cycles each slot of undo_pwr_o was not off, from the
    run's log, or the line printed in their place, or None."""
    found = BANKS_LINE.findall(log_of(job))
    if not found:
        return None
    counts = BANKS_OFF.match(found[-1])
    if counts is None:
        return found[-1]
    return int(counts.group(1)), [int(value) for value in counts.group(2).split(",")]


def pct(share):
    return f"{100 * share:.2f}%"


def stall_parts(figures, split_figures):
    """The counted share, the share of the mode 2 run's cycles that the
    subsystem adds over its split-mode pair, and the larger of the two."""
    counted = figures["stall_share"]
    added = 1 - split_figures["cycles"] / figures["cycles"]
    return counted, added, max(counted, added)


def pair_of(sim_pool, job):
    """Figures of a mode 2 run and of its split-mode pair, and what is
    missing. A pair that was not selected is run here."""
    split = SPLIT_JOBS[key_of(job)]
    sim_pool.result(job)
    sim_pool.result(split)
    figures, split_figures = figures_of(job), figures_of(split)
    if figures is None or not figures.get("cycles") or figures.get("stall_share") is None:
        return None, None, f"{job.name} gave no stall figure"
    if split_figures is None or not split_figures.get("cycles"):
        return None, None, f"{split.name} gave no cycle count"
    return figures, split_figures, None


def run_problems(result):
    if result.passed:
        return []
    return [f"{result.job.name}: {result.message}\nlog {result.log}\n{top_build.tail(result.log)}"]


def pair_problems(sim_pool, job, judged):
    """The stall parts of a pair, printed, and a problem when the judged
    part is above the limit."""
    figures, split_figures, missing = pair_of(sim_pool, job)
    if missing:
        return [missing]
    counted, added, figure = stall_parts(figures, split_figures)
    line = (f"{job_id(job)}: counted {pct(counted)}, added {pct(added)} ({figures['cycles']} "
            f"mode 2 cycles against {split_figures['cycles']} in split mode), figure "
            f"{pct(figure)}")
    print(line)
    share = {"figure": figure, "added share": added}[judged]
    if share > STALL_LIMIT:
        return [f"{line}: the {judged} is above {100 * STALL_LIMIT:.0f}%"]
    return []


def fail_on(problems):
    if problems:
        pytest.fail("\n".join(problems), pytrace=False)


def params():
    result = []
    for job in JOBS:
        key = key_of(job)
        marks = [pytest.mark.sim(job)]
        reason = KNOWN.get(key) or (key[2] and SLOWER.get(key))
        if reason:
            marks.append(pytest.mark.xfail(strict=False, reason=reason))
        if key[2] and key[:2] not in RATE_LANDING:
            marks.append(pytest.mark.full(RATE_FULL_ONLY))
        elif not key[2] and key[0] in LONG:
            marks.append(pytest.mark.full(FULL_ONLY))
        result.append(pytest.param(job, marks=marks, id=job_id(job)))
    return result


@pytest.mark.parametrize("job", params())
def test_rollback_targets(sim_pool, job):
    """The mode 2 run's own checks and, at full rate, the stall figure with
    its split-mode pair."""
    problems = run_problems(sim_pool.result(job))
    if key_of(job)[2]:
        problems += pair_problems(sim_pool, job, "figure")
    fail_on(problems)


def split_params():
    result = []
    for key, job in SPLIT_JOBS.items():
        marks = [pytest.mark.sim(job)]
        reason = not key[2] and SLOWER.get(key)
        if reason:
            marks.append(pytest.mark.xfail(strict=False, reason=reason))
        if key not in SPLIT_LANDING:
            marks.append(pytest.mark.full(SPLIT_FULL_ONLY))
        result.append(pytest.param(job, marks=marks, id=job_id(job)))
    return result


@pytest.mark.parametrize("job", split_params())
def test_split_targets(sim_pool, job):
    """The split-mode run's own checks and, with backpressure, the share
    that the subsystem adds in its mode 2 pair."""
    key = next(key for key, split in SPLIT_JOBS.items() if split.name == job.name)
    problems = run_problems(sim_pool.result(job))
    if not key[2]:
        mode2 = next(other for other in JOBS if key_of(other) == key)
        problems += pair_problems(sim_pool, mode2, "added share")
    fail_on(problems)


@pytest.mark.parametrize("job", [pytest.param(job, marks=program_marks(job), id=job_id(job))
                                 for job in GATING_JOBS])
def test_split_gating(sim_pool, job):
    """Only the gating figure and the off state of every undo bank at
    undo_pwr_o are judged here. The rest of the run is judged by
    test_programs.py."""
    result = sim_pool.result(job)
    problems = []
    gating = gating_of(job)
    if gating is None:
        problems.append(f"{job.name} printed no gating figure: {result.message}\n"
                        f"log {result.log}")
    elif gating[0] < GATING_LIMIT * gating[1]:
        problems.append(f"{job.name}: checking clock gated {gating[0]} of {gating[1]} cycles, "
                        f"below {100 * GATING_LIMIT:.0f}%")
    banks = split_banks_of(job)
    if banks is None:
        problems.append(f"{job.name} printed no {BANK_PORT} count: {result.message}\n"
                        f"log {result.log}")
    elif isinstance(banks, str):
        problems.append(f"{job.name}: {banks}")
    elif any(banks[1]) or len(banks[1]) != BANKS:
        problems.append(f"{job.name}: {BANK_PORT} not off in split mode, cycles by slot "
                        f"{banks[1]} of {banks[0]}")
    fail_on(problems)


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


def stall_table(full, runs):
    """The stall line of one memory setting and a row per run: counted
    share, added share where its pair ran, the figure, and the classes
    whose retirement waits grew most."""
    counted_worst = max((figures["stall_share"], job_id(job)) for job, figures, _ in runs)
    paired = [(stall_parts(figures, split_figures), job, figures, split_figures)
              for job, figures, split_figures in runs if split_figures is not None]
    causes = [sum(figures["stalls"][k] for _, figures, _ in runs)
              for k in range(len(STALL_CAUSES))]
    cycles = sum(figures["cycles"] for _, figures, _ in runs)
    shares = ", ".join(f"{name} {pct(count / cycles)}" for name, count in zip(STALL_CAUSES, causes))
    name = "stall" if full else "stall with backpressure (not a target)"
    line = (f"TARGET {name}, {top_build.TARGET}: counted share (every cause but BUS over "
            f"CNT_CYCLES) at most {pct(counted_worst[0])} ({counted_worst[1]}) in {len(runs)} "
            f"error-free mode 2 runs, all runs by cause {shares}")
    if paired:
        worst = max((parts[2], job_id(job)) for parts, job, _, _ in paired)
        above = [f"{job_id(job)} {pct(parts[2])}" for parts, job, _, _ in sorted(
            paired, key=lambda item: item[1].name) if parts[2] > STALL_LIMIT]
        line += (f"; figure, the larger of the counted share and the share added over the "
                 f"split-mode pair, at most {pct(worst[0])} ({worst[1]}) in {len(paired)} pairs, "
                 f"limit {100 * STALL_LIMIT:.0f}%, {len(above)} above"
                 + (f": {', '.join(above)}" if above else ""))
    rows = [line, "  program      skew  mode 2   split    counted  added    figure   "
                  "retirement-wait cycles gained by class"]
    for job, figures, split_figures in sorted(runs, key=lambda item: key_of(item[0])):
        program, skew, _ = key_of(job)
        if split_figures is None:
            rows.append(f"  {program:<12} {skew}  {figures['cycles']:>7}  {'-':>7}  "
                        f"{pct(figures['stall_share']):>7}  {'-':>7}  {'-':>7}  no pair")
            continue
        counted, added, figure = stall_parts(figures, split_figures)
        flag = "  above" if figure > STALL_LIMIT else ""
        rows.append(f"  {program:<12} {skew}  {figures['cycles']:>7}  {split_figures['cycles']:>7}"
                    f"  {pct(counted):>7}  {pct(added):>7}  {pct(figure):>7}  "
                    f"{measured_cause(figures, split_figures)}{flag}")
    return rows


@pytest.mark.merge_last
def test_target_summary(sim_pool, capsys):
    """One line per figure, over every run of this file, for the README."""
    selected = {job.name for job in sim_pool.jobs}
    missing, banks, gating, split_banks = [], [], [], []
    stall = {True: [], False: []}
    details = []
    for job in [job for job in JOBS if job.name in selected]:
        sim_pool.result(job)
        figures = figures_of(job)
        if figures is None or figures.get("stall_share") is None:
            missing.append(job.name)
            continue
        key = key_of(job)
        split = SPLIT_JOBS[key]
        split_figures = None
        if split.name in selected or key[2]:
            sim_pool.result(split)
            split_figures = figures_of(split)
            if split_figures is None or not split_figures.get("cycles") \
                    or "accounts" not in split_figures:
                missing.append(split.name)
                split_figures = None
            else:
                details += account_rows(f"{key[0]} skew {key[1]}, {RATE_NAMES[key[2]]}", figures,
                                        split_figures)
        stall[key[2]].append((job, figures, split_figures))
        port = figures.get("bank_port") or {}
        if figures.get("bank_out_share") is None:
            missing.append(f"{job.name} (no undo bank figure at {BANK_PORT})")
        else:
            banks.append((figures["bank_out_share"], job_id(job),
                          {tuple(pair) for pair in port.get("lags") or ()}))
    for job in [job for job in GATING_JOBS if job.name in selected]:
        sim_pool.result(job)
        found = gating_of(job)
        if found is None or not found[1]:
            missing.append(job.name)
        else:
            gating.append((found[0] / found[1], job_id(job)))
        found = split_banks_of(job)
        if found is None or isinstance(found, str):
            missing.append(f"{job.name} (no {BANK_PORT} count)")
        else:
            split_banks.append((sum(found[1]), job_id(job)))

    lines = []
    for full in (True, False):
        if stall[full]:
            lines += stall_table(full, stall[full])
    lags = None
    if banks:
        lowest = min(banks)
        lags = set.intersection(*(item[2] for item in banks))
        lines.append(f"TARGET undo banks, {top_build.TARGET}: out of the active state at "
                     f"{BANK_PORT} for at least {100 * lowest[0]:.1f}% of bank-cycles "
                     f"({lowest[1]}), limit {100 * BANK_OUT_LIMIT:.0f}%, {len(banks)} error-free "
                     f"mode 2 runs; CNT_BANK0 to CNT_BANK{BANKS - 1} within the supply's lead of "
                     f"the port's active cycles in every run at the lags (clear, read) "
                     f"{sorted(lags) or 'none'}")
    if gating:
        lowest = min(gating)
        lines.append(f"TARGET gating, {top_build.TARGET}: checking clock gated for at least "
                     f"{100 * lowest[0]:.2f}% of cycles in split mode ({lowest[1]}), limit "
                     f"{100 * GATING_LIMIT:.0f}%, {len(gating)} SplitPrograms runs")
    if split_banks:
        lit = [name for count, name in split_banks if count]
        lines.append(f"TARGET undo banks in split mode, {top_build.TARGET}: every slot of "
                     f"{BANK_PORT} off in every cycle in {len(split_banks) - len(lit)} of "
                     f"{len(split_banks)} SplitPrograms runs" + (f", not in {lit}" if lit else ""))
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
    problems = [f"no figure from {missing}"] if missing else []
    if lags is not None and not lags:
        problems.append(f"no one pair of lags puts CNT_BANK0 to CNT_BANK{BANKS - 1} within the "
                        f"supply's lead of the active cycles at {BANK_PORT} in every run")
    fail_on(problems)
