#!/usr/bin/env python3
"""Regression runner for the Lindy-LLC testbenches.

Reads dv/tests.list, builds each Verilator model once, runs every test under
the simulator and Verilator in parallel, and ends with the summary line.
"""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PASS_LINE = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed", re.M)


def parse_list(path):
    tests = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) != 8:
            sys.exit(f"{path}:{number}: expected 8 fields, got {len(fields)}")
        name, tools, filelist, top, params, plusargs, seed, expect = fields
        if tools not in ("sim", "vlt", "both"):
            sys.exit(f"{path}:{number}: tool must be sim, vlt or both")
        if expect not in ("pass", "known"):
            sys.exit(f"{path}:{number}: expect must be pass or known")
        param_list = [] if params == "-" else params.split(",")
        plus_list = [] if plusargs == "-" else plusargs.split(",")
        for tool in (("sim", "vlt") if tools == "both" else (tools,)):
            tests.append(
                dict(
                    name=f"{name}.{tool}",
                    tool=tool,
                    filelist=filelist,
                    top=top,
                    params=param_list,
                    plusargs=plus_list,
                    seed=seed,
                    expect=expect,
                )
            )
    return tests


def build_key(test):
    text = "|".join([test["filelist"], test["top"]] + test["params"])
    return test["top"] + "_" + hashlib.sha1(text.encode()).hexdigest()[:10]


def run(cmd, log, timeout, cwd=ROOT):
    start = time.time()
    with open(log, "w") as handle:
        handle.write("$ " + " ".join(shlex.quote(c) for c in cmd) + "\n")
        handle.flush()
        try:
            proc = subprocess.run(
                cmd,
                cwd=cwd,
                stdout=handle,
                stderr=subprocess.STDOUT,
                timeout=timeout,
            )
            code = proc.returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    return code, time.time() - start


def verilator_build(key, test, out_dir, jobs):
    build_dir = out_dir / "vlt" / key
    build_dir.mkdir(parents=True, exist_ok=True)
    cmd = [
        "verilator",
        "--binary",
        "--timing",
        "--assert",
        "-O2",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "--x-assign",
        "unique",
        "--x-initial",
        "unique",
        "--output-split-cfuncs",
        "2000",
        "-j",
        str(jobs),
        "--Mdir",
        str(build_dir),
        "-o",
        "Vtb",
        "--top-module",
        test["top"],
        "-f",
        test["filelist"],
    ]
    cmd += [f"-G{p}" for p in test["params"]]
    code, secs = run(cmd, build_dir / "build.log", 2400)
    return code, secs, build_dir


def run_test(test, out_dir, build_dirs, sim_cmd):
    log = out_dir / "logs" / f"{test['name']}.log"
    seed = test["seed"]
    if test["tool"] == "vlt":
        build_dir = build_dirs.get(build_key(test))
        if build_dir is None:
            return test, "fail", 0.0, "Verilator build failed"
        cmd = [str(build_dir / "Vtb"), f"+verilator+seed+{seed}"]
        cmd += ["+verilator+rand+reset+2", f"+seed={seed}"] + test["plusargs"]
    else:
        cmd = shlex.split(sim_cmd) + ["-f", test["filelist"], "--top", test["top"]]
        cmd += shlex.split(os.environ.get("SIM_SEED_OPT", "--seed")) + [seed]
        param_opt = os.environ.get("SIM_PARAM_OPT", "-G")
        for param in test["params"]:
            cmd += [param_opt, param] if param_opt.endswith(" ") else [param_opt + param]
        if "+random_init" in test["plusargs"]:
            cmd += shlex.split(os.environ.get("SIM_RANDOM_INIT_OPT", ""))
        cmd += [f"+seed={seed}"] + test["plusargs"]
    code, secs = run(cmd, log, int(os.environ.get("TEST_TIMEOUT", "900")))
    text = log.read_text(errors="replace")
    counts = PASS_LINE.findall(text)
    if code == "timeout":
        return test, "fail", secs, "wall-clock time-out"
    if code != 0:
        return test, "fail", secs, f"exit code {code}"
    if not counts:
        return test, "fail", secs, "no summary line"
    passed, failed = (int(x) for x in counts[-1])
    if failed or not passed:
        return test, "fail", secs, f"{passed} passed, {failed} failed"
    return test, "pass", secs, f"{passed} checks passed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default=str(ROOT / "dv" / "tests.list"))
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--out", default=str(ROOT / "build" / "regress"))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()

    sim_cmd = os.environ.get("SIM_CMD")
    if not sim_cmd:
        sys.exit("SIM_CMD is not set; run through make")
    out_dir = Path(args.out)
    (out_dir / "logs").mkdir(parents=True, exist_ok=True)
    tests = [t for t in parse_list(Path(args.list)) if re.search(args.only, t["name"])]
    if not tests:
        sys.exit("no test selected")

    # Build each Verilator model once
    groups = {}
    for test in tests:
        if test["tool"] == "vlt":
            groups.setdefault(build_key(test), test)
    build_dirs = {}
    print(f"building {len(groups)} Verilator models", flush=True)

    # Build the top-level models first, sharing every job between them, because one of them
    # alone takes longer than all the unit models; then build the rest side by side
    large = {k: t for k, t in groups.items() if t["top"] == "tb_top"}
    small = {k: t for k, t in groups.items() if k not in large}
    for batch in (large, small):
        if not batch:
            continue
        per_build = max(1, args.jobs // len(batch))
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = {
                pool.submit(verilator_build, key, test, out_dir, per_build): key
                for key, test in batch.items()
            }
            for future in concurrent.futures.as_completed(futures):
                key = futures[future]
                code, secs, build_dir = future.result()
                state = "built" if code == 0 else f"BUILD FAILED ({code})"
                print(f"  {key}: {state} in {secs:.0f} s", flush=True)
                if code == 0:
                    build_dirs[key] = build_dir
                else:
                    print(f"    see {build_dir / 'build.log'}", flush=True)

    # Run the tests
    print(f"running {len(tests)} tests on {args.jobs} jobs", flush=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_test, t, out_dir, build_dirs, sim_cmd) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            test, state, secs, note = future.result()
            shown = state.upper()
            if test["expect"] == "known":
                shown = "KNOWN-FAIL" if state == "fail" else "KNOWN-FAIL NOW PASSES"
            print(f"  {shown:10} {test['name']:40} {secs:6.0f} s  {note}", flush=True)
            results.append((test, state))

    passed = sum(1 for t, s in results if s == "pass" and t["expect"] == "pass")
    failed = sum(1 for t, s in results if s == "fail" and t["expect"] == "pass")
    known = sum(1 for t, s in results if t["expect"] == "known")
    if known:
        print(f"{known} tests in the known-issues list ran and are not counted below")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
