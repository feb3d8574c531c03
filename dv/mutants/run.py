#!/usr/bin/env python3
"""Run the mutants of a table, dv/mutants/mutants.tsv unless --table names another.

Each mutant is applied to a copy of the project and its named test is run on
that copy. A mutant is killed when the test fails, its cycle watchdog
included. A build error or a wall-clock time-out is no kill. Before any run,
every row's line must read the row's old text, so a table that has drifted from
the RTL fails the run (--check does only this).

The equivalence proofs and waivers of the default table are read from
equivalent.tsv and waived.tsv. Those of another table sit beside it, named after
it (dmc_mutants.tsv reads dmc_equivalent.tsv and dmc_waived.tsv).
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVED = ROOT / "dv" / "mutants" / "waived.tsv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.tsv"


def load(path):
    lines = path.read_text().splitlines()
    head = lines[0].split("\t")
    return [dict(zip(head, l.split("\t"))) for l in lines[1:] if l.strip()]


def side_files(table):
    """The equivalence and waiver files that go with a table."""
    if table.resolve() == TABLE.resolve():
        return EQUIVALENT, WAIVED
    stem = table.stem
    prefix = stem[: -len("mutants")] if stem.endswith("mutants") else stem + "_"
    return (table.with_name(prefix + "equivalent.tsv"),
            table.with_name(prefix + "waived.tsv"))


def mismatch(root, row):
    """Why a row's line does not read its old text in the file, or None when it does."""
    path = root / row["file"]
    if not path.exists():
        return f"{row['file']} is missing"
    lines = path.read_text().splitlines()
    number = int(row["line"])
    if number < 1 or number > len(lines):
        return f"{row['file']} has {len(lines)} lines, the row names line {number}"
    if lines[number - 1].strip() != row["old"]:
        found = [str(i + 1) for i, l in enumerate(lines) if l.strip() == row["old"]]
        where = "found at line " + ", ".join(found) if found else "not found in the file"
        return f"line {number} of {row['file']} does not read the old text ({where})"
    return None


def apply(copy, row):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index < 0 or index >= len(lines) or lines[index].strip() != row["old"]:
        return "line gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def run_one(row, out):
    copy = out / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for part in ("rtl", "dv"):
        shutil.copytree(ROOT / part, copy / part)
    problem = apply(copy, row)
    if problem:
        return row, "not applied", problem
    env = dict(os.environ)
    env["TEST_TIMEOUT"] = os.environ.get("MUTANT_TIMEOUT", "1800")
    proc = subprocess.run(
        [sys.executable, str(copy / "dv" / "regress.py"), "--list",
         str(ROOT / "dv" / "tests.list"), "--only", "^" + re.escape(row["test"]) + "$",
         "--out", str(copy / "build"), "-j", "2"],
        cwd=copy, env=env, capture_output=True, text=True,
    )
    text = proc.stdout + proc.stderr
    if "BUILD FAILED" in text:
        return row, "build error", "no kill"
    if "wall-clock time-out" in text:
        return row, "time-out", "no kill"
    if re.search(r"^\s*FAIL\s", text, re.M):
        return row, "killed", ""
    if re.search(r"^1 passed, 0 failed", text, re.M):
        return row, "survived", ""
    return row, "error", "test did not run: " + text.strip().splitlines()[-1][:80]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", default="", help="comma-separated units to run")
    parser.add_argument("--ids", default="", help="comma-separated mutant ids to run")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--check", action="store_true",
                        help="only check that every row's line reads its old text")
    parser.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()

    table = Path(args.table)
    rows = load(table)
    equivalent_file, waived_file = side_files(table)

    # Refuse a table whose rows no longer point at their lines
    problems = [(r["id"], mismatch(ROOT, r)) for r in rows]
    problems = [(id, text) for id, text in problems if text]
    for id, text in problems:
        print(f"  {id} table row out of date: {text}", flush=True)
    if problems:
        print(f"mutants: {len(problems)} of {len(rows)} table rows do not match the RTL")
        print(f"0 passed, {len(problems)} failed")
        return 1
    if args.check:
        print(f"mutants: all {len(rows)} table rows match the RTL")
        return 0

    # Refuse to run without the simulator's status file, which tells a build error from a kill
    if not os.environ.get("SIM_CMD") or not os.environ.get("SIM_STATUS_OPT"):
        sys.exit("SIM_CMD or SIM_STATUS_OPT is not set; run through make")
    if args.units:
        wanted = set(args.units.split(","))
        rows = [r for r in rows if r["unit"] in wanted]
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [r for r in rows if r["id"] in wanted]
    waived = {r["id"]: r["reason"] for r in load(waived_file)} if waived_file.exists() else {}
    equivalent = ({r["id"]: r["proof"] for r in load(equivalent_file)}
                  if equivalent_file.exists() else {})
    out = ROOT / "build" / "mutants"
    print(f"mutants: {len(rows)} to run (deliberate test bugs, applied to copies)", flush=True)
    killed = survived = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, state, note in pool.map(lambda r: run_one(r, out), rows):
            if state == "killed":
                killed += 1
            elif state == "survived" and row["id"] in equivalent:
                state = f"equivalent ({equivalent[row['id']]})"
            elif state == "survived" and row["id"] in waived:
                state = f"waived ({waived[row['id']]})"
            else:
                survived += 1
            print(f"  {row['id']} {row['unit']:12} {state:12} {row['test']} {note}", flush=True)
    print(f"{killed} passed, {survived} failed")
    return 1 if survived else 0


if __name__ == "__main__":
    sys.exit(main())
