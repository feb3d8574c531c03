#!/usr/bin/env python3
"""Run the mutants of a table, dv/mutants/mutants.tsv unless --table names others.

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
import time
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


def test_order(rows):
    """Mutants with the longest named tests first, so that short ones fill the end of the run."""
    sys.path.insert(0, str(ROOT / "dv"))
    import regress

    tests = {t["name"]: t for t in regress.parse_list(ROOT / "dv" / "tests.list")}
    last = (len(regress.BUILD_ORDER), 0)
    return sorted(rows, key=lambda r: regress.build_rank(tests[r["test"]]) if r["test"] in tests
                  else last)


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

    # Run without the simulator's cache, which one test on a copy never reuses
    env["SIM_CACHE_OPT"] = ""
    start = time.time()
    proc = subprocess.Popen(
        [sys.executable, str(copy / "dv" / "regress.py"), "--list",
         str(ROOT / "dv" / "tests.list"), "--only", "^" + re.escape(row["test"]) + "$",
         "--out", str(copy / "build"), "-j", "1"],
        cwd=copy, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
    )
    output = proc.stdout.read()
    proc.stdout.close()

    # Reap the runner here to read the CPU time of its whole tree
    _, status, usage = os.wait4(proc.pid, 0)
    proc.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    row = dict(row, times=f"{time.time() - start:5.0f} s {cpu:5.0f} cpu-s")
    text = output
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
    parser.add_argument("--table", action="append",
                        help="a mutant table; give it again to run several tables in one pool")
    parser.add_argument("--check", action="store_true",
                        help="only check that every row's line reads its old text")
    parser.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()

    # Read each table with its own proofs and waivers
    rows = []
    waived = {}
    equivalent = {}
    for table in [Path(t) for t in args.table or [TABLE]]:
        rows += load(table)
        equivalent_file, waived_file = side_files(table)
        if waived_file.exists():
            waived.update({r["id"]: r["reason"] for r in load(waived_file)})
        if equivalent_file.exists():
            equivalent.update({r["id"]: r["proof"] for r in load(equivalent_file)})
    ids = [r["id"] for r in rows]
    if len(set(ids)) != len(ids):
        sys.exit("mutants: the tables share a mutant id")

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
    out = ROOT / "build" / "mutants"
    print(f"mutants: {len(rows)} to run on {args.jobs} jobs"
          " (deliberate test bugs, applied to copies)", flush=True)
    killed = survived = 0
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_one, r, out) for r in test_order(rows)]
        for job in concurrent.futures.as_completed(jobs):
            row, state, note = job.result()
            if state == "killed":
                killed += 1
            elif state == "survived" and row["id"] in equivalent:
                state = f"equivalent ({equivalent[row['id']]})"
            elif state == "survived" and row["id"] in waived:
                state = f"waived ({waived[row['id']]})"
            else:
                survived += 1
            times = row.get("times", "")
            print(f"  {row['id']} {row['unit']:12} {state:12} {row['test']:24} {times}  {note}",
                  flush=True)
    print(f"mutants: wall time {(time.time() - start) / 60:.1f} min")
    print(f"{killed} passed, {survived} failed")
    return 1 if survived else 0


if __name__ == "__main__":
    sys.exit(main())
