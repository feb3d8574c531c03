#!/usr/bin/env python3
"""Split of the worst paths over each link between units.

Usage: link_split.py LOG

Reads the paths that tools/link_split.tcl reported and prints, for each link, the driver's
arrival at the unit border, the delay of block logic between the units, and the receiver's delay
from there to its flip-flop with setup, each the largest over the paths that cross the link.
Paths that return to the unit they left are printed by their three parts. Exits 1 if a link has
no path or the log is incomplete.
"""

import re
import sys

PERIOD = 2604.0
UNIT_OF_INSTANCE = {"u_xbar": "xbar", "u_part_ctrl": "ctrl", "u_maint": "ctrl", "u_stash": "ctrl"}
UNIT_OF_PREFIX = {"port": "port", "xbar": "xbar", "slice": "slice", "ctrl": "ctrl",
                  "maint": "ctrl", "stash": "ctrl"}
PATH_LINE = re.compile(r"\s+-?[\d.]+\s+(-?[\d.]+)\s+[v^]\s+\d+\s+\S+\s+\S+\s+(\S+) -> ")


def unit_of(pin):
    """Unit of the cell of a pin, or 'block' for the block's own logic and ports."""
    if "/" not in pin:
        return "block"
    top = pin.split("/")[0]
    if ".u_slice" in top:
        return "slice"
    if ".u_port" in top:
        return "port"
    return UNIT_OF_INSTANCE.get(top, "block")


def ends_of(link):
    """Driving unit and receiving units of a link, from its name."""
    if link == "ctrl_clear_done":
        return "slice", ("port", "ctrl")
    driver, receiver = link.split("_")[:2]
    return UNIT_OF_PREFIX[driver], (UNIT_OF_PREFIX[receiver],)


def read_paths(log):
    """Paths of each link: endpoint unit, slack and the (unit, arrival) of each cell."""
    links = {}
    current = None
    path = None
    for line in open(log):
        heading = re.match(r"link (\w+): (\d+) nets", line)
        endpoint = re.match(r"Endpoint (\S+), slack (\S+)", line)
        cell = PATH_LINE.match(line)
        if heading:
            current = links.setdefault(heading.group(1), [])
        elif endpoint and current is not None:
            path = {"end": unit_of(endpoint.group(1)), "slack": float(endpoint.group(2)), "cells": []}
            current.append(path)
        elif cell and path is not None:
            path["cells"].append((unit_of(cell.group(2)), float(cell.group(1))))
    return links


def parts(path):
    """Units in the order the path passes them, with the arrival at the end of each."""
    runs = []
    for unit, arrival in path["cells"] + [(path["end"], PERIOD - path["slack"])]:
        if runs and runs[-1][0] == unit:
            runs[-1][1] = arrival
        else:
            runs.append([unit, arrival])
    return runs


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    links = read_paths(sys.argv[1])
    failed = not links
    trips = {}
    print(f"{'link':28} {'units':14} {'paths':>5} {'cross':>5} {'driver':>7} {'block':>6} "
          f"{'receiver':>8} {'spare':>7}")
    for link, paths in links.items():
        driver, receivers = ends_of(link)
        for receiver in receivers:
            arrival = block = need = 0.0
            crossing = 0
            for path in paths:
                runs = parts(path)
                for index, (unit, time) in enumerate(runs[:-1]):
                    after = index + 1
                    while after < len(runs) - 1 and runs[after][0] == "block":
                        after += 1
                    if unit == driver and runs[after][0] == receiver:
                        settled = runs[after - 1][1]
                        arrival = max(arrival, time)
                        block = max(block, settled - time)
                        need = max(need, PERIOD - path["slack"] - settled)
                        crossing += 1
                        break
                units = [unit for unit, _ in runs if unit != "block"]
                if len(units) == 3 and units[0] == units[2] != units[1]:
                    trip = trips.setdefault(" > ".join(units), [0.0, 0.0, 0.0, PERIOD])
                    inner = [time for unit, time in runs if unit == units[1]][-1]
                    first = [time for unit, time in runs if unit == units[0]][0]
                    trip[0] = max(trip[0], first)
                    trip[1] = max(trip[1], inner - first)
                    trip[2] = max(trip[2], PERIOD - path["slack"] - inner)
                    trip[3] = min(trip[3], path["slack"])
            spare = PERIOD - arrival - block - need
            units = f"{driver}>{receiver}"
            if crossing:
                print(f"{link:28} {units:14} {len(paths):5} {crossing:5} {arrival:7.1f} {block:6.1f} "
                      f"{need:8.1f} {spare:7.1f}")
            else:
                worst = min((path["slack"] for path in paths), default=None)
                last = max((path["slack"] for path in paths), default=None)
                print(f"{link:28} {units:14} {len(paths):5}     0 no crossing path among the worst; "
                      f"slack {worst} to {last}")
                failed = failed or not paths
    print("Round trips (largest part delays and worst slack, ps)")
    for units, (first, inner, last, slack) in trips.items():
        print(f"  {units:22} {first:7.1f} {inner:7.1f} {last:7.1f}  slack {slack:.1f}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
