# =============================================================================
# test_cover_points.py
# Merged cover points of every mode
# =============================================================================

import json

import pytest

import top_build
from dv.tb.cover import (ANY, COVER_FILE, REQUIRED, REQUIRED_ROLLBACK, counts,
                         waived_points)

KNOWN_ISSUES = top_build.REPO / "doc" / "known_issues.rst"
TABLE_FILE = top_build.BUILD_DIR / "cover_points.txt"
ROLLBACK_TABLE_FILE = top_build.BUILD_DIR / "cover_points_mode2.txt"


def merge(sim_pool):
    """Hits of the passing runs, the runs behind each point, the failing
    runs and the passing runs that left no cover file."""
    hits, runs, failed, silent = {}, {}, [], []
    for job in sim_pool.jobs:
        result = sim_pool.result(job)
        path = top_build.run_dir(job.config) / job.name / COVER_FILE
        if not result.passed:
            failed.append(job.name)
            continue
        if not path.exists():
            silent.append(job.name)
            continue
        for key, value in json.loads(path.read_text())["hits"].items():
            hits[key] = hits.get(key, 0) + value
            runs.setdefault(key, set()).add(job.name)
    return hits, runs, failed, silent


def table(rows):
    widths = [max(len(str(row[column])) for row in rows) for column in range(len(rows[0]))]
    lines = []
    for number, row in enumerate(rows):
        lines.append("  ".join(str(value).ljust(width) for value, width in zip(row, widths)))
        if number == 0:
            lines.append("  ".join("-" * width for width in widths))
    return "\n".join(lines)


# Title ending of the known issues' tables of points that only the runs
# outside the per-landing set reach
LANDING = " left to the full set"


def check(sim_pool, capsys, request, required, modes, output):
    """Prints and writes the table of the required points and fails for a
    point neither hit nor listed with its reason, and for a listed one that
    was hit. A per-landing session, which leaves the tests marked full out,
    also accepts the points listed as reached only by those tests."""
    if not sim_pool.jobs:
        pytest.fail("no simulation ran in this session, so there are no cover points to merge")
    hits, runs, failed, silent = merge(sim_pool)
    text = KNOWN_ISSUES.read_text()
    waived = waived_points(text, modes)
    left = waived_points(text, modes + LANDING)
    landing = bool(request.config.full_only)
    if landing:
        twice = sorted(set(waived) & set(left))
        waived.update(left)

    rows = [("Point", "Modes", "Runs", "Hits", "First run", "State")]
    missing, stale = [], []
    for shown, (name, point_modes) in required.items():
        total = counts(hits, name, point_modes)
        hitting = sorted({job for key, jobs in runs.items() if counts({key: 1}, name, point_modes)
                          for job in jobs})
        if total and shown in waived:
            state = "hit, but listed as not reached"
            stale.append(shown)
        elif total:
            state = "hit"
        elif shown in waived:
            state = "not reached: " + waived[shown]
        else:
            state = "MISSING"
            missing.append(shown)
        mode_text = "any" if point_modes is ANY else ",".join(str(mode) for mode in point_modes)
        rows.append((shown, mode_text, len(hitting), total, hitting[0] if hitting else "-",
                     state[:90]))
    text = table(rows)
    text += f"\n\n{len(sim_pool.jobs)} runs, {len(failed)} failing runs not counted"
    if failed:
        text += ":\n  " + "\n  ".join(sorted(failed))
    top_build.BUILD_DIR.mkdir(parents=True, exist_ok=True)
    output.write_text(text + "\n")
    with capsys.disabled():
        print(f"\nCover points of {modes}\n{text}\n")

    problems = []
    if missing:
        problems.append(f"cover points not reached and not listed in the known issues: {missing}")
    if stale:
        problems.append(f"cover points listed as not reached in the known issues but hit: {stale}")
    if landing and twice:
        problems.append(f"the known issues list cover points {twice} as never reached and as "
                        f"reached outside the per-landing set")
    if not landing:
        unhit = sorted(name for name in left if name in required
                       and not counts(hits, *required[name]))
        if unhit:
            problems.append(f"cover points listed as reached outside the per-landing set were "
                            f"not reached: {unhit}")
    unknown = sorted((set(waived) | set(left)) - set(required))
    if unknown:
        problems.append(f"the known issues list unknown cover points {unknown}")
    empty = sorted(name for name, reason in waived.items() if not reason)
    if empty:
        problems.append(f"the known issues list cover points {empty} without a reason")
    if silent:
        problems.append(f"passing runs left no {COVER_FILE}: {silent}")
    if problems:
        pytest.fail("\n".join(problems), pytrace=False)


@pytest.mark.merge_last
def test_cover_points(sim_pool, capsys, request):
    check(sim_pool, capsys, request, REQUIRED, "modes 0 and 1", TABLE_FILE)


@pytest.mark.merge_last
def test_cover_points_rollback(sim_pool, capsys, request):
    check(sim_pool, capsys, request, REQUIRED_ROLLBACK, "mode 2", ROLLBACK_TABLE_FILE)
