#!/usr/bin/env python3
"""Run the SymbiYosys proofs of dv/formal, or check that each planted fault fails its proof.

Every dv/formal/*/*.sby runs in its own work folder under build/formal. A proof counts only
when sby reports PASS; a failure, an engine error, an undecided result or a time-out fails
the run. With --faults, each row of dv/formal/faults.tsv is applied to a copy of rtl/ and
dv/formal/, and its proof must then report FAIL.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
FORMAL = ROOT / "dv" / "formal"
FAULTS = FORMAL / "faults.tsv"
DONE_LINE = re.compile(r"DONE \((\w+), rc=(\d+)\)")

# Proofs that run for minutes, longest first. Starting them ahead of the short ones keeps the run
# as short as its longest proof.
LONG_FIRST = ("slot/port.sby", "mshr/mshr.sby prove", "evict/evict.sby copy")


def proofs():
    return sorted(FORMAL.glob("*/*.sby"))


def tasks(sby):
    """Task names of a proof file, or [None] when it has no [tasks] section."""
    names = []
    section = None
    for line in sby.read_text().splitlines():
        text = line.split("#", 1)[0].strip()
        if text.startswith("[") and text.endswith("]"):
            section = text[1:-1].strip()
        elif section == "tasks" and text:
            names.append(text.split()[0].rstrip(":"))
    return names or [None]


def known_failure(sby):
    """A proof marked '# expect: FAIL' holds a counterexample kept for the known-issues list."""
    return "# expect: FAIL" in sby.read_text().splitlines()


def run_sby(sby, work, timeout, task=None):
    """Run one proof, or one task of it, and return its status word and the seconds it took."""
    if work.exists():
        shutil.rmtree(work)
    work.parent.mkdir(parents=True, exist_ok=True)
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.monotonic()
    # Run in a session of its own, so that a time-out ends the solvers too
    proc = subprocess.Popen(
        ["sby", "-f", "-d", str(work), sby.name] + ([task] if task else []),
        cwd=sby.parent, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
        start_new_session=True,
    )
    try:
        log, _ = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        end_session(proc.pid)
        proc.communicate()
        return "TIMEOUT", time.monotonic() - start
    seconds = time.monotonic() - start
    work.mkdir(parents=True, exist_ok=True)
    (work.parent / (work.name + ".log")).write_text(log)
    found = [status for status, _ in DONE_LINE.findall(log)]
    if not found:
        return "ERROR", seconds
    bad = [status for status in found if status != "PASS"]
    if bad:
        return bad[0], seconds
    return ("PASS" if proc.returncode == 0 else "ERROR"), seconds


def end_session(sid):
    """Kill every process of the session that sby leads; its solvers have groups of their own."""
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[3]) == sid:
            try:
                os.kill(int(stat.parent.name), signal.SIGKILL)
            except OSError:
                pass


def label(sby, task):
    name = str(sby.relative_to(FORMAL))
    return f"{name} {task}" if task else name


def load_faults():
    lines = FAULTS.read_text().splitlines()
    head = lines[0].split("\t")
    return [dict(zip(head, l.split("\t"))) for l in lines[1:] if l.strip()]


def apply(copy, row):
    """Replace the old line nearest the given line number; None when applied."""
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    hits = [i for i, l in enumerate(lines) if l.strip() == row["old"]]
    if not hits:
        return "line gone"
    index = min(hits, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def run_fault(row, out, timeout):
    copy = out / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    (copy / "dv").mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    shutil.copytree(FORMAL, copy / "dv" / "formal")
    problem = apply(copy, row)
    if problem:
        return row, "NOT APPLIED", 0.0
    sby = copy / "dv" / "formal" / row["proof"]
    status, seconds = run_sby(sby, copy / "work", timeout)
    return row, status, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=int(os.environ.get("JOBS", "2")))
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("FORMAL_TIMEOUT", "1800")))
    parser.add_argument("--only", default="", help="regular expression on the proof name")
    parser.add_argument("--faults", action="store_true", help="check the planted faults")
    parser.add_argument("--out", default=str(ROOT / "build" / "formal"))
    args = parser.parse_args()
    out = Path(args.out)
    passed = failed = known = 0

    if shutil.which("sby") is None:
        print("formal: sby not found")
        print("0 passed, 1 failed")
        return 1

    if args.faults:
        rows = [r for r in load_faults() if re.search(args.only, r["proof"])]
        print(f"formal: applying {len(rows)} planted faults, {args.jobs} at a time", flush=True)
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            jobs = [pool.submit(run_fault, r, out / "faults", args.timeout) for r in rows]
            for job in concurrent.futures.as_completed(jobs):
                row, status, seconds = job.result()
                caught = status == "FAIL"
                passed += caught
                failed += not caught
                verdict = "caught" if caught else "missed"
                print(f"{row['id']:6s} {row['proof']:32s} {status:12s} {seconds:6.1f} s  {verdict}",
                      flush=True)
    else:
        items = [(p, t) for p in proofs() for t in tasks(p)]
        items = [(p, t) for p, t in items if re.search(args.only, label(p, t))]
        items.sort(key=lambda item: LONG_FIRST.index(label(*item)) if label(*item) in LONG_FIRST
                   else len(LONG_FIRST))
        if not items:
            print("formal: no proof found")
            print("0 passed, 1 failed")
            return 1
        print(f"formal: running {len(items)} proofs, {args.jobs} at a time", flush=True)
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            jobs = {}
            for sby, task in items:
                work = out / sby.parent.name / (sby.stem + (f"_{task}" if task else ""))
                jobs[pool.submit(run_sby, sby, work, args.timeout, task)] = (sby, task)
            for job in concurrent.futures.as_completed(jobs):
                sby, task = jobs[job]
                status, seconds = job.result()
                shown = status
                if known_failure(sby):
                    known += 1
                    shown = "KNOWN-FAIL" if status == "FAIL" else f"KNOWN-FAIL NOW {status}"
                    failed += status not in ("FAIL", "PASS")
                else:
                    passed += status == "PASS"
                    failed += status != "PASS"
                print(f"{label(sby, task):40s} {shown:10s} {seconds:6.1f} s", flush=True)

    if known:
        print(f"{known} proofs in the known-issues list ran and are not counted below")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
