#!/usr/bin/env python3
"""Monte-Carlo check of the double-precision model against the closed-form MSE terms."""

import sys

import numpy as np

import tce_model


def measure(comb, realizations, rng, sigma=0.1, prbs=4):
    count_sc = 12 * prbs
    positions = tce_model.pilot_positions(0, count_sc, comb, 0)
    sums = np.zeros(3)
    counts = np.zeros(3)
    for _ in range(realizations):
        gain = (rng.normal() + 1j * rng.normal()) / np.sqrt(2)
        noise = sigma * (rng.normal(size=len(positions)) + 1j * rng.normal(size=len(positions))) / np.sqrt(2)
        estimate = tce_model.interpolate(positions, (gain + noise)[:, None], 0, count_sc)[:, 0]
        error = np.abs(estimate - gain) ** 2
        sc = np.arange(count_sc)
        classes = np.where(np.isin(sc, positions), 0, np.where(sc > positions[-1], 2, 1))
        for cls in range(3):
            sums[cls] += error[classes == cls].sum()
            counts[cls] += (classes == cls).sum()
    return sums / counts / sigma ** 2


def main():
    rng = np.random.default_rng(1)
    failed = 0
    for comb in (2, 4, 8):
        measured = measure(comb, 4000, rng)
        for name, value, theory in zip(("pilot", "interpolated", "extrapolated"), measured,
                                       tce_model.noise_terms(comb)):
            ok = abs(value / theory - 1.0) < 0.05
            failed += not ok
            print(f"D={comb} {name}: {value:.4f} against {theory:.4f} {'ok' if ok else 'off'}", flush=True)
    print(("PASS" if failed == 0 else "FAIL") + " model_mse")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
