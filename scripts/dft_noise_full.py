#!/usr/bin/env python3
"""Run the DFT smoothing noise term over many realizations in parallel parts.

Each part runs the dft_noise test of the top-level testbench with its own
seed. The sums of the parts are combined into one figure, which must lie
within 5% of L/P_t. A part that is missing, fails or prints no figure fails
the whole check.
"""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time

SLOT_REALIZATIONS = 128
FIRST_SEED = 6501
TOLERANCE = 0.05
FIGURE = re.compile(r"smoothing noise term ([0-9.]+) of sigma\^2, L/P_t ([0-9.]+), "
                    r"ratio [0-9.]+ over (\d+) samples")


def run_part(binary, out, index, realizations, timeout):
    """Run one part and return (index, log path, seconds, return code)."""
    log = out / f"part{index}.log"
    command = [str(binary), "+verilator+rand+reset+2", "+test=dft_noise",
               f"+seed={FIRST_SEED + index}", f"+realizations={realizations}"]
    start = time.time()
    with open(log, "w") as handle:
        try:
            code = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout, check=False).returncode
        except subprocess.TimeoutExpired:
            handle.write(f"\nFAIL: part {index} stopped after {timeout} s\n")
            code = -1
    return index, log, time.time() - start, code


def read_part(log):
    """Return (measured, expected, samples) of a passing part, or None."""
    text = log.read_text(errors="replace") if log.exists() else ""
    passed = any(line.startswith("PASS") for line in text.splitlines())
    found = FIGURE.findall(text)
    if not passed or not found:
        return None
    measured, expected, samples = found[-1]
    return float(measured), float(expected), int(samples)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--binary", default="build/top/obj/Vtb_top")
    parser.add_argument("--out", default="build/dft_noise_full")
    parser.add_argument("--realizations", type=int, default=20480)
    parser.add_argument("--parts", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=4, help="parts run at once")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds a part")
    args = parser.parse_args()

    per_part = args.realizations // args.parts
    if per_part * args.parts != args.realizations or per_part % SLOT_REALIZATIONS:
        print(f"FAIL: {args.realizations} realizations do not split into {args.parts} parts "
              f"of whole slots ({SLOT_REALIZATIONS} realizations a slot)")
        return 1
    binary = pathlib.Path(args.binary)
    if not binary.exists():
        print(f"FAIL: {binary} is missing, build the top level first")
        return 1
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for old in out.glob("part*.log"):
        old.unlink()

    # Run the parts
    print(f"dft-noise-full: {args.parts} parts of {per_part} realizations, "
          f"{args.jobs} at once, seeds {FIRST_SEED} to {FIRST_SEED + args.parts - 1}", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_part, binary, out, index, per_part, args.timeout)
                   for index in range(args.parts)]
        for future in concurrent.futures.as_completed(futures):
            index, log, seconds, code = future.result()
            part = read_part(log)
            state = "no figure" if part is None else f"{part[0] / part[1]:.4f} of L/P_t"
            print(f"part {index}: exit {code}, {seconds:.0f} s, {state}", flush=True)

    # Combine the parts, weighted by their sample counts
    total = 0.0
    samples = 0
    expected = None
    missing = []
    for index in range(args.parts):
        part = read_part(out / f"part{index}.log")
        if part is None:
            missing.append(index)
            continue
        measured, part_expected, count = part
        if expected is not None and part_expected != expected:
            print(f"FAIL: part {index} expects L/P_t {part_expected}, the others {expected}")
            return 1
        expected = part_expected
        total += measured * count
        samples += count
    if missing or samples == 0:
        print(f"FAIL: no passing figure from parts {missing} (logs in {out})")
        return 1
    ratio = total / samples / expected
    print(f"dft-noise-full: smoothing noise term {total / samples:.6f} of sigma^2, "
          f"L/P_t {expected:.6f}, ratio {ratio:.5f} over {samples} samples "
          f"({args.realizations} realizations)")
    if abs(ratio - 1.0) > TOLERANCE:
        print("FAIL: smoothing noise term off L/P_t by more than 5%")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
