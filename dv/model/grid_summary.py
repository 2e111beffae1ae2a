#!/usr/bin/env python3
"""Summary of the faded grid against targets 2 and 3"""

import collections
import sys

FIXED = ("linear", "averaging", "dft", "lmmse")
TARGET2_DB = 0.25
TARGET3_DB = 0.5


def main():
    path = sys.argv[1] if len(sys.argv) > 1 else "build/mse_grid/results.tsv"
    block = collections.defaultdict(dict)
    worst = collections.defaultdict(float)
    with open(path) as handle:
        for line in handle:
            case, policy, snr, mse_block, _, difference, _ = line.rstrip("\n").split("\t")
            block[(case, float(snr))][policy] = float(mse_block)
            worst[policy] = max(worst[policy], abs(float(difference)))
    failed = 0

    # Target 2 per estimator
    for policy, value in sorted(worst.items()):
        verdict = "ok" if value <= TARGET2_DB else "off"
        failed += verdict == "off"
        print(f"target 2, {policy}: largest difference from the model {value:.3f} dB  {verdict}", flush=True)

    # Target 3 where the adaptive runs and at least one fixed estimator ran
    excesses = []
    for (case, snr), mses in sorted(block.items()):
        fixed = [mses[name] for name in FIXED if name in mses]
        if "adaptive" in mses and fixed:
            excess = mses["adaptive"] - min(fixed)
            excesses.append(excess)
            verdict = "ok" if excess <= TARGET3_DB else "off"
            failed += verdict == "off"
            print(f"target 3, {case} {snr:5.1f} dB: adaptive {mses['adaptive']:.2f} dB, better fixed "
                  f"{min(fixed):.2f} dB, excess {excess:.2f} dB  {verdict}", flush=True)
    if excesses:
        print(f"target 3: worst excess {max(excesses):.2f} dB over {len(excesses)} points", flush=True)
    else:
        print("target 3: not measured, the grid has no adaptive run beside a fixed one", flush=True)
    print(("PASS" if failed == 0 else "FAIL") + " grid_summary", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
