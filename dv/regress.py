#!/usr/bin/env python3
"""Regression runner for the Lindy-LLC testbenches.

Reads dv/tests.list and runs its tests under one tool: the simulator
(--tool sim, the default) or Verilator (--tool vlt), which builds each model
once and can instrument it for coverage. Ends with the summary line.
"""

import argparse
import collections
import concurrent.futures
import hashlib
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PASS_LINE = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed", re.M)
LOG_HEAD = 64 << 20
LOG_TAIL = 4 << 20

# Models whose build alone outlasts every unit model together
LARGE_TOPS = ("tb_top", "tb_slice", "tb_bfm_loop", "tb_dmc", "tb_sys")

# Testbenches by measured coverage build time, longest first. Starting the long builds first keeps
# every job busy to the end, because the short unit builds then fill the gaps. The simulator's
# tests follow the same order, because the large testbenches also run longest there.
BUILD_ORDER = (
    "tb_top",
    "tb_slice",
    "tb_bfm_loop",
    "tb_sys",
    "tb_dmc",
    "tb_xbar",
    "lnd_maint_walk_tb",
    "lnd_maint_tb",
    "lnd_mshr_replay_tb",
    "lnd_stash_tb",
    "tb_port",
    "lnd_evict_tb",
    "tb_ref_model",
    "tb_part_ctrl",
    "lnd_data_array_tb",
    "tb_part_count",
    "lnd_secded_tb",
    "tb_dmc_dispatch",
    "tb_dmc_queue",
    "tb_dmc_sched",
    "tb_dmc_dfi",
    "tb_dmc_seq",
    "tb_dmc_cdc",
    "tb_lpddr4_model",
)

# Coverage is measured on rtl/ only, so the testbench sources are built uninstrumented
COVERAGE_CONFIG = ROOT / "dv" / "coverage" / "verilator.vlt"

# C++ optimization of the Verilator models, chosen by measured build and run time
OPT_FAST = "-O1"
OPT_SLOW = "-O0"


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


def build_rank(test):
    """Sort key of a model's build: its testbench's place in BUILD_ORDER, larger sizes first."""
    top = test["top"]
    rank = BUILD_ORDER.index(top) if top in BUILD_ORDER else len(BUILD_ORDER)
    sets = 0
    for param in test["params"]:
        name, _, value = param.partition("=")
        if name == "SetsPerSlice" and value.isdigit():
            sets = int(value)
    return rank, -sets


def build_key(test):
    text = "|".join([test["filelist"], test["top"]] + test["params"])
    return test["top"] + "_" + hashlib.sha1(text.encode()).hexdigest()[:10]


def copy_output(pipe, handle):
    """Copy a run's output into its log, keeping its start and its end only, because a faulty
    design can make a test print error messages until its watchdog, gigabytes of them."""
    kept = 0
    tail = collections.deque()
    tail_size = 0
    dropped = 0
    for chunk in iter(lambda: pipe.read(1 << 16), b""):
        if kept < LOG_HEAD:
            handle.write(chunk)
            kept += len(chunk)
            continue
        tail.append(chunk)
        tail_size += len(chunk)
        while tail_size - len(tail[0]) >= LOG_TAIL:
            tail_size -= len(tail[0])
            dropped += len(tail.popleft())
    if dropped:
        handle.write(f"\n[regress: {dropped} bytes of output left out here]\n".encode())
    for chunk in tail:
        handle.write(chunk)


def log_end(path):
    """The last part of a log, which holds its summary line."""
    with open(path, "rb") as handle:
        handle.seek(0, os.SEEK_END)
        handle.seek(max(0, handle.tell() - LOG_TAIL))
        return handle.read().decode(errors="replace")


def run(cmd, log, timeout, cwd=ROOT):
    """Run a command into its log; return the exit code, wall seconds and CPU seconds."""
    start = time.time()
    with open(log, "wb") as handle:
        handle.write(("$ " + " ".join(shlex.quote(c) for c in cmd) + "\n").encode())
        handle.flush()
        proc = subprocess.Popen(
            cmd, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        copier = threading.Thread(target=copy_output, args=(proc.stdout, handle))
        copier.start()
        expired = threading.Event()

        # End the whole group, because a build's compilers outlive the wrapper they run under
        def expire():
            expired.set()
            os.killpg(proc.pid, signal.SIGKILL)

        # Reap the child here, not in Popen, to read its CPU time
        timer = threading.Timer(timeout, expire)
        timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        timer.cancel()
        proc.returncode = os.waitstatus_to_exitcode(status)
        copier.join()
        proc.stdout.close()
    code = "timeout" if expired.is_set() else proc.returncode
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


def verilator_build(key, test, out_dir, jobs, coverage):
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
        "-MAKEFLAGS",
        f"OPT_FAST={OPT_FAST} OPT_SLOW={OPT_SLOW} OPT_GLOBAL={OPT_SLOW}",
        "--Mdir",
        str(build_dir),
        "-o",
        "Vtb",
        "--top-module",
        test["top"],
        "-f",
        test["filelist"],
    ]
    if coverage:
        cmd += ["--coverage-line", "--coverage-user", str(COVERAGE_CONFIG)]
    cmd += [f"-G{p}" for p in test["params"]]
    code, secs, cpu = run(cmd, build_dir / "build.log", int(os.environ.get("BUILD_TIMEOUT", "3600")))
    return code, secs, cpu, build_dir


def run_test(test, out_dir, build_dir, sim_cmd, coverage=False):
    log = out_dir / "logs" / f"{test['name']}.log"
    seed = test["seed"]
    if test["tool"] == "vlt":
        if build_dir is None:
            return test, "fail", (0.0, 0.0), "Verilator build failed"
        cmd = [str(build_dir / "Vtb"), f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
        if coverage:
            data = out_dir / "coverage" / f"{test['name']}.dat"
            data.unlink(missing_ok=True)
            cmd.append(f"+verilator+coverage+file+{data}")
        cmd += [f"+seed={seed}"] + test["plusargs"]
    else:
        cmd = shlex.split(sim_cmd) + ["-f", test["filelist"], "--top", test["top"]]
        cmd += shlex.split(os.environ.get("SIM_SEED_OPT", "--seed")) + [seed]
        param_opt = os.environ.get("SIM_PARAM_OPT", "-G")
        for param in test["params"]:
            cmd += [param_opt, param] if param_opt.endswith(" ") else [param_opt + param]
        if "+random_init" in test["plusargs"]:
            random_init = os.environ.get("SIM_RANDOM_INIT_OPT", "")
            if not random_init:
                return test, "fail", (0.0, 0.0), "SIM_RANDOM_INIT_OPT is not set"
            cmd += shlex.split(random_init)
        cache_opt = os.environ.get("SIM_CACHE_OPT", "")
        if cache_opt:
            cmd += shlex.split(cache_opt) + [str(out_dir / "sim_cache")]
        status = log.with_suffix(".status")
        status.unlink(missing_ok=True)
        status_opt = os.environ.get("SIM_STATUS_OPT", "")
        if status_opt:
            cmd += shlex.split(status_opt) + [str(status)]
        cmd += [f"+seed={seed}"] + test["plusargs"]
    code, secs, cpu = run(cmd, log, int(os.environ.get("TEST_TIMEOUT", "1800")))
    times = (secs, cpu)
    text = log_end(log)
    counts = PASS_LINE.findall(text)
    if code == "timeout":
        return test, "fail", times, "wall-clock time-out"

    # Tell a source the simulator refused from a failed run, because a mutant that does not
    # compile is no kill
    if test["tool"] == "sim" and status_opt:
        refused = os.environ.get("SIM_REFUSED_WORD", "refused")
        words = status.read_text().split() if status.exists() else []
        if not words:
            return test, "fail", times, "BUILD FAILED (no simulator status)"
        if words[0] == refused:
            return test, "fail", times, "BUILD FAILED (the simulator refused the source)"
    if code != 0:
        return test, "fail", times, f"exit code {code}"
    if not counts:
        return test, "fail", times, "no summary line"
    passed, failed = (int(x) for x in counts[-1])
    if failed or not passed:
        return test, "fail", times, f"{passed} passed, {failed} failed"
    if coverage and test["tool"] == "vlt" and not data.exists():
        return test, "fail", times, "no coverage data written"
    return test, "pass", times, f"{passed} checks passed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default=str(ROOT / "dv" / "tests.list"))
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--tool", choices=("sim", "vlt"), default="sim")
    parser.add_argument("--coverage", action="store_true", help="instrument the Verilator models")
    parser.add_argument("--out", default=str(ROOT / "build" / "regress"))
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()

    sim_cmd = os.environ.get("SIM_CMD")
    if args.tool == "sim" and not sim_cmd:
        sys.exit("SIM_CMD is not set; run through make")
    if args.coverage and args.tool != "vlt":
        sys.exit("--coverage needs --tool vlt")
    out_dir = Path(args.out)
    (out_dir / "logs").mkdir(parents=True, exist_ok=True)
    if args.coverage:
        (out_dir / "coverage").mkdir(exist_ok=True)
    tests = [
        t
        for t in parse_list(Path(args.list))
        if t["tool"] == args.tool and re.search(args.only, t["name"])
    ]
    if not tests:
        sys.exit("no test selected")
    start = time.time()
    results = []
    lock = threading.Lock()

    def report(future):
        test, state, times, note = future.result()
        shown = state.upper()
        if test["expect"] == "known":
            shown = "KNOWN-FAIL" if state == "fail" else "KNOWN-FAIL NOW PASSES"
        with lock:
            print(f"  {shown:10} {test['name']:34} {times[0]:6.0f} s {times[1]:6.0f} cpu-s  {note}",
                  flush=True)
            results.append((test, state, times[1]))

    # Run everything on one pool, each model's tests as soon as the model is built
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        if args.tool == "sim":
            print(f"running {len(tests)} tests in the simulator on {args.jobs} jobs", flush=True)

            # Start the large testbenches' tests first, so that short unit tests fill the end
            for test in sorted(tests, key=build_rank):
                futures.append(pool.submit(run_test, test, out_dir, None, sim_cmd))
                futures[-1].add_done_callback(report)
        else:
            groups = {}
            for test in tests:
                groups.setdefault(build_key(test), []).append(test)
            order = sorted(groups, key=lambda k: build_rank(groups[k][0]))
            print(
                f"building {len(groups)} Verilator models for {len(tests)} tests"
                f" on {args.jobs} jobs{' with coverage' if args.coverage else ''}",
                flush=True,
            )
            # Keep at most one build per job in flight, so that a built model's tests queue
            # ahead of the builds still waiting
            pending = list(order)
            builds = {}
            build_cpu = 0.0
            while pending or builds:
                while pending and len(builds) < args.jobs:
                    key = pending.pop(0)
                    first = groups[key][0]
                    jobs = args.jobs if first["top"] in LARGE_TOPS else 1
                    future = pool.submit(verilator_build, key, first, out_dir, jobs, args.coverage)
                    builds[future] = key
                done, _ = concurrent.futures.wait(
                    builds, return_when=concurrent.futures.FIRST_COMPLETED
                )
                for future in done:
                    key = builds.pop(future)
                    code, secs, cpu, build_dir = future.result()
                    build_cpu += cpu
                    state = "built" if code == 0 else f"BUILD FAILED ({code})"
                    print(f"  {key}: {state} in {secs:.0f} s, {cpu:.0f} cpu-s", flush=True)
                    if code != 0:
                        print(f"    see {build_dir / 'build.log'}", flush=True)
                        build_dir = None
                    for test in groups[key]:
                        futures.append(
                            pool.submit(run_test, test, out_dir, build_dir, sim_cmd, args.coverage)
                        )
                        futures[-1].add_done_callback(report)
        concurrent.futures.wait(futures)
    for future in futures:
        future.result()
    if len(results) != len(tests):
        sys.exit(f"{len(tests) - len(results)} tests gave no result")

    passed = sum(1 for t, s, _ in results if s == "pass" and t["expect"] == "pass")
    failed = sum(1 for t, s, _ in results if s == "fail" and t["expect"] == "pass")
    known = sum(1 for t, _, _ in results if t["expect"] == "known")
    run_cpu = sum(c for _, _, c in results)
    if args.tool == "vlt":
        print(f"Verilator builds took {build_cpu / 60:.1f} cpu-min")
    print(f"tests took {run_cpu / 60:.1f} cpu-min; wall time {(time.time() - start) / 60:.1f} min")
    if known:
        print(f"{known} tests in the known-issues list ran and are not counted below")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
