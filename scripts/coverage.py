#!/usr/bin/env python3
"""Measure line and branch coverage of rtl/ over the unit and top-level tests."""

import argparse
import collections
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time

import regress

TARGET = 90.0
BUILD_TIMEOUT = 3600
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
EXCLUSIONS = "dv/coverage_exclusions.txt"
PRIMITIVES = {"fifo", "skid", "ram", "secded", "reset"}
POINT = re.compile(r"^C '(.*)' (\d+)$")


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
        # A design line counts once however many instances reach it
        hier = fields.get("h", "") if kind == "v_user" else ""
        key = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""), kind,
               fields.get("o", ""), hier)
        points[key] = points.get(key, 0) + int(match.group(2))
    return points


def run_all(tree, out, only, parallel, flags):
    """Build every test with coverage, run it, return {run name: status}."""
    results = {}
    plan = []
    for name, folder, top in regress.find_tests(tree):
        runs = [r for r in regress.read_runs(name, folder) if only is None or r[0] in only]
        if runs:
            plan.append((name, folder, top, runs))
    jobs = max(1, 4 // max(1, min(parallel, len(plan))))
    with concurrent.futures.ThreadPoolExecutor(max_workers=parallel) as pool:
        builds = {pool.submit(regress.build, tree, name, folder, top, out, jobs, flags):
                  (name, top, runs) for name, folder, top, runs in plan}
        pending = {}
        for future in concurrent.futures.as_completed(builds):
            name, top, runs = builds[future]
            ok, log = future.result()
            print(f"built {name}" if ok else f"build failed: {name} (see {log})", flush=True)
            for run_name, plusargs in runs:
                if not ok:
                    results[run_name] = "nobuild"
                    continue
                dat = out / "data" / f"{run_name}.dat"
                args = [*plusargs, f"+verilator+coverage+file+{dat}"]
                pending[pool.submit(regress.run, tree, name, top, run_name, args, out)] = run_name
        for future in concurrent.futures.as_completed(list(pending)):
            run_name = pending[future]
            status, _ = future.result()
            results[run_name] = status
            print(f"{'PASS' if status == 'pass' else 'FAIL'} {run_name} ({status})", flush=True)
    return results


def percent(hit, total):
    """Return a percentage, 100 for an empty set."""
    return 100.0 * hit / total if total else 100.0


def report(tree, out):
    """Merge the data files and print line, branch and user coverage, return True on target."""
    files = sorted((out / "data").glob("*.dat"))
    if not files:
        print("no coverage data")
        return False
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files)], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(out / "merged.info"), str(merged)],
                   check=True)
    points = read_points(merged)
    entries = read_exclusions(tree)

    # Sum line and branch points per unit
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    skipped = collections.Counter()
    users = []
    for (path, line, _, kind, comment, hier), count in sorted(points.items()):
        if kind == "v_user":
            users.append((path, line, comment, hier, count))
            continue
        if not path.startswith("rtl/") or kind not in ("v_line", "v_branch"):
            continue
        reason = excluded((path, line), entries)
        if reason:
            skipped[(unit_of(path), reason)] += 1
            continue
        slot = 0 if kind == "v_line" else 2
        unit = totals[unit_of(path)]
        unit[slot] += count > 0
        unit[slot + 1] += 1

    # Units with design files but no points at all were not simulated
    for path in (tree / "rtl" / "tce_common.f").read_text().split():
        if path.startswith("rtl/") and path.endswith(".sv") and not path.endswith("pkg.sv") \
                and not excluded((path, 0), entries):
            if unit_of(path) not in totals:
                totals[unit_of(path)] = [0, 0, 0, 0]

    # Print the table
    print(f"{'unit':<10} {'lines':>16} {'branches':>16}  result")
    grand = [0, 0, 0, 0]
    misses = []
    missing = []
    for unit, (line_hit, line_all, branch_hit, branch_all) in sorted(totals.items()):
        grand = [a + b for a, b in zip(grand, (line_hit, line_all, branch_hit, branch_all))]
        line_pct = percent(line_hit, line_all)
        branch_pct = percent(branch_hit, branch_all)
        verdict = "met" if min(line_pct, branch_pct) >= TARGET else "miss"
        if line_all == 0:
            line_pct = branch_pct = 0.0
            verdict = "miss (no data)"
            missing.append(unit)
        if verdict != "met":
            misses.append(unit)
        print(f"{unit:<10} {line_pct:6.1f}% {line_hit:4}/{line_all:<4} "
              f"{branch_pct:6.1f}% {branch_hit:4}/{branch_all:<4}  {verdict}")
    line_pct = percent(grand[0], grand[1])
    branch_pct = percent(grand[2], grand[3])
    print(f"{'total':<10} {line_pct:6.1f}% {grand[0]:4}/{grand[1]:<4} "
          f"{branch_pct:6.1f}% {grand[2]:4}/{grand[3]:<4}  "
          f"{'met' if min(line_pct, branch_pct) >= TARGET else 'miss'} (target {TARGET:.0f}%)")

    # List the exclusions and the user cover points
    print("excluded points:")
    for (unit, reason), count in sorted(skipped.items()):
        print(f"  {unit:<10} {count:5}  {reason}")
    print(f"user cover points: {sum(1 for u in users if u[4])} of {len(users)} hit")
    for path, line, comment, hier, count in users:
        print(f"  {count:8}  {hier}.{comment}  ({path}:{line})")
    if misses:
        print("units below target: " + " ".join(misses))
    if missing:
        print("units without data, so the total is incomplete: " + " ".join(missing))
    return min(line_pct, branch_pct) >= TARGET and not missing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/coverage", help="build folder")
    parser.add_argument("--parallel", type=int, default=2)
    parser.add_argument("--report-only", action="store_true", help="merge existing data only")
    parser.add_argument("--keep", action="store_true", help="keep the data of earlier runs")
    parser.add_argument("--quick-build", action="store_true",
                        help="compile without optimization, for a shorter build and a slower run")
    parser.add_argument("runs", nargs="*", help="run names (default: every run)")
    args = parser.parse_args()
    tree = pathlib.Path(__file__).resolve().parent.parent
    out = pathlib.Path(args.build).resolve()
    start = time.monotonic()
    failed = []
    regress.BUILD_TIMEOUT = BUILD_TIMEOUT
    if not args.report_only:
        for old in (out / "data").glob("*.dat"):
            if not args.keep:
                old.unlink()
        (out / "data").mkdir(parents=True, exist_ok=True)
        flags = COVERAGE_FLAGS + (["-CFLAGS", "-O0"] if args.quick_build else [])
        results = run_all(tree, out, args.runs or None, args.parallel, flags)
        failed = sorted(run for run, status in results.items() if status != "pass")
        print(f"{len(results) - len(failed)} runs passed, {len(failed)} failed: {' '.join(failed)}")
    met = report(tree, out)
    print(f"coverage run time {time.monotonic() - start:.0f} s")
    print("PASS coverage" if met else "FAIL coverage (target missed or data missing)")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
