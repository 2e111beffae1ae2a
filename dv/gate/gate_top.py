#!/usr/bin/env python3
"""Top-level run with one unit's synthesized netlist in place of its RTL."""

import argparse
import os
import pathlib
import re
import subprocess
import sys
import zlib

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--timescale", "1ns/1ps", "--x-assign", "unique", "--x-initial", "unique",
    "-CFLAGS", "-O1", "--output-groups", "8",
]
CELL_LIBS = [
    "asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib",
]


def step(text):
    print(f"gate-top: {text}", flush=True)


def read_list(tree, path):
    """Return the lines of a file list with nested -f lists expanded."""
    lines = []
    for line in (tree / path).read_text().splitlines():
        line = line.strip()
        if line.startswith("-f "):
            lines += read_list(tree, line[3:].strip())
        elif line:
            lines.append(line)
    return lines


def write_cells(flow_home, path):
    """Write Verilator-readable cell models from the liberty functions."""
    libs = [str(pathlib.Path(flow_home) / "platforms/asap7/lib/NLDM" / name)
            for name in CELL_LIBS]
    script = f"read_liberty -ignore_miss_func {' '.join(libs)}; write_verilog -noattr {path}"
    subprocess.run(["yosys", "-q", "-p", script], check=True)


def write_netlist(netlist, unit, path):
    """Copy the netlist with its top renamed, so that a wrapper can take the name."""
    text = pathlib.Path(netlist).read_text()
    header = re.compile(r"^module\s+" + re.escape(unit) + r"\s*\(", re.M)
    if not header.search(text):
        sys.exit(f"gate-top: FAIL, no module {unit} in {netlist}")
    path.write_text(header.sub(f"module {unit}_gates(", text, count=1))


def write_wrapper(tree, unit, path):
    """Give the netlist the RTL's own header, parameters and port types."""
    source = (tree / "rtl" / f"{unit}.sv").read_text()
    start = source.find(f"module {unit}")
    end = re.search(r"^\);\s*$", source[start:], re.M)
    if start < 0 or not end:
        sys.exit(f"gate-top: FAIL, no module header in rtl/{unit}.sv")
    header = source[start:start + end.end()]
    path.write_text(f"// Netlist of {unit} behind its RTL header\n{header}\n\n"
                    f"  {unit}_gates u_gates (.*);\n\nendmodule\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", default="top_layout", help="folder under dv/")
    parser.add_argument("--run", default="layout_clean")
    parser.add_argument("--work", required=True)
    parser.add_argument("--jobs", default="3")
    args = parser.parse_args()
    tree = pathlib.Path.cwd()
    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)

    # Find the run's plusargs
    plusargs = None
    for line in (tree / "dv" / args.test / "runs.txt").read_text().splitlines():
        fields = line.split("#", 1)[0].split()
        if fields and fields[0] == args.run:
            plusargs = fields[1:]
    if plusargs is None:
        sys.exit(f"gate-top: FAIL, no run {args.run} in dv/{args.test}/runs.txt")

    # Write the cell models, the renamed netlist and its wrapper
    step("cell models from the ASAP7 liberty files")
    write_cells(os.environ["FLOW_HOME"], work / "cells.v")
    step(f"{args.unit} netlist {args.netlist}")
    write_netlist(args.netlist, args.unit, work / "netlist.v")
    write_wrapper(tree, args.unit, work / "wrapper.sv")

    # Swap the unit's RTL files for the netlist in the test's file list
    unit_file = re.compile(r"^rtl/" + re.escape(args.unit) + r"(_(?!pkg\b)\w+)?\.sv$")
    entries = read_list(tree, f"dv/{args.test}/tb.f")
    dropped = [entry for entry in entries if unit_file.match(entry)]
    kept = [entry for entry in entries if not unit_file.match(entry)]

    # Drop the stream checks of a whole-block netlist, because they bind to
    # nets inside tce_top that the netlist does not keep
    if args.unit == "tce_top":
        kept = [entry for entry in kept if not entry.endswith("tce_stream_bind.sv")]
    step("RTL left out: " + " ".join(dropped))
    macros = sorted(str(path.relative_to(tree)) for path in (tree / "rtl/macros").glob("*.sv"))
    first_tb = next(index for index, entry in enumerate(kept) if entry.startswith("dv/"))
    files = (kept[:first_tb] + macros + [str(work / "cells.v"), str(work / "netlist.v"),
                                          str(work / "wrapper.sv")] + kept[first_tb:])
    (work / "tb.f").write_text("\n".join(files) + "\n")

    # Build the testbench
    step(f"building dv/{args.test} with Verilator")
    with open(work / "build.log", "w") as log:
        result = subprocess.run(["verilator", *VERILATOR_FLAGS, "-j", args.jobs,
                                 "--Mdir", str(work / "obj"), "--top-module", "tb_top",
                                 "rtl/tce_lint.vlt", "-f", str(work / "tb.f")],
                                stdout=log, stderr=subprocess.STDOUT, check=False)
    if result.returncode != 0:
        print(f"gate-top: FAIL, build failed, see {work / 'build.log'}")
        return 1

    # Run it with the seed that make test gives the run
    seed = zlib.crc32(args.run.encode()) % 1000000 + 1
    step(f"running {args.run} (seed {seed})")
    with open(work / f"{args.run}.log", "w") as log:
        result = subprocess.run([str(work / "obj" / "Vtb_top"), "+verilator+rand+reset+2",
                                 f"+verilator+seed+{seed}", *plusargs],
                                stdout=log, stderr=subprocess.STDOUT, check=False)
    lines = (work / f"{args.run}.log").read_text(errors="replace").splitlines()
    passed = (result.returncode == 0 and any(line.startswith("PASS") for line in lines)
              and not any(line.startswith("FAIL") for line in lines))
    print("\n".join(lines[-5:]))
    print(f"gate-top: {'PASS' if passed else 'FAIL'} {args.run} with the {args.unit} netlist")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
