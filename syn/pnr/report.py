#!/usr/bin/env python3
"""Figures of one unit's layout, read from the flow's reports.

Usage: report.py WORK_HOME UNIT

Prints each figure it reads and exits 1 if a report, section or figure is missing, or if the
layout leaves a net unrouted, has a router DRC violation, or misses setup or hold at a corner.
"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise Missing(f"report {path} is missing")
    return json.loads(path.read_text())


def figure(metrics, key, path):
    if key not in metrics:
        raise Missing(f"figure {key} is missing from {path}")
    return metrics[key]


def corner_figures(path):
    """Worst setup and hold slack of each corner over its path groups, and the unrouted nets."""
    if not path.is_file():
        raise Missing(f"report {path} is missing")
    slacks = {}
    unrouted = None
    section = None
    for line in path.read_text().splitlines():
        line = line.strip()
        heading = re.fullmatch(r"corner (\w+) (setup|hold)", line)
        count = re.fullmatch(r"unrouted nets (\d+)", line)
        group = re.fullmatch(r"(\S+)\s+(-?\d+(?:\.\d+)?(?:e[-+]?\d+)?)", line)
        if heading:
            section = (heading.group(1), heading.group(2))
        elif count:
            unrouted = int(count.group(1))
            section = None
        elif group and section and group.group(1) != "Group":
            value = float(group.group(2))
            slacks[section] = min(value, slacks.get(section, value))
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                raise Missing(f"{check} slack of corner {corner} is missing from {path}")
    if unrouted is None:
        raise Missing(f"unrouted net count is missing from {path}")
    return slacks, unrouted


def run_time(log_dir):
    """Wall time of every step of the flow, in seconds."""
    logs = sorted(log_dir.glob("*.log"))
    if not logs:
        raise Missing(f"no step logs in {log_dir}")
    total = 0.0
    for log in logs:
        for match in re.finditer(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)", log.read_text()):
            hours, minutes, seconds = match.groups()
            total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    work_home = Path(sys.argv[1])
    unit = sys.argv[2]
    log_dir = work_home / "logs" / "asap7" / unit / "base"
    report_dir = work_home / "reports" / "asap7" / unit / "base"
    failures = []

    try:
        finish_path = log_dir / "6_report.json"
        finish = read_json(finish_path)
        cells = figure(finish, "finish__design__instance__count__stdcell", finish_path)
        macros = figure(finish, "finish__design__instance__count__macros", finish_path)
        area = figure(finish, "finish__design__instance__area", finish_path)
        utilization = figure(finish, "finish__design__instance__utilization", finish_path)
        route_path = log_dir / "5_2_route.json"
        drc = figure(read_json(route_path), "detailedroute__route__drc_errors", route_path)
        slacks, unrouted = corner_figures(report_dir / "6_corners.rpt")
        seconds = run_time(log_dir)
    except (Missing, json.JSONDecodeError) as error:
        print(f"pnr {unit}: FAIL, {error}")
        return 1

    print(f"pnr {unit}: cells {cells} and {macros} macros")
    print(f"pnr {unit}: area {area:.1f} um2, utilization {100 * utilization:.1f}%")
    for corner in CORNERS:
        setup = slacks[(corner, "setup")]
        hold = slacks[(corner, "hold")]
        print(f"pnr {unit}: corner {corner} worst setup slack {setup:.1f} ps, hold {hold:.1f} ps")
        if setup < 0:
            failures.append(f"setup slack {setup:.1f} ps at {corner}")
        if hold < 0:
            failures.append(f"hold slack {hold:.1f} ps at {corner}")
    print(f"pnr {unit}: router DRC violations {drc}")
    print(f"pnr {unit}: unrouted nets {unrouted}")
    print(f"pnr {unit}: run time of the flow's steps {seconds / 60:.1f} min")
    if drc != 0:
        failures.append(f"{drc} DRC violations")
    if unrouted != 0:
        failures.append(f"{unrouted} unrouted nets")

    if failures:
        print(f"pnr {unit}: FAIL, " + ", ".join(failures))
        return 1
    print(f"pnr {unit}: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
