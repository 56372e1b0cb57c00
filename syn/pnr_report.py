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

DESIGN_AREA = re.compile(r"^Design area (\d+) um\^2 (\d+)% utilization\.$", re.M)
VIOLATIONS = re.compile(r"Number of violations = (\d+)\.")
PATH_GROUP = re.compile(r"^Path Group: (.+)$")
CORNER = re.compile(r"^Corner: (\w+)$")
SLACK = re.compile(r"^\s*(-?\d+\.\d+)\s+slack \((?:MET|VIOLATED)\)$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace")


def metric(metrics, name, path):
    if name not in metrics:
        raise ReportError(f"no {name} in {path}")
    return metrics[name]


def group_paths(report, section, path):
    """Slack and corner of the worst path of each path group, as the final
    report lists them under one report_checks title."""
    title = f"\nfinish report_checks -path_delay {section}\n"
    start = report.find(title)
    if start < 0:
        raise ReportError(f"no report_checks -path_delay {section} in {path}")
    body = report[start + len(title):].split("\n=====", 1)[0]
    groups = {}
    for block in body.split("Startpoint: ")[1:]:
        fields = {}
        for line in block.splitlines():
            for name, pattern in (("group", PATH_GROUP), ("corner", CORNER), ("slack", SLACK)):
                found = pattern.match(line)
                if found and name not in fields:
                    fields[name] = found[1]
        if len(fields) != 3:
            raise ReportError(f"path without {set(('group', 'corner', 'slack')) - set(fields)} "
                              f"under report_checks -path_delay {section} in {path}")
        groups[fields["group"]] = (float(fields["slack"]), fields["corner"])
    if not set(groups) - {ASYNC_GROUP}:
        raise ReportError(f"no clock group under report_checks -path_delay {section} in {path}")
    return groups


def worst(groups, clocked):
    chosen = [value for name, value in groups.items() if (name != ASYNC_GROUP) == clocked]
    return min(chosen) if chosen else None


def shown(value):
    return "none" if value is None else f"{value[0]:+.2f} {value[1]}"


def unit_figures(work, unit):
    logs = work / "logs" / PLATFORM / unit / VARIANT
    reports = work / "reports" / PLATFORM / unit / VARIANT

    # Size
    final_path = logs / "6_report.json"
    final = json.loads(read(final_path))
    cells = metric(final, "finish__design__instance__count__stdcell", final_path)
    final_log_path = logs / "6_report.log"
    areas = DESIGN_AREA.findall(read(final_log_path))
    if not areas:
        raise ReportError(f"no design area in {final_log_path}")
    area, usage = areas[-1]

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

    # Detailed routing. The route step stops at an unrouted net before it
    # writes its database, so a written database means none is left.
    route_path = logs / "5_2_route.json"
    drc = metric(json.loads(read(route_path)), "detailedroute__route__drc_errors", route_path)
    route_log_path = logs / "5_2_route.log"
    route_log = read(route_log_path)
    counts = VIOLATIONS.findall(route_log)
    if not counts or int(counts[-1]) != drc:
        raise ReportError(f"{route_log_path} does not end at the {drc} violations "
                          f"of {route_path}")
    if "Design has unrouted nets" in route_log or "write_db" not in route_log.split("Complete detail routing")[-1]:
        raise ReportError(f"{route_log_path} does not pass the routed-design check")

    return {
        "unit": unit,
        "cells": f"{cells:,}",
        "area": f"{int(area):,} ({usage}%)",
        "setup": shown(worst(late, True)),
        "hold": shown(worst(early, True)),
        "drc": str(drc),
        "unrouted": "0",
        "recovery": shown(worst(late, False)),
        "removal": shown(worst(early, False)),
    }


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
        except (ReportError, ValueError) as error:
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
