#!/usr/bin/env python3
# =============================================================================
# pnr_report.py
# Figures of finished unit layouts in one table
# =============================================================================

import json
import re
import sys
from pathlib import Path

USAGE = "usage: pnr_report.py <flow work folder> <unit> [<unit> ...]"
PLATFORM = "asap7"
VARIANT = "base"
ASYNC_GROUP = "asynchronous"

# The metrics keep three decimals and the path reports two
SLACK_TOLERANCE = 0.01

VIOLATIONS = re.compile(r"Number of violations = (\d+)\.")
DESIGN_AREA = re.compile(r"^Design area \d+ um\^2 \d+% utilization\.$", re.M)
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


def group_paths(report, delay, path):
    """Slack and corner of the worst path of each path group under one
    report_checks title of the final report."""
    title = f"\nfinish report_checks -path_delay {delay}\n"
    start = report.find(title)
    if start < 0:
        raise ReportError(f"no report_checks -path_delay {delay} in {path}")
    body = report[start + len(title):].split("\n=====", 1)[0]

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
            raise ReportError(f"a path without {missing} under report_checks "
                              f"-path_delay {delay} in {path}")
        groups[fields["group"]] = (float(fields["slack"]), fields["corner"])

    if not set(groups) - {ASYNC_GROUP}:
        raise ReportError(f"no clock group under report_checks -path_delay {delay} in {path}")
    return groups


def worst(groups, clocked):
    chosen = [value for name, value in groups.items() if (name != ASYNC_GROUP) == clocked]
    return min(chosen) if chosen else None


# The final report gives each group's worst path over both corners, so a
# figure is shown with the corner it was found at.
def shown(value):
    return "none" if value is None else f"{value[0]:+.2f} {value[1]}"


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
    late = group_paths(finish, "max", finish_path)
    early = group_paths(finish, "min", finish_path)
    for groups, name in ((late, "finish__timing__setup__ws"), (early, "finish__timing__hold__ws")):
        reported = min(groups.values())[0]
        if abs(reported - metric(final, name, final_path)) > SLACK_TOLERANCE:
            raise ReportError(f"{finish_path} gives {reported}, {final_path} {name} "
                              f"{final[name]}")

    # Detailed routing. The route step fails on an unrouted net, and it
    # reports the design area only after that check has passed.
    route_path = logs / "5_2_route.json"
    drc = metric(read_json(route_path), "detailedroute__route__drc_errors", route_path)
    route_log_path = logs / "5_2_route.log"
    route_log = read(route_log_path)
    counts = VIOLATIONS.findall(route_log)
    if not counts or int(counts[-1]) != drc:
        raise ReportError(f"{route_log_path} does not end at the {drc} violations "
                          f"of {route_path}")
    after_route = route_log[route_log.rfind("Number of violations"):]
    if "Design has unrouted nets" in route_log or not DESIGN_AREA.search(after_route):
        raise ReportError(f"{route_log_path} does not pass the routed-design check")

    return {
        "unit": unit,
        "cells": f"{cells:,}" + (f" + {macros} macros" if macros else ""),
        "area": f"{area:,.0f} ({usage * 100:.1f}%)",
        "setup": shown(worst(late, True)),
        "hold": shown(worst(early, True)),
        "drc": str(drc),
        "unrouted": "0",
        "recovery": shown(worst(late, False)),
        "removal": shown(worst(early, False)),
    }


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------

COLUMNS = (
    ("unit", "Unit"),
    ("cells", "Cells"),
    ("area", "Area um^2"),
    ("setup", "Setup ps"),
    ("hold", "Hold ps"),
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
            rows.append(unit_figures(work, unit))
        except (ReportError, ValueError, TypeError) as error:
            errors.append(f"{unit}: {error}")

    widths = {key: max([len(title)] + [len(row[key]) for row in rows]) for key, title in COLUMNS}
    print("  ".join(title.ljust(widths[key]) for key, title in COLUMNS).rstrip())
    for row in rows:
        print("  ".join(row[key].ljust(widths[key]) for key, _ in COLUMNS).rstrip())
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
