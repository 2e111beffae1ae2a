#!/usr/bin/env python3
"""Line and branch coverage of rtl/."""

import argparse
import collections
import pathlib
import queue
import re
import subprocess
import sys
import threading
import time

import regress

TARGET = 90.0
# Compile the constructors and initial code without optimization and the rest
# at -O1, as make test does. The -O1 of make test's CFLAGS is taken out because
# it would override OPT_SLOW, and one constructor file of the top level took
# over 20 minutes at -O1 on the loaded machine.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user",
                  "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0"]
EXCLUSIONS = "dv/coverage_exclusions.txt"
PRIMITIVES = {"fifo", "skid", "ram", "secded", "reset", "flush"}
POINT = re.compile(r"^C '(.*)' (\d+)$")

# Unit tests that reach at least five points that no run of dv/top reaches,
# from make coverage-all. The others (eq, eq_layout, fsmooth, ingress, ls,
# report, ring, solve_model and stats) add four or fewer, and tb_ingress alone
# takes longer to build than all of these but tb_job.
UNIT_TESTS = {
    "dft": "stage and reorder paths",
    "dma": "read and write channel retries",
    "finterp": "bank load failures and LMMSE edges",
    "formal_sva": "flush and choice corners of the harnesses",
    "job": "register and validation paths, below target without it",
    "prims": "RAM macro wrappers of other sizes",
    "ras": "record queue corners, below target without it",
    "solve": "package functions of the solver",
    "solve_reduced": "the solver of the reduced build",
}

# Build the top-level tests one at a time beside the unit tests one at a time,
# and start a build only with this much memory available, because an
# instrumented top-level build compiles files of over a gigabyte each
BUILD_MEMORY_GB = 4.0


def available_gb():
    """Return MemAvailable in GB."""
    for line in pathlib.Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) / 1048576
    return 0.0


def read_exclusions(tree):
    """Return [(pattern, reason)] from the exclusion list."""
    entries = []
    for line in (tree / EXCLUSIONS).read_text().splitlines():
        pattern, _, reason = line.partition("#")
        if pattern.strip():
            entries.append((pattern.strip(), reason.strip()))
    return entries


def excluded(point, entries):
    """Return the reason if a point (file, line) matches an exclusion, else None."""
    for pattern, reason in entries:
        path, _, lines = pattern.partition(":")
        if not pathlib.PurePath(point[0]).match(path):
            continue
        if not lines:
            return reason
        first, _, last = lines.partition("-")
        if int(first) <= point[1] <= int(last or first):
            return reason
    return None


def unit_of(path):
    """Return the unit a design file belongs to."""
    name = pathlib.PurePath(path).stem
    if path.startswith("rtl/macros/"):
        return "macros"
    parts = name.split("_")
    word = parts[1] if len(parts) > 1 else name
    if word == "phase":
        return "eq"
    return "prims" if word in PRIMITIVES else word


def read_points(dat):
    """Return {(file, line, column, kind, comment, instance): count} for a data file."""
    points = {}
    for raw in dat.read_text(errors="replace").splitlines():
        match = POINT.match(raw)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        kind = fields.get("page", "").split("/")[0]

        # Count a design line once however many instances reach it
        hier = fields.get("h", "") if kind == "v_user" else ""
        key = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""), kind,
               fields.get("o", ""), hier)
        points[key] = points.get(key, 0) + int(match.group(2))
    return points


def merge(files, target):
    """Merge data files into one with verilator_coverage."""
    subprocess.run(["verilator_coverage", "--write", str(target), *map(str, files)], check=True)


class Runner:
    """Instrumented builds, two at a time, feeding a pool of runs, the longest first."""

    def __init__(self, tree, out, workers, timeout, keep=False):
        self.keep = keep
        self.tree = tree
        self.out = out
        self.workers = workers
        self.timeout = timeout
        self.runs = queue.PriorityQueue()
        self.builds_open = 0
        self.order = 0
        self.lock = threading.Lock()
        self.results = {}
        self.start = time.monotonic()
        self.previous = regress.read_results(out / "results.tsv")

    def log(self, text):
        print(f"[{time.monotonic() - self.start:5.0f} s] {text}", flush=True)

    def build_all(self, builds):
        for name, folder, top, runs in builds:
            self.build(name, folder, top, runs, 4 if top == "tb_top" else 2)

    def build(self, name, folder, top, runs, jobs):
        binary = self.out / name / "obj" / f"V{top}"
        if self.keep and binary.exists():
            self.log(f"reusing the build of {name}")
            self.queue_runs(name, top, runs, True)
            return
        while available_gb() < BUILD_MEMORY_GB:
            self.log(f"waiting for {BUILD_MEMORY_GB:.0f} GB of memory to build {name} "
                     f"({available_gb():.1f} GB available)")
            time.sleep(30)
        self.log(f"building {name} with {jobs} jobs")
        began = time.monotonic()
        ok, log = regress.build(self.tree, name, folder, top, self.out, jobs, COVERAGE_FLAGS)
        self.log(f"built {name} in {time.monotonic() - began:.0f} s" if ok
                 else f"build failed: {name} (see {log})")
        self.queue_runs(name, top, runs, ok)

    def queue_runs(self, name, top, runs, ok):
        with self.lock:
            for run_name, plusargs in runs:
                if ok and self.keep and (self.out / "data" / name / f"{run_name}.dat").exists():
                    lines = (self.out / name / f"{run_name}.log").read_text(
                        errors="replace").splitlines()
                    passed = any(line.startswith("PASS") for line in lines)
                    failed = any(line.startswith("FAIL") for line in lines)
                    self.results[run_name] = "pass" if passed and not failed else "fail"
                    regress.DURATIONS[run_name] = self.previous.get(run_name, ("", 0.0))[1]
                elif ok:
                    seconds = self.previous.get(run_name, ("", 600.0))[1]
                    self.runs.put((-seconds, self.order, (name, top, run_name, plusargs)))
                    self.order += 1
                else:
                    self.results[run_name] = "nobuild"
            self.builds_open -= 1
            if self.builds_open == 0:
                for _ in range(self.workers):
                    self.runs.put((float("inf"), self.order, None))
                    self.order += 1

    def worker(self):
        while True:
            _, _, task = self.runs.get()
            if task is None:
                return
            name, top, run_name, plusargs = task
            data = self.out / "data" / name / f"{run_name}.dat"
            args = [*plusargs, f"+verilator+coverage+file+{data}"]
            status, log = regress.run(self.tree, name, top, run_name, args, self.out, self.timeout)
            with self.lock:
                self.results[run_name] = status
                self.save()
            self.log(f"PASS {run_name}" if status == "pass"
                     else f"FAIL {run_name} ({status}, {log.relative_to(self.tree)})")

    def go(self, plan):
        """Build and run every (test, folder, top, runs) of the plan."""
        self.builds_open = len(plan)
        for name, _, _, _ in plan:
            (self.out / "data" / name).mkdir(parents=True, exist_ok=True)
        tops = [item for item in plan if item[2] == "tb_top"]
        units = [item for item in plan if item[2] != "tb_top"]
        threads = [threading.Thread(target=self.build_all, args=(group,))
                   for group in (tops, units) if group]
        threads += [threading.Thread(target=self.worker) for _ in range(self.workers)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        self.save()
        return self.results

    def save(self):
        """Write each run's outcome and time, for the order of the next measurement."""
        with open(self.out / "results.tsv", "w") as handle:
            for run_name, status in sorted(self.results.items()):
                seconds = regress.DURATIONS.get(run_name, 0.0)
                handle.write(f"{run_name}\t{status}\t{seconds:.1f}\n")


def percent(hit, total):
    """Return a percentage, 100 for an empty set."""
    return 100.0 * hit / total if total else 100.0


def count(points, entries):
    """Sum line and branch points per unit, return (totals, holes, skipped, users)."""
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    holes = collections.defaultdict(list)
    skipped = collections.Counter()
    users = []
    for (path, line, _, kind, comment, hier), hits in sorted(points.items()):
        if kind == "v_user":
            users.append((path, line, comment, hier, hits))
            continue
        if not path.startswith("rtl/") or kind not in ("v_line", "v_branch"):
            continue
        reason = excluded((path, line), entries)
        if reason:
            skipped[(unit_of(path), reason)] += 1
            continue
        slot = 0 if kind == "v_line" else 2
        unit = totals[unit_of(path)]
        unit[slot] += hits > 0
        unit[slot + 1] += 1
        if not hits:
            holes[unit_of(path)].append((path, line, kind[2:], comment))
    return totals, holes, skipped, users


def report(tree, out, data):
    """Print line and branch coverage per unit and the checks, return the failed count."""
    if not data.exists():
        print("FAIL coverage (no coverage data)")
        return 1
    points = read_points(data)
    entries = read_exclusions(tree)
    totals, holes, skipped, users = count(points, entries)

    # Units with design files but no points at all were not simulated
    for path in (tree / "rtl" / "tce_common.f").read_text().split():
        if path.startswith("rtl/") and path.endswith(".sv") and not path.endswith("pkg.sv") \
                and not excluded((path, 0), entries) and unit_of(path) not in totals:
            totals[unit_of(path)] = [0, 0, 0, 0]

    # Print the table
    print(f"{'unit':<10} {'lines':>18} {'branches':>18}")
    grand = [0, 0, 0, 0]
    verdicts = {}
    for unit, (line_hit, line_all, branch_hit, branch_all) in sorted(totals.items()):
        grand = [a + b for a, b in zip(grand, (line_hit, line_all, branch_hit, branch_all))]
        line_pct = percent(line_hit, line_all)
        branch_pct = percent(branch_hit, branch_all)
        verdicts[unit] = line_all > 0 and min(line_pct, branch_pct) >= TARGET
        print(f"{unit:<10} {line_pct:6.1f}% {line_hit:5}/{line_all:<5} "
              f"{branch_pct:6.1f}% {branch_hit:5}/{branch_all:<5}"
              f"{'' if line_all else '  no data'}")
    line_pct = percent(grand[0], grand[1])
    branch_pct = percent(grand[2], grand[3])
    verdicts["total"] = min(line_pct, branch_pct) >= TARGET
    print(f"{'total':<10} {line_pct:6.1f}% {grand[0]:5}/{grand[1]:<5} "
          f"{branch_pct:6.1f}% {grand[2]:5}/{grand[3]:<5}  (target {TARGET:.0f}%)")

    # List the exclusions and the user cover points
    print("excluded points:")
    for (unit, reason), number in sorted(skipped.items()):
        print(f"  {unit:<10} {number:5}  {reason}")
    print(f"user cover points: {sum(1 for u in users if u[4])} of {len(users)} hit")
    for path, line, comment, hier, hits in users:
        print(f"  {hits:8}  {hier}.{comment}  ({path}:{line})")

    # Write every hole, and print the holes of each file of a unit below target
    with open(out / "holes.txt", "w") as handle:
        for unit in sorted(holes):
            for path, line, kind, comment in holes[unit]:
                handle.write(f"{unit}\t{path}:{line}\t{kind}\t{comment}\n")
    for unit in sorted(u for u, ok in verdicts.items() if not ok and u in holes):
        per_file = collections.defaultdict(list)
        for path, line, kind, _ in holes[unit]:
            per_file[path].append(line)
        print(f"holes of {unit}:")
        for path, lines in sorted(per_file.items()):
            shown = " ".join(str(line) for line in sorted(set(lines)))
            print(f"  {path} ({len(lines)} points): lines {shown}")
    print(f"every hole: {out / 'holes.txt'}")

    # One check a unit and one for the total, with known failures as make test has them
    known = regress.read_known(tree)
    passed = failed = 0
    for unit, ok in sorted(verdicts.items()):
        check = f"coverage_{unit}"
        if ok:
            passed += 1
            print(f"PASS {check}")
            if check in known:
                print(f"listed as known failure but passed: {check}")
        elif check in known:
            print(f"FAIL {check}")
            print(f"known failure: {check}  # {known[check]}")
        else:
            failed += 1
            print(f"FAIL {check}")
    print(f"{passed} passed, {failed} failed")
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/coverage", help="build folder")
    parser.add_argument("--parallel", type=int, default=max(1, regress.CORES - 2),
                        help="runs at once")
    parser.add_argument("--all", action="store_true", help="every unit test, not only UNIT_TESTS")
    parser.add_argument("--report-only", action="store_true", help="merge existing data only")
    parser.add_argument("--keep", action="store_true",
                        help="resume a stopped measurement of the same tree, reusing its builds "
                        "and the data of its finished runs")
    parser.add_argument("--timeout", type=int, default=regress.RUN_TIMEOUT, help="seconds a run")
    parser.add_argument("tests", nargs="*", help="test folders (default: as --all says)")
    args = parser.parse_args()
    tree = pathlib.Path(__file__).resolve().parent.parent
    out = pathlib.Path(args.build).resolve()
    start = time.monotonic()
    regress.use_compiler_cache(tree)
    flags = regress.VERILATOR_FLAGS
    at = flags.index("-CFLAGS")
    regress.VERILATOR_FLAGS = flags[:at] + flags[at + 2:]

    # Plan the builds, the top-level ones first
    plan = []
    for name, folder, top in regress.find_tests(tree):
        wanted = name in args.tests if args.tests else (
            top == "tb_top" or args.all or name in UNIT_TESTS)
        if wanted:
            plan.append((name, folder, top, regress.read_runs(name, folder)))
    plan.sort(key=lambda item: item[2] != "tb_top")
    data_folders = [out / "data" / name for name, _, _, _ in plan]

    if not args.report_only:
        previous = regress.read_results(out / "results.tsv")
        total = sum(previous.get(r[0], ("", 0.0))[1] for _, _, _, runs in plan for r in runs)
        print(f"coverage: {len(plan)} builds ({' '.join(p[0] for p in plan)}), "
              f"{sum(len(p[3]) for p in plan)} runs, {args.parallel} at once, "
              f"{total:.0f} s of run time in the last measurement", flush=True)
        for folder in data_folders:
            for old in folder.glob("*.dat"):
                if not args.keep:
                    old.unlink()
        results = Runner(tree, out, args.parallel, args.timeout, args.keep).go(plan)
        failed = sorted(run for run, status in results.items() if status != "pass")
        print(f"{len(results) - len(failed)} runs passed, {len(failed)} failed: {' '.join(failed)}")

    # Merge each test's runs, then all tests
    per_test = []
    for folder in data_folders:
        files = sorted(folder.glob("*.dat"))
        if files:
            merge(files, out / f"{folder.name}.dat")
            per_test.append(out / f"{folder.name}.dat")
    merged = out / "merged.dat"
    if merged.exists():
        merged.unlink()
    if per_test:
        merge(per_test, merged)
        subprocess.run(["verilator_coverage", "--write-info", str(out / "merged.info"),
                        str(merged)], check=True)

    # Count what each unit test adds beyond the top-level runs
    tops = [out / f"{name}.dat" for name, _, top, _ in plan if top == "tb_top"]
    tops = [path for path in tops if path.exists()]
    units = [out / f"{name}.dat" for name, _, top, _ in plan if top != "tb_top"]
    if units and tops:
        reached = set()
        for path in tops:
            reached |= {key for key, hits in read_points(path).items() if hits}
        entries = read_exclusions(tree)
        print("points that only a unit test reaches:")
        for path in units:
            if not path.exists():
                continue
            extra = [key for key, hits in read_points(path).items()
                     if hits and key not in reached and key[0].startswith("rtl/")
                     and key[3] in ("v_line", "v_branch") and not excluded(key[:2], entries)]
            files = collections.Counter(key[0] for key in extra)
            print(f"  {path.stem:<14} {len(extra):5}  " + " ".join(
                f"{pathlib.PurePath(name).stem}:{hits}" for name, hits in files.most_common(6)))

    failed = report(tree, out, merged)
    print(f"coverage run time {time.monotonic() - start:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
