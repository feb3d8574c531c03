#!/usr/bin/env python3
# Cover point check
"""Check the test plan's cover points in a merged Verilator coverage data file.

Usage: check_points.py COVERAGE_DAT [POINTS_TSV]
"""

import re
import sys
from pathlib import Path

POINTS_DEFAULT = Path(__file__).resolve().parent / "cover_points.tsv"
HEADER = "# SystemC::Coverage-3"
# A key may hold quotes, so the match runs to the last one
ENTRY = re.compile(r"^C '(?P<key>.*)' (?P<count>\d+)$")


def fail(message):
    print(f"check_points: {message}")
    print("0 passed, 1 failed")
    sys.exit(1)


def parse_key(key, line_no):
    # A key is a run of fields, each \x01 name \x02 value
    if not key.startswith("\x01"):
        fail(f"line {line_no}: key does not start with a field")
    fields = {}
    for item in key[1:].split("\x01"):
        name, sep, value = item.partition("\x02")
        if not sep or not name:
            fail(f"line {line_no}: field without a name or value: {item!r}")
        fields[name] = value
    return fields


def read_data(path):
    try:
        text = Path(path).read_text()
    except (OSError, UnicodeDecodeError) as err:
        fail(f"cannot read {path}: {err}")
    lines = text.splitlines()
    if not lines or lines[0] != HEADER:
        fail(f"{path}: first line is not {HEADER!r}")
    bins = {}
    entries = 0
    for line_no, line in enumerate(lines[1:], start=2):
        match = ENTRY.match(line)
        if not match:
            fail(f"{path} line {line_no}: cannot parse {line[:80]!r}")
        fields = parse_key(match.group("key"), line_no)
        entries += 1
        if fields.get("t") != "covergroup":
            continue
        if "h" not in fields:
            fail(f"{path} line {line_no}: covergroup entry without a bin name")
        bins[fields["h"]] = bins.get(fields["h"], 0) + int(match.group("count"))
    return bins, entries


def read_points(path):
    try:
        text = Path(path).read_text()
    except (OSError, UnicodeDecodeError) as err:
        fail(f"cannot read {path}: {err}")
    points = []
    for line_no, line in enumerate(text.splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        cols = line.split("\t")
        if len(cols) != 2 or not cols[0] or not cols[1]:
            fail(f"{path} line {line_no}: expected a bin name and a description")
        points.append((cols[0], cols[1]))
    if not points:
        fail(f"{path}: no cover points listed")
    return points


def main():
    if len(sys.argv) not in (2, 3):
        fail("usage: check_points.py COVERAGE_DAT [POINTS_TSV]")
    points_path = sys.argv[2] if len(sys.argv) == 3 else POINTS_DEFAULT

    # Read the coverage data and the required points
    bins, entries = read_data(sys.argv[1])
    points = read_points(points_path)
    print(f"check_points: {entries} entries, {len(bins)} covergroup bins in {sys.argv[1]}")
    if not bins:
        fail("no covergroup bins in the data; build with --coverage-user")

    # Report each point
    passed = 0
    failed = 0
    for name, description in points:
        if name not in bins:
            status = "absent"
            count = "-"
            failed += 1
        elif bins[name] == 0:
            status = "missed"
            count = "0"
            failed += 1
        else:
            status = "hit"
            count = str(bins[name])
            passed += 1
        print(f"{status:7} {count:>9}  {name}  ({description})")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
