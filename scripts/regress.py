#!/usr/bin/env python3
"""Build and run the unit and top-level tests with Verilator."""

import argparse
import heapq
import os
import pathlib
import shutil
import subprocess
import sys
import threading
import time
import zlib

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wall",
    "--timescale", "1ns/1ps",
    "--x-assign", "unique", "--x-initial", "unique",
    "-CFLAGS", "-O1",
    "--output-groups", "8",
]
# Unit testbenches keep their reference models in loops over every context,
# user and symbol. Verilator unrolls those loops into single C++ functions of
# up to 18 MB (tb_ingress), which take most of a unit build, so unit tests are
# built with a lower unroll limit.
UNIT_FLAGS = ["--unroll-stmts", "1000"]
WAIVERS = "rtl/tce_lint.vlt"
# Wall-clock limits: the default top level with the 14 solver lanes took up to
# 17 minutes to build on a loaded machine, and the longest runs over ten
# minutes
BUILD_TIMEOUT = int(os.environ.get("TCE_BUILD_TIMEOUT", "2400"))
RUN_TIMEOUT = int(os.environ.get("TCE_RUN_TIMEOUT", "1200"))
DURATIONS = {}
CORES = os.cpu_count() or 1


def use_compiler_cache(tree):
    """Compile through ccache when it is installed, with the cache in the build folder."""
    if shutil.which("ccache") and "OBJCACHE" not in os.environ:
        os.environ["OBJCACHE"] = "ccache"
        os.environ.setdefault("CCACHE_DIR", str(tree / "build" / "ccache"))
        os.environ.setdefault("CCACHE_NOHASHDIR", "1")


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
    unit_flags = UNIT_FLAGS if top != "tb_top" else []
    command = ["verilator", *VERILATOR_FLAGS, *unit_flags, *extra_flags, "-j", str(jobs),
               "--Mdir", str(out / "obj"),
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


class Scheduler:
    """Worker threads that take the most urgent ready task first."""

    def __init__(self, workers):
        self.workers = workers
        self.heap = []
        self.open = 0
        self.order = 0
        self.error = None
        self.lock = threading.Condition()

    def push(self, priority, task):
        with self.lock:
            heapq.heappush(self.heap, (priority, self.order, task))
            self.order += 1
            self.open += 1
            self.lock.notify()

    def worker(self):
        while True:
            with self.lock:
                while not self.heap and self.open:
                    self.lock.wait()
                if not self.heap:
                    return
                _, _, task = heapq.heappop(self.heap)
            try:
                task()
            except BaseException as error:  # noqa: BLE001
                with self.lock:
                    self.error = self.error or error
            finally:
                with self.lock:
                    self.open -= 1
                    self.lock.notify_all()

    def run(self):
        threads = [threading.Thread(target=self.worker) for _ in range(self.workers)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()

        # A task that crashed fails the whole regression, as an unfinished run must
        if self.error is not None:
            raise self.error


def run_tests(tree, build_root, only=None, parallel=None, quiet=False, jobs=None, extra_flags=(),
              timeout=RUN_TIMEOUT):
    """Build and run tests, return {run name: status}."""
    parallel = parallel or CORES
    use_compiler_cache(tree)
    plan = []
    for name, folder, top in find_tests(tree):
        runs = [r for r in read_runs(name, folder) if only is None or r[0] in only]
        if runs:
            plan.append((name, folder, top, runs))
    if only is not None:
        missing = set(only) - {r[0] for _, _, _, runs in plan for r in runs}
        for run_name in sorted(missing):
            print(f"FAIL {run_name} (no such run)", flush=True)
    results = {run_name: "fail" for run_name in (only or [])}
    previous = read_results(build_root / "results.tsv")
    scheduler = Scheduler(parallel)
    report = threading.Lock()

    # Start the top-level builds first and give them more compile jobs, because
    # they take several times longer than any unit build
    share = max(1, CORES // max(1, min(parallel, len(plan))))

    def build_jobs(top_level):
        if jobs is not None:
            return jobs
        if top_level:
            return min(8, max(4, share))
        return min(4, max(2, share))

    def run_task(name, top, run_name, plusargs):
        status, log = run(tree, name, top, run_name, plusargs, build_root, timeout)
        with report:
            results[run_name] = status
            if not quiet:
                label = {"pass": "PASS", "fail": "FAIL", "timeout": "FAIL"}[status]
                detail = " (time-out)" if status == "timeout" else ""
                print(f"{label} {run_name}{detail}  {log.relative_to(tree)}" if label == "FAIL"
                      else f"PASS {run_name}", flush=True)

    # Queue a test's runs once it is built, the longest of the last regression first
    def build_task(name, folder, top, runs, top_level):
        ok, log = build(tree, name, folder, top, build_root, build_jobs(top_level), extra_flags)
        with report:
            if not quiet:
                print(f"built {name}" if ok else f"build failed: {name} (see {log})", flush=True)
            for run_name, plusargs in runs:
                if ok:
                    seconds = previous.get(run_name, ("", 0.0))[1]
                    scheduler.push((1, -seconds), lambda r=run_name, p=plusargs: run_task(name, top, r, p))
                else:
                    results[run_name] = "nobuild"
                    if not quiet:
                        print(f"FAIL {run_name} (build failed)", flush=True)

    for name, folder, top, runs in plan:
        top_level = top == "tb_top"
        scheduler.push((0, 0 if top_level else 1),
                       lambda n=name, f=folder, t=top, r=runs, level=top_level: build_task(n, f, t, r, level))
    scheduler.run()
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tree", default=".", help="repository root")
    parser.add_argument("--build", default="build", help="build folder")
    parser.add_argument("--parallel", type=int, default=CORES, help="builds and runs at once")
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
