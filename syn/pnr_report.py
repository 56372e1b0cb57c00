#!/usr/bin/env python3
# =============================================================================
# pnr_report.py
# Figures and sign-off checks of finished unit layouts
# =============================================================================

import json
import re
import sys
from pathlib import Path

USAGE = "usage: pnr_report.py <flow work folder> <unit> [<unit> ...]"
PLATFORM = "asap7"
VARIANT = "base"
ASYNC_GROUP = "asynchronous"

# Corners of syn/config.mk. Setup is signed off at the slow corner and hold
# at the fast one, each from the per-corner report of make pnr-corners.
SLOW = "WC"
FAST = "BC"
CORNERS_REPORT = "6_corners.rpt"

# The metrics keep three decimals and the path reports two
SLACK_TOLERANCE = 0.01

VIOLATIONS = re.compile(r"Number of violations = (\d+)\.")
DESIGN_AREA = re.compile(r"^Design area \d+ um\^2 \d+% utilization\.$", re.M)
WORST_SLACK = re.compile(r"^worst slack (max|min) (-?\d+\.\d+)$", re.M)
PATH_FIELDS = {
    "group": re.compile(r"^Path Group: (.+)$"),
    "corner": re.compile(r"^Corner: (\w+)$"),
    "slack": re.compile(r"^\s*(-?\d+\.\d+)\s+slack \((?:MET|VIOLATED)\)$"),
}


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Report readers
# -----------------------------------------------------------------------------


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace")


def read_json(path):
    try:
        return json.loads(read(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} is not JSON ({error})") from error


def metric(metrics, name, path):
    if name not in metrics:
        raise ReportError(f"no {name} in {path}")
    return metrics[name]


def section(report, title, path):
    """The text under one ruled title of a flow report."""
    heading = f"\n{title}\n"
    start = report.find(heading)
    if start < 0:
        raise ReportError(f"no {title} in {path}")
    return report[start + len(heading):].split("\n=====", 1)[0]


def group_paths(report, title, path):
    """Slack and corner of the worst path of each path group under one
    report_checks title."""
    body = section(report, title, path)

    groups = {}
    for block in body.split("Startpoint: ")[1:]:
        fields = {}
        for line in block.splitlines():
            for name, pattern in PATH_FIELDS.items():
                found = pattern.match(line)
                if found and name not in fields:
                    fields[name] = found[1]
        if len(fields) != len(PATH_FIELDS):
            missing = ", ".join(sorted(set(PATH_FIELDS) - set(fields)))
            raise ReportError(f"a path without {missing} under {title} in {path}")
        groups[fields["group"]] = (float(fields["slack"]), fields["corner"])

    if not set(groups) - {ASYNC_GROUP}:
        raise ReportError(f"no clock group under {title} in {path}")
    return groups


def corner_paths(report, corner, delay, path):
    """Path groups of one corner and delay, checked against the worst slack
    that the same run printed for that corner."""
    body = section(report, f"{corner} report_worst_slack -{delay}", path)
    found = WORST_SLACK.search(body)
    if not found or found[1] != delay:
        raise ReportError(f"no worst {delay} slack of {corner} in {path}")
    groups = group_paths(report, f"{corner} report_checks -path_delay {delay}", path)
    others = sorted({at for _, at in groups.values() if at != corner})
    if others:
        raise ReportError(f"{corner} report_checks -path_delay {delay} in {path} has paths "
                          f"at {', '.join(others)}")
    if abs(min(groups.values())[0] - float(found[2])) > SLACK_TOLERANCE:
        raise ReportError(f"the {corner} {delay} paths of {path} do not reach its worst "
                          f"slack {found[2]}")
    return groups


def worst(groups, clocked):
    chosen = [value for name, value in groups.items() if (name != ASYNC_GROUP) == clocked]
    return min(chosen) if chosen else None


def failed_checks(per_corner, late, early, drc):
    """The sign-off checks that a layout misses, each with its figure."""
    failed = []
    for name, corner, delay in (("setup", SLOW, "max"), ("setup", FAST, "max"),
                                ("hold", FAST, "min"), ("hold", SLOW, "min")):
        value = worst(per_corner[(corner, delay)], True)[0]
        if value < 0:
            failed.append(f"{name} slack {value:+.2f} ps at {corner}")
    for name, groups in (("recovery", late), ("removal", early)):
        value = worst(groups, False)
        if value is None:
            failed.append(f"no {name} path in the final report")
        elif value[0] < 0:
            failed.append(f"{name} slack {value[0]:+.2f} ps at {value[1]}")
    if drc > 0:
        failed.append(f"{drc} router DRC violations")
    return failed


# The final report gives each group's worst path over both corners, so a
# figure from it is shown with the corner it was found at.
def shown(value):
    return "none" if value is None else f"{value[0]:+.2f} {value[1]}"


def slack(value):
    return "none" if value is None else f"{value[0]:+.2f}"


# -----------------------------------------------------------------------------
# One unit
# -----------------------------------------------------------------------------


def unit_figures(work, unit):
    logs = work / "logs" / PLATFORM / unit / VARIANT
    reports = work / "reports" / PLATFORM / unit / VARIANT

    # Size, fill cells left out by the flow's count
    final_path = logs / "6_report.json"
    final = read_json(final_path)
    cells = metric(final, "finish__design__instance__count__stdcell", final_path)
    macros = metric(final, "finish__design__instance__count__macros", final_path)
    area = metric(final, "finish__design__instance__area", final_path)
    usage = metric(final, "finish__design__instance__utilization", final_path)

    # Timing, clock groups apart from the reset's recovery and removal
    finish_path = reports / "6_finish.rpt"
    finish = read(finish_path)
    late = group_paths(finish, "finish report_checks -path_delay max", finish_path)
    early = group_paths(finish, "finish report_checks -path_delay min", finish_path)
    for groups, name in ((late, "finish__timing__setup__ws"), (early, "finish__timing__hold__ws")):
        reported = min(groups.values())[0]
        if abs(reported - metric(final, name, final_path)) > SLACK_TOLERANCE:
            raise ReportError(f"{finish_path} gives {reported}, {final_path} {name} "
                              f"{final[name]}")

    # Setup and hold per corner. The worst of the two corners must be the
    # final report's, which shows that both reports are of one layout.
    corners_path = reports / CORNERS_REPORT
    if not corners_path.is_file():
        raise ReportError(f"missing {corners_path}, written by make pnr-corners")
    corners = read(corners_path)
    per_corner = {(corner, delay): corner_paths(corners, corner, delay, corners_path)
                  for corner in (SLOW, FAST) for delay in ("max", "min")}
    for delay, groups in (("max", late), ("min", early)):
        both = min(min(per_corner[(corner, delay)].values())[0] for corner in (SLOW, FAST))
        final_worst = min(groups.values())[0]
        if abs(both - final_worst) > SLACK_TOLERANCE:
            raise ReportError(f"{corners_path} gives a worst {delay} slack of {both:.2f}, "
                              f"{finish_path} {final_worst:.2f}, so they are of different runs")

    # Detailed routing. The route step fails on an unrouted net, and it
    # reports the design area only after that check has passed.
    route_path = logs / "5_2_route.json"
    drc = metric(read_json(route_path), "detailedroute__route__drc_errors", route_path)
    if not isinstance(drc, int) or isinstance(drc, bool):
        raise ReportError(f"the DRC count {drc!r} of {route_path} is not a number")
    route_log_path = logs / "5_2_route.log"
    route_log = read(route_log_path)
    counts = VIOLATIONS.findall(route_log)
    if not counts or int(counts[-1]) != drc:
        raise ReportError(f"{route_log_path} does not end at the {drc} violations "
                          f"of {route_path}")
    after_route = route_log[route_log.rfind("Number of violations"):]
    if "Design has unrouted nets" in route_log or not DESIGN_AREA.search(after_route):
        raise ReportError(f"{route_log_path} does not pass the routed-design check")

    row = {
        "unit": unit,
        "cells": f"{cells:,}" + (f" + {macros} macros" if macros else ""),
        "area": f"{area:,.0f} ({usage * 100:.1f}%)",
        "setup": slack(worst(per_corner[(SLOW, "max")], True)),
        "hold": slack(worst(per_corner[(FAST, "min")], True)),
        "setup_fast": slack(worst(per_corner[(FAST, "max")], True)),
        "hold_slow": slack(worst(per_corner[(SLOW, "min")], True)),
        "drc": str(drc),
        "unrouted": "0",
        "recovery": shown(worst(late, False)),
        "removal": shown(worst(early, False)),
    }
    return row, failed_checks(per_corner, late, early, drc)


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------

COLUMNS = (
    ("unit", "Unit"),
    ("cells", "Cells"),
    ("area", "Area um^2"),
    ("setup", f"Setup {SLOW} ps"),
    ("hold", f"Hold {FAST} ps"),
    ("setup_fast", f"Setup {FAST} ps"),
    ("hold_slow", f"Hold {SLOW} ps"),
    ("drc", "DRC"),
    ("unrouted", "Unrouted"),
    ("recovery", "Recovery ps"),
    ("removal", "Removal ps"),
)


def main(argv):
    if len(argv) < 3:
        print(USAGE, file=sys.stderr)
        return 2
    work = Path(argv[1])

    rows, errors = [], []
    for unit in argv[2:]:
        try:
            row, failed = unit_figures(work, unit)
        except (ReportError, ValueError, TypeError) as error:
            errors.append(f"{unit}: {error}")
            continue
        rows.append(row)
        errors += [f"{unit}: check failed: {check}" for check in failed]

    widths = {key: max([len(title)] + [len(row[key]) for row in rows]) for key, title in COLUMNS}
    print("  ".join(title.ljust(widths[key]) for key, title in COLUMNS).rstrip())
    for row in rows:
        print("  ".join(row[key].ljust(widths[key]) for key, _ in COLUMNS).rstrip())
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
