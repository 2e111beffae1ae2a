#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants/table.tsv, or run them.

draw N  picks N new lines across the unit files (or those of one unit or
        block with --unit, such as ls or fsmooth_merge), half control and
        half datapath, with shuf on a seeded byte stream, and appends rows.
        --run names the test run of the new rows, for a block that only the
        top level instantiates.
run     applies each row of a unit listed in dv/mutants/units.txt to a copy
        of the tree and runs the row's test there.
equiv   proves each row with an eqy file formal/mutant_<id>.eqy equivalent.
"""

import argparse
import concurrent.futures
import pathlib
import random
import re
import shutil
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import regress  # noqa: E402

UNITS = ["job", "dma", "ras", "ingress", "ring", "ls", "dft", "fsmooth", "finterp", "stats",
         "solve", "eq", "report"]
TABLE = pathlib.Path("dv/mutants/table.tsv")
UNIT_LIST = pathlib.Path("dv/mutants/units.txt")
HEADER = [
    "# Deliberate one-line bugs, planted to test the tests. No row is a fault of the design.",
    "# Each row is applied only to a copy of the tree under build/mutants/, and the named",
    "# test run must fail on that copy.",
    "# Columns: id, file, line, old text, new text, unit, test run.",
]
SKIP_START = re.compile(r"^\s*(logic|input|output|inout|localparam|parameter|typedef|wire|reg|"
                        r"int|genvar|import|module|endmodule|function|endfunction|task|endtask|"
                        r"endcase|endgenerate|`|\)|\);|\w+\s*:\s*$|"
                        r"(end|begin|else|end\s+else|else\s+begin|end\s+else\s+begin)\s*$)")
CONTROL = re.compile(r"\bif\s*\(|\bcase\b|==|!=|<(?!=)|>|\bstate|count|cnt|valid|ready|"
                     r"\blast\b|\bfirst\b|busy|full|empty|\bdone\b")


def code_part(line):
    return line.split("//", 1)[0].rstrip()


def unit_of(path):
    stem = pathlib.Path(path).stem
    for unit in sorted(UNITS, key=len, reverse=True):
        if stem == f"tce_{unit}" or stem.startswith(f"tce_{unit}_"):
            return unit
    return None


def unit_files():
    files = []
    for path in sorted(pathlib.Path("rtl").glob("tce_*.sv")):
        if unit_of(path) and not path.stem.endswith("_pkg"):
            files.append(path)
    return files


def find_close(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def split_assignment(code):
    """Return (lhs with operator, rhs) of an assignment line, or None."""
    match = re.match(r"^(\s*(?:assign\s+)?[\w.\[\]:+\-\s']+?\s*(?:<=|=)(?!=)\s*)(.+);\s*$", code)
    if match and not re.match(r"^\s*(if|for|while|case)\b", code):
        return match.group(1), match.group(2)
    return None


def operators(code):
    """Return the faults that apply to a line of code, as (name, new code)."""
    faults = []
    parts = split_assignment(code)
    head, body = (parts if parts else ("", code))

    def add(name, new_body):
        if new_body is not None and new_body != body:
            faults.append((name, head + new_body + (";" if parts else "")))

    if "==" in body:
        add("swap == and !=", body.replace("==", "!=", 1))
    elif "!=" in body:
        add("swap != and ==", body.replace("!=", "==", 1))
    if re.search(r"<=", body):
        add("swap <= and <", re.sub(r"<=", "<", body, count=1))
    elif re.search(r"[^<]<[^<=]", body):
        add("swap < and <=", re.sub(r"([^<])<([^<=])", r"\1<=\2", body, count=1))
    if "&&" in body:
        add("swap && and ||", body.replace("&&", "||", 1))
    elif "||" in body:
        add("swap || and &&", body.replace("||", "&&", 1))
    elif re.search(r"[^&]&[^&]", body):
        add("swap & and |", re.sub(r"([^&])&([^&])", r"\1|\2", body, count=1))
    match = re.search(r"\bif\s*\(", body)
    if match:
        close = find_close(body, match.end() - 1)
        if close > 0:
            condition = body[match.end():close]
            add("invert a condition", body[:match.end()] + f"!({condition})" + body[close:])
    match = re.search(r"(\d+)'d(\d+)", body) or re.search(r"(?<![\w'\[:$])()(\d+)(?![\w'\]:])(?!\)')",
                                                           body)
    if match:
        value = int(match.group(2)) + 1
        if match.group(1) and value >= 2 ** int(match.group(1)):
            value -= 2
        add("off by one on a constant", body[:match.start(2)] + str(value) + body[match.end(2):])
    match = re.search(r"([\w.\]\[]+)\s*\+\s*([\w.\]\[']+(\([^()]*\))?)", body)
    if match:
        add("drop a term of a sum", body[:match.start()] + match.group(1) + body[match.end():])
    match = re.search(r"([\w.\]\[)]+)\s+-\s+([\w.\]\[(']+)", body)
    if match:
        add("swap - and +", body[:match.start()] + f"{match.group(1)} + {match.group(2)}"
            + body[match.end():])
    literal = re.fullmatch(r"\s*(\d*'s?[bdh]?[0-9a-fA-F_]+|'[01])\s*", body)
    if parts and literal:
        zero = re.fullmatch(r"\s*(\d*'s?[bdh]?0+|'0)\s*", body)
        add("invert a constant", "'1" if zero else "'0")
    elif parts and not re.fullmatch(r"\s*[A-Z][A-Z0-9_]*\s*", body):
        add("replace with zero", "'0")
        add("replace with ones", "'1")
    return faults


def in_block(path, block):
    """Tell whether a file belongs to a unit or block (tce_<block>.sv or tce_<block>_*.sv)."""
    stem = pathlib.Path(path).stem
    return stem == f"tce_{block}" or stem.startswith(f"tce_{block}_")


def candidates(unit=None):
    """Return control and datapath lines as (file, line number, text)."""
    control, datapath = [], []
    for path in unit_files():
        if unit and not in_block(path, unit):
            continue
        in_block_comment = False
        in_sim_only = 0
        for number, line in enumerate(path.read_text().splitlines(), start=1):
            stripped = line.strip()
            if in_block_comment:
                in_block_comment = "*/" not in stripped
                continue
            if stripped.startswith("/*"):
                in_block_comment = "*/" not in stripped
                continue
            if re.match(r"`ifndef\s+SYNTHESIS", stripped):
                in_sim_only += 1
            elif in_sim_only and stripped.startswith("`endif"):
                in_sim_only -= 1
            code = code_part(line)
            if in_sim_only or not code.strip() or SKIP_START.match(code):
                continue
            if re.search(r"\$|assert|cover|assume|property|rst_n|^\s*for\b", code):
                continue
            if not operators(code):
                continue
            (control if CONTROL.search(code) else datapath).append((str(path), number, line))
    return control, datapath


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line and not line.startswith("#"):
                fields = line.split("\t")
                if len(fields) == 7:
                    rows.append(fields)
    return rows


def shuffled(items, seed):
    """Shuffle with shuf, fed by a byte stream that depends only on the seed."""
    text = "\n".join(f"{index}" for index in range(len(items)))
    stream = (f"openssl enc -aes-256-ctr -pass pass:{seed} -nosalt -pbkdf2 "
              f"</dev/zero 2>/dev/null")
    result = subprocess.run(["bash", "-c", f"shuf --random-source=<({stream})"], input=text,
                            capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def default_run(unit):
    runs_file = pathlib.Path("dv/unit") / unit / "runs.txt"
    if runs_file.exists():
        for line in runs_file.read_text().splitlines():
            fields = line.split("#", 1)[0].split()
            if fields:
                return fields[0]
    return unit


def draw(count, unit=None, run_name=None):
    rows = read_table()
    taken = {(row[1], int(row[2])) for row in rows}
    control, datapath = candidates(unit)
    if not control and not datapath:
        print(f"no lines to draw from for {unit}")
        return 1
    seed = f"tornio-ce-mutants-{len(rows)}"
    picks = []
    for pool, wanted, tag in ((control, (count + 1) // 2, "c"), (datapath, count // 2, "d")):
        fresh = [item for item in shuffled(pool, seed + tag) if (item[0], item[1]) not in taken]
        if len(fresh) < wanted:
            print(f"only {len(fresh)} {'control' if tag == 'c' else 'datapath'} lines left")
        picks.extend(fresh[:wanted])
    print(f"{len(control)} control and {len(datapath)} datapath lines to draw from")
    # Number new rows after the highest id ever used, so that a row that left
    # the table never lends its id to another fault
    next_id = 1 + max([int(row[0][1:]) for row in rows] + [len(rows)])
    new_rows = []
    for file, number, line in picks:
        code = code_part(line)
        faults = operators(code)
        name, new_code = random.Random(f"{file}:{number}:{line}").choice(faults)
        new_line = new_code + line[len(code):]
        unit = unit_of(file)
        identifier = f"M{next_id + len(new_rows):03d}"
        new_rows.append([identifier, file, str(number), line, new_line, unit,
                         run_name or default_run(unit)])
        print(f"{identifier} {file}:{number} {name}")
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "a") as handle:
        if TABLE.stat().st_size == 0:
            handle.write("\n".join(HEADER) + "\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    print(f"appended {len(new_rows)} rows to {TABLE}")
    return 0


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for name in ("rtl", "dv", "scripts", "Makefile"):
        source = pathlib.Path(name)
        if source.is_dir():
            shutil.copytree(source, target / name, ignore=shutil.ignore_patterns("__pycache__"))
        elif source.exists():
            shutil.copy2(source, target / name)


def apply_row(row, target):
    """Apply one row to the copy, return None or the reason it cannot apply."""
    _, file, number, old, new, _, _ = row
    path = target / file
    if not path.exists():
        return "line gone"
    lines = path.read_text().split("\n")
    index = int(number) - 1
    if not (0 <= index < len(lines) and lines[index] == old):
        matches = [i for i, line in enumerate(lines) if line == old]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    lines[index] = new
    path.write_text("\n".join(lines))
    return None


def run_row(row, root, timeout):
    identifier, _, _, _, _, _, run_name = row
    target = root / identifier
    copy_tree(target / "tree")
    reason = apply_row(row, target / "tree")
    if reason:
        return identifier, reason
    results = regress.run_tests(target / "tree", target / "build", [run_name], parallel=1,
                                quiet=True, jobs=2, extra_flags=["-Wno-fatal"], timeout=timeout)
    status = results.get(run_name, "fail")
    return identifier, {"pass": "survived", "fail": "killed", "nobuild": "no build",
                        "timeout": "time-out"}[status]


def run(reuse=False, only=()):
    units = set()
    if UNIT_LIST.exists():
        for line in UNIT_LIST.read_text().splitlines():
            entry = line.split("#", 1)[0].strip()
            if entry:
                units.add(entry)
    rows = [row for row in read_table() if row[5] in units and (not only or row[0] in only)]
    print(f"{len(rows)} mutants of units {', '.join(sorted(units)) or '(none)'}")
    root = pathlib.Path("build/mutants").resolve()
    known = regress.read_known(pathlib.Path(".").resolve())

    # Share the compiler cache of make test, so that a mutant recompiles only
    # the C++ that its line changes
    regress.use_compiler_cache(pathlib.Path(".").resolve())
    passed = failed = 0

    # The unmutated tree must pass every run first. Runs that the last make test
    # in this tree already passed are taken from its results instead of run again.
    baseline = {}
    needed = sorted({row[6] for row in rows})
    if reuse:
        for run_name, (status, seconds) in regress.read_results(pathlib.Path("build/results.tsv")).items():
            if run_name in needed and status == "pass":
                baseline[run_name] = status
                regress.DURATIONS[run_name] = seconds
                print(f"baseline {run_name}: taken from build/results.tsv")
    missing = [run_name for run_name in needed if run_name not in baseline]
    if missing:
        baseline.update(regress.run_tests(pathlib.Path(".").resolve(), root / "baseline", missing,
                                          quiet=True))
    # A mutant that runs far longer than its baseline counts as a time-out. The
    # floor leaves a hung mutant time to reach its testbench's cycle watchdog,
    # which needs a minute or more for the unit runs on a loaded machine.
    timeouts = {}
    for run_name in needed:
        timeouts[run_name] = int(max(300, 10 * regress.DURATIONS.get(run_name, 60)))
        print(f"baseline {run_name}: {baseline.get(run_name)}, time-out {timeouts[run_name]} s")

    # Start the mutants of the largest test builds first
    test_of = {run[0]: name for name, folder, _ in regress.find_tests(pathlib.Path("."))
               for run in regress.read_runs(name, folder)}

    def build_size(row):
        obj = pathlib.Path("build") / test_of.get(row[6], row[6]) / "obj"
        return sum(path.stat().st_size for path in obj.glob("*.cpp"))

    outcomes = {}
    live_rows = sorted((row for row in rows if baseline.get(row[6]) == "pass"), key=build_size,
                       reverse=True)
    for row in rows:
        if baseline.get(row[6]) != "pass":
            outcomes[row[0]] = "baseline fails"
    with concurrent.futures.ThreadPoolExecutor(max_workers=regress.CORES) as pool:
        futures = [pool.submit(run_row, row, root, timeouts[row[6]]) for row in live_rows]
        for future in concurrent.futures.as_completed(futures):
            identifier, outcome = future.result()
            outcomes[identifier] = outcome
            row = next(r for r in rows if r[0] == identifier)
            print(f"{outcome:9} {identifier} {row[1]}:{row[2]} ({row[6]})", flush=True)
    for row in rows:
        outcome = outcomes[row[0]]
        if outcome == "killed":
            passed += 1
        elif row[0] in known:
            print(f"known failure: {row[0]} {outcome}  # {known[row[0]]}")
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def equiv():
    """Prove each mutant that has an eqy file in formal/ equivalent to the design."""
    rows = {row[0]: row for row in read_table()}
    failed = 0
    for config in sorted(pathlib.Path("formal").glob("mutant_*.eqy")):
        identifier = config.stem.split("_", 1)[1].upper()
        row = rows[identifier]
        work = pathlib.Path("build/equiv") / identifier
        if work.exists():
            shutil.rmtree(work)
        (work / "mutant").mkdir(parents=True)
        for source in list(pathlib.Path("rtl").glob("*.sv")) + list(pathlib.Path("formal").glob("*.sv")):
            shutil.copy2(source, work / source.name)
        shutil.copy2(config, work / config.name)
        tree = work / "tree"
        (tree / pathlib.Path(row[1]).parent).mkdir(parents=True)
        shutil.copy2(row[1], tree / row[1])
        reason = apply_row(row, tree)
        if reason:
            print(f"FAIL {identifier}: {reason}")
            failed += 1
            continue
        shutil.copy2(tree / row[1], work / "mutant" / pathlib.Path(row[1]).name)
        print(f"eqy {identifier}: {row[1]}:{row[2]} against {config}", flush=True)
        result = subprocess.run(["eqy", "-f", config.name, "-j", "2"], cwd=work,
                                capture_output=True, text=True)
        (work / "eqy.log").write_text(result.stdout + result.stderr)
        if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
            print(f"PASS {identifier} proved equivalent")
        else:
            print(f"FAIL {identifier} not proved (see {work / 'eqy.log'})")
            failed += 1
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("mode", choices=["draw", "run", "equiv"])
    parser.add_argument("count", nargs="?", type=int, default=0)
    parser.add_argument("--only", nargs="*", default=[], help="run only these mutant ids")
    parser.add_argument("--unit", help="draw only from the files of this unit or block")
    parser.add_argument("--run", help="test run of the new rows (default: the unit's first run)")
    parser.add_argument("--reuse-baseline", action="store_true",
                        help="take passing baseline runs from build/results.tsv of make test")
    args = parser.parse_args()
    if args.mode == "draw":
        if args.count <= 0:
            parser.error("draw needs a positive count")
        return draw(args.count, args.unit, args.run)
    if args.mode == "equiv":
        return equiv()
    return run(args.reuse_baseline, set(args.only))


if __name__ == "__main__":
    sys.exit(main())
