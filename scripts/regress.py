#!/usr/bin/env python3
"""Build and run the unit and top-level tests with Verilator."""

import argparse
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import time
import zlib

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wall",
    "--timescale", "1ns/1ps",
    "--x-assign", "unique", "--x-initial", "unique",
    "-CFLAGS", "-O1",
]
WAIVERS = "rtl/tce_lint.vlt"
# Wall-clock limits: the default top level with the 14 solver lanes took up to
# 17 minutes to build on a loaded machine, and the longest runs over ten
# minutes
BUILD_TIMEOUT = int(os.environ.get("TCE_BUILD_TIMEOUT", "2400"))
RUN_TIMEOUT = int(os.environ.get("TCE_RUN_TIMEOUT", "1200"))
DURATIONS = {}


def find_tests(tree):
    """Return (test name, folder, top module) for every test folder."""
    tests = []
    for tb_list in sorted((tree / "dv" / "unit").glob("*/tb.f")):
        name = tb_list.parent.name
        tests.append((name, tb_list.parent, f"tb_{name}"))
    for tb_list in sorted((tree / "dv").glob("top*/tb.f")):
        tests.append((tb_list.parent.name, tb_list.parent, "tb_top"))
    return tests


def read_runs(name, folder):
    """Return (run name, plusargs) for each run of a test folder."""
    runs_file = folder / "runs.txt"
    if not runs_file.exists():
        return [(name, [])]
    runs = []
    for line in runs_file.read_text().splitlines():
        fields = line.split("#", 1)[0].split()
        if fields:
            runs.append((fields[0], fields[1:]))
    return runs


def read_known(tree):
    """Return {run name: reason} from dv/known_failures.txt."""
    known = {}
    path = tree / "dv" / "known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            entry, _, reason = line.partition("#")
            if entry.strip():
                known[entry.strip()] = reason.strip()
    return known


def build(tree, name, folder, top, build_root, jobs, extra_flags=()):
    """Build one test, return (ok, log path)."""
    out = build_root / name
    out.mkdir(parents=True, exist_ok=True)
    log = out / "build.log"
    command = ["verilator", *VERILATOR_FLAGS, *extra_flags, "-j", str(jobs), "--Mdir", str(out / "obj"),
               "--top-module", top, WAIVERS, "-f", str(folder.relative_to(tree) / "tb.f")]
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=BUILD_TIMEOUT, check=False)
            ok = result.returncode == 0
        except subprocess.TimeoutExpired:
            ok = False
    return ok and (out / "obj" / f"V{top}").exists(), log


def run(tree, name, top, run_name, plusargs, build_root, timeout=RUN_TIMEOUT):
    """Run one test run, return 'pass', 'fail' or 'timeout' and the log path."""
    start = time.monotonic()
    out = build_root / name
    log = out / f"{run_name}.log"
    seed = zlib.crc32(run_name.encode()) % 1000000 + 1
    command = [str(out / "obj" / f"V{top}"), "+verilator+rand+reset+2",
               f"+verilator+seed+{seed}", *plusargs]
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return "timeout", log
    DURATIONS[run_name] = time.monotonic() - start
    lines = log.read_text(errors="replace").splitlines()
    passed = any(line.startswith("PASS") for line in lines)
    failed = any(line.startswith("FAIL") for line in lines)
    return ("pass" if result.returncode == 0 and passed and not failed else "fail"), log


def read_results(path):
    """Return {run name: (status, seconds)} from the results file that main() writes."""
    results = {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split("\t")
            if len(fields) == 3:
                results[fields[0]] = (fields[1], float(fields[2]))
    return results


def run_tests(tree, build_root, only=None, parallel=4, quiet=False, jobs=None, extra_flags=(),
              timeout=RUN_TIMEOUT):
    """Build and run tests, return {run name: status}."""
    tests = find_tests(tree)
    plan = []
    for name, folder, top in tests:
        runs = [r for r in read_runs(name, folder) if only is None or r[0] in only]
        if runs:
            plan.append((name, folder, top, runs))
    if only is not None:
        missing = set(only) - {r[0] for _, _, _, runs in plan for r in runs}
        for run_name in sorted(missing):
            print(f"FAIL {run_name} (no such run)", flush=True)
    results = {run_name: "fail" for run_name in (only or [])}
    if jobs is None:
        jobs = min(4, max(1, 8 // max(1, min(parallel, len(plan) or 1))))
    with concurrent.futures.ThreadPoolExecutor(max_workers=parallel) as pool:
        builds = {pool.submit(build, tree, name, folder, top, build_root, jobs, extra_flags):
                  (name, top, runs)
                  for name, folder, top, runs in plan}
        pending = {}
        for future in concurrent.futures.as_completed(builds):
            name, top, runs = builds[future]
            ok, log = future.result()
            if not quiet:
                print(f"built {name}" if ok else f"build failed: {name} (see {log})", flush=True)
            for run_name, plusargs in runs:
                if ok:
                    pending[pool.submit(run, tree, name, top, run_name, plusargs,
                                        build_root, timeout)] = run_name
                else:
                    results[run_name] = "nobuild"
                    if not quiet:
                        print(f"FAIL {run_name} (build failed)", flush=True)
        for future in concurrent.futures.as_completed(list(pending)):
            run_name = pending[future]
            status, log = future.result()
            results[run_name] = status
            if not quiet:
                label = {"pass": "PASS", "fail": "FAIL", "timeout": "FAIL"}[status]
                detail = " (time-out)" if status == "timeout" else ""
                print(f"{label} {run_name}{detail}  {log.relative_to(tree)}" if label == "FAIL"
                      else f"PASS {run_name}", flush=True)
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tree", default=".", help="repository root")
    parser.add_argument("--build", default="build", help="build folder")
    parser.add_argument("--parallel", type=int, default=4)
    parser.add_argument("runs", nargs="*", help="run names (default: every run)")
    args = parser.parse_args()
    tree = pathlib.Path(args.tree).resolve()
    build_root = pathlib.Path(args.build).resolve()
    results = run_tests(tree, build_root, args.runs or None, args.parallel)
    known = read_known(tree)
    passed = sum(1 for status in results.values() if status == "pass")
    failed = 0
    for run_name, status in sorted(results.items()):
        if status == "pass" and run_name in known:
            print(f"listed as known failure but passed: {run_name}")
        elif status != "pass" and run_name in known:
            print(f"known failure: {run_name}  # {known[run_name]}")
        elif status != "pass":
            failed += 1
    # Keep each run's outcome and time for the mutant baseline
    build_root.mkdir(parents=True, exist_ok=True)
    with open(build_root / "results.tsv", "w") as handle:
        for run_name, status in sorted(results.items()):
            handle.write(f"{run_name}\t{status}\t{DURATIONS.get(run_name, 0):.1f}\n")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
