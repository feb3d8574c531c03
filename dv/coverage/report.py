#!/usr/bin/env python3
"""Line and branch coverage of the shipped RTL from merged Verilator data.

Reads a coverage data file written by verilator_coverage --write, keeps the
line and branch points of the cache's RTL (rtl/lnd_llc.f) less the RAM macro
models, drops the points of dv/coverage/exclusions, and prints the figures per
module and for the block.
Fails under the target, on an unreadable or empty file, on an unparsed record,
on a module file without a single point and on an exclusion that matches
nothing or was reached.
"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
RECORD = re.compile(r"^C '(.*)' (\d+)$")
EXCLUSION = re.compile(r"^(\S+)\s+(\d+)(?:-(\d+))?\s+(line|branch)\s+(\S.*)$")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def shipped_files():
    """The cache's RTL files, from its file list, less the RAM macro models. The DRAM
    controller's files join once its coverage run does."""
    def listed(name):
        return {
            line.strip()
            for line in (ROOT / "rtl" / name).read_text().splitlines()
            if line.strip() and not line.startswith("#")
        }

    return listed("lnd_llc.f") - listed("macros.f")


def relative(path):
    if path.startswith(str(ROOT) + "/"):
        return path[len(str(ROOT)) + 1 :]
    return path


def source_lines(text, fallback):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {fallback}


def read_points(path, shipped):
    """Merge the records of every instance into one point per source location."""
    try:
        text = path.read_text()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    lines = text.splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        fail(f"{path} is not a Verilator coverage data file")
    points = defaultdict(int)
    kinds = defaultdict(int)
    for number, line in enumerate(lines[1:], 2):
        match = RECORD.match(line)
        if not match:
            fail(f"{path}:{number}: unparsed record: {line[:80]}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            key, sep, value = item.partition("\x02")
            if not sep:
                fail(f"{path}:{number}: unparsed field {item!r}")
            fields[key] = value
        kind = fields.get("t", "")
        kinds[kind] += 1
        if kind not in ("line", "branch"):
            continue
        for key in ("f", "l", "n", "o"):
            if key not in fields:
                fail(f"{path}:{number}: {kind} point without field {key}")
        source = relative(fields["f"])
        if source not in shipped:
            continue
        spans = fields.get("S", "") if kind == "line" else ""
        point = (source, int(fields["l"]), int(fields["n"]), kind, fields["o"], spans)
        points[point] += int(match.group(2))
    print(f"coverage: read {len(lines) - 1} records from {path}")
    for kind in sorted(kinds):
        print(f"  {kinds[kind]:7} {kind or '(no type)'} records")
    if not points:
        fail(f"{path} holds no line or branch point of the shipped RTL")
    return points


def read_exclusions(path):
    rules = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = EXCLUSION.match(line)
        if not match:
            fail(f"{path}:{number}: expected FILE LINE[-LINE] line|branch REASON")
        source, low, high, kind, reason = match.groups()
        rules.append(
            dict(where=f"{path.name}:{number}", file=source, low=int(low),
                 high=int(high or low), kind=kind, reason=reason, hits=0, reached=0)
        )
    return rules


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data file")
    parser.add_argument("--exclusions", default=str(ROOT / "dv" / "coverage" / "exclusions"))
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and branches")
    parser.add_argument("--missed", help="write the points no test reached to this file")
    args = parser.parse_args()

    shipped = shipped_files()
    points = read_points(Path(args.data), shipped)
    rules = read_exclusions(Path(args.exclusions))

    # Drop excluded points
    kept = {}
    for point, count in points.items():
        source, line, _, kind, _, _ = point
        rule = next(
            (r for r in rules
             if r["file"] == source and r["kind"] == kind and r["low"] <= line <= r["high"]),
            None,
        )
        if rule is None:
            kept[point] = count
            continue
        rule["hits"] += 1
        if count:
            rule["reached"] += 1
    problems = []
    for rule in rules:
        if not rule["hits"]:
            problems.append(f"{rule['where']}: exclusion matches no {rule['kind']} point")
        if rule["reached"]:
            problems.append(f"{rule['where']}: excluded {rule['kind']} point was reached")
    print(f"coverage: {sum(r['hits'] for r in rules)} points excluded by {len(rules)} exclusions")

    # Count a source line as hit only when every line point on it was hit
    line_state = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    missed = []
    for point, count in sorted(kept.items()):
        source, line, column, kind, comment, spans = point
        if kind == "branch":
            branches[source][1] += 1
            branches[source][0] += bool(count)
        else:
            for number in source_lines(spans, line):
                line_state[source][number] = line_state[source].get(number, True) and bool(count)
        if not count:
            missed.append(f"{source}:{line}:{column} {kind} {comment}")

    # Print the figures
    rows = []
    for source in sorted(shipped):
        states = line_state.get(source, {})
        line_hit, line_total = sum(states.values()), len(states)
        branch_hit, branch_total = branches.get(source, (0, 0))
        if line_total or branch_total:
            rows.append((Path(source).stem, line_hit, line_total, branch_hit, branch_total))
    print(f"{'module':24} {'lines':>16} {'branches':>16}")

    def figure(hit, total):
        return f"{hit:5}/{total:<5} {100.0 * hit / total:5.1f}%" if total else f"{'-':>16}"

    for name, line_hit, line_total, branch_hit, branch_total in rows:
        print(f"{name:24} {figure(line_hit, line_total)} {figure(branch_hit, branch_total)}")
    line_hit = sum(r[1] for r in rows)
    line_total = sum(r[2] for r in rows)
    branch_hit = sum(r[3] for r in rows)
    branch_total = sum(r[4] for r in rows)
    print(f"{'block':24} {figure(line_hit, line_total)} {figure(branch_hit, branch_total)}")
    # A module without a single point was never built into a coverage model, unless it holds
    # only instances and continuous assignments, on which Verilator places no point
    for source in sorted(shipped):
        if source in line_state or source in branches:
            continue
        text = (ROOT / source).read_text()
        if not re.search(r"^\s*module\s", text, re.M):
            continue
        if re.search(r"\b(always|always_ff|always_comb|initial|function|task)\b", text):
            problems.append(f"no point in module file {source}")
        else:
            print(f"coverage: {source} holds only instances and assignments, so it has no point")

    if args.missed:
        Path(args.missed).write_text("".join(m + "\n" for m in missed))
        print(f"coverage: {len(missed)} points no test reached, listed in {args.missed}")
    if not line_total or not branch_total:
        problems.append("no line or no branch point left to measure")
    else:
        if 100.0 * line_hit / line_total < args.target:
            problems.append(f"lines under the target of {args.target:.0f}%")
        if 100.0 * branch_hit / branch_total < args.target:
            problems.append(f"branches under the target of {args.target:.0f}%")
    for problem in problems:
        print(f"coverage: {problem}")
    print(f"{int(not problems)} passed, {int(bool(problems))} failed")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
