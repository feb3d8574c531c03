#!/usr/bin/env python3
# Planted faults for the hazard proofs
"""Run each proof of a fault table on a copy of the RTL with one line changed.

Usage: plant_faults.py TABLE[:ROW,...] [TABLE[:ROW,...] ...]

A table has the tab-separated columns file, old, new and proof. The old line
must appear exactly once in the file (leading and trailing blanks ignored). The
proof is an .sby file beside the table, with an optional task after a colon.
A fault counts as caught only when the proof ends in FAIL. A pass, an error,
an undecided proof or a time-out (FAULT_TIMEOUT seconds, 600 unless set)
leaves it uncaught, and the script then exits 1. Rows are counted from 1, and
every row runs unless some are named.
"""

import csv
import os
import shutil
import subprocess
import sys
import tempfile
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
TIMEOUT = int(os.environ.get("FAULT_TIMEOUT", "600"))


def plant(path, old, new):
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    hits = [i for i, line in enumerate(lines) if line.strip() == old.strip()]
    if len(hits) != 1:
        raise ValueError(f"old line found {len(hits)} times in {path}")
    line = lines[hits[0]]
    indent = line[: len(line) - len(line.lstrip())]
    lines[hits[0]] = indent + new.strip()
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))


def failed_name(text):
    # Name an unlabelled assertion by its source line
    words = text.split()
    if "_witness_" in words[0] and len(words) > 2 and words[1] == "at":
        return words[2].split("-")[0]
    return words[0]


def run_fault(table_dir, row):
    work = tempfile.mkdtemp(prefix="fault_", dir=os.environ.get("TMPDIR", "/tmp"))
    try:
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
        shutil.copytree(os.path.join(ROOT, "dv", "formal"), os.path.join(work, "dv", "formal"))
        plant(os.path.join(work, row["file"]), row["old"], row["new"])
        sby, _, task = row["proof"].partition(":")
        proof_dir = os.path.join(work, os.path.relpath(table_dir, ROOT))
        command = ["sby", "-f", sby, "-d", os.path.join(work, "run")]
        if task:
            command.append(task)
        start = time.time()
        try:
            result = subprocess.run(command, cwd=proof_dir, capture_output=True, text=True,
                                    timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            return "timeout", time.time() - start, ""
        failed = [failed_name(line.split("failed assertion", 1)[1])
                  for line in result.stdout.splitlines() if "failed assertion" in line]
        status = {0: "pass", 2: "FAIL"}.get(result.returncode, f"rc {result.returncode}")
        return status, time.time() - start, ",".join(sorted(set(failed)))
    finally:
        shutil.rmtree(work, ignore_errors=True)


def main():
    if len(sys.argv) < 2:
        sys.exit(__doc__)
    os.environ.setdefault("TMPDIR", "/tmp")
    missed = 0
    for argument in sys.argv[1:]:
        table, _, chosen = argument.partition(":")
        table_dir = os.path.dirname(os.path.abspath(table))
        with open(table, encoding="utf-8", newline="") as handle:
            rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))
        wanted = {int(number) for number in chosen.split(",") if number}
        for number, row in enumerate(rows, 1):
            if wanted and number not in wanted:
                continue
            print(f"{os.path.basename(table_dir)} fault {number}: {row['file']} ({row['proof']})",
                  flush=True)
            try:
                status, seconds, failed = run_fault(table_dir, row)
            except ValueError as error:
                status, seconds, failed = f"not planted: {error}", 0.0, ""
            caught = status == "FAIL"
            missed += not caught
            verdict = "caught" if caught else "NOT caught"
            print(f"  {verdict}: proof {status} in {seconds:.0f} s {failed}", flush=True)
    print(f"{missed} faults not caught")
    sys.exit(1 if missed else 0)


if __name__ == "__main__":
    main()
