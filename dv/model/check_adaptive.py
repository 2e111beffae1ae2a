#!/usr/bin/env python3
"""Adaptive selection against the better fixed estimator in double precision"""

import argparse
import itertools
import sys

import numpy as np

import tce_model

MARGIN_DB = 0.5
FIXED = ("linear", "averaging", "dft", "lmmse")
DELAY_THRESHOLDS = (2, 4, 8, 15, 30, 45, 61, 90, 120, 240)


def collect(rng, case, snr_db, realizations, prbs=8, combs=(2, 4, 8)):
    """Per realization: measured SNR and delay spread, and the error power of every fixed estimator."""
    model, doppler = tce_model.CASES[case]
    delays = tce_model.CHANNELS[model][0]
    snr = 10.0 ** (snr_db / 10.0)
    first_sc = 48
    count_sc = 12 * prbs
    subcarriers = np.arange(first_sc, first_sc + count_sc)
    records = []
    for index in range(realizations):
        comb = combs[index % len(combs)]
        offset = int(rng.integers(0, comb))
        gains = tce_model.tap_gains(rng, model, 8, [0.0], doppler)
        channel = tce_model.response_from_taps(gains, delays, subcarriers)[0]
        positions = tce_model.pilot_positions(first_sc, count_sc, comb, offset)
        pilots = np.exp(1j * np.pi / 4 * (2 * rng.integers(0, 4, len(positions)) + 1))
        noise = (rng.normal(size=(len(positions), 8)) + 1j * rng.normal(size=(len(positions), 8)))
        received = channel[positions - first_sc] * pilots[:, None] + noise / np.sqrt(2.0 * snr)
        estimates = tce_model.ls_estimate(received, pilots)
        measured_snr, measured_delay = tce_model.measure(positions, estimates, comb)
        errors = []
        for name in FIXED:
            out, step, _ = tce_model.estimate_user(received, pilots, first_sc, count_sc, comb, offset,
                                                   estimator=name)
            out = out * tce_model.ramp(step, subcarriers)[:, None]
            errors.append(np.mean(np.abs(out - channel) ** 2))
        records.append((measured_snr, measured_delay, comb, prbs, np.array(errors)))
    return records


def classes(records, thresholds, delay_threshold):
    snr = np.array([record[0] for record in records])
    delay = np.array([record[1] for record in records])
    return 2 * sum((snr >= threshold).astype(int) for threshold in thresholds) + (delay >= delay_threshold)


def evaluate(points, thresholds, delay_threshold, class_map):
    """MSE in dB of every fixed estimator and of the adaptive choice, per grid point."""
    results = []
    for records in points:
        errors = np.array([record[4] for record in records])
        picks = []
        for record, klass in zip(records, classes(records, thresholds, delay_threshold)):
            code = (class_map >> (4 * klass)) & 15
            name = tce_model.POLICY_NAMES.get(code, "linear")
            if name == "dft" and record[3] < record[2]:
                name = "linear"
            picks.append(FIXED.index(name))
        adaptive = errors[np.arange(len(records)), picks].mean()
        results.append((10.0 * np.log10(errors.mean(axis=0)), 10.0 * np.log10(adaptive), picks))
    return results


def worst_excess(results):
    return max(adaptive - fixed.min() for fixed, adaptive, _ in results)


def tune(points, levels, delay_thresholds):
    """Thresholds, delay threshold and class map with the least worst excess over the points.

    Every class map is tried for every ordered set of three SNR thresholds
    drawn from levels (equal ones allowed) and every delay threshold.
    """
    errors = [np.array([record[4] for record in records]) for records in points]
    snr = [np.array([record[0] for record in records]) for records in points]
    delay = [np.array([record[1] for record in records]) for records in points]
    scale = np.array([1.0 / (len(error) * error.mean(axis=0).min()) for error in errors])
    halves = np.array(list(itertools.product(range(4), repeat=4)))
    bins = len(levels) + 1
    best = (np.inf, None)
    for delay_threshold in delay_thresholds:

        # Sum the errors per point, delay class and SNR bin, cumulative over the bins
        cumulative = np.zeros((len(points), 2, bins, 4))
        for index in range(len(points)):
            level = np.searchsorted(levels, snr[index], side="right")
            long_delay = (delay[index] >= delay_threshold).astype(int)
            np.add.at(cumulative[index], (long_delay, level), errors[index])
        cumulative = np.cumsum(cumulative, axis=2)
        total = cumulative[:, :, -1]

        # Try every class map for each set of SNR thresholds
        for low, middle, high in itertools.combinations_with_replacement(range(len(levels)), 3):
            below = [cumulative[:, :, low], cumulative[:, :, middle], cumulative[:, :, high]]
            per_snr = [below[0], below[1] - below[0], below[2] - below[1], total - below[2]]
            sums = np.stack([per_snr[klass // 2][:, klass % 2] for klass in range(8)], axis=1)
            first = sum(sums[:, klass, halves[:, klass]] for klass in range(4))
            second = sum(sums[:, 4 + klass, halves[:, klass]] for klass in range(4))
            ratio = (first[:, :, None] + second[:, None, :]) * scale[:, None, None]
            worst = ratio.max(axis=0)
            pick = np.unravel_index(np.argmin(worst), worst.shape)
            if worst[pick] < best[0]:
                codes = list(halves[pick[0]]) + list(halves[pick[1]])
                class_map = sum(int(code + 1) << (4 * klass) for klass, code in enumerate(codes))
                thresholds = (float(levels[low]), float(levels[middle]), float(levels[high]))
                best = (float(worst[pick]), (thresholds, delay_threshold, class_map))
    return 10.0 * np.log10(best[0]), best[1]


def report(label, grid, results, seed, realizations, thresholds, delay_threshold, class_map):
    """Print every point and return the number of points above the margin."""
    print(f"check_adaptive: {label} values on seed {seed}, {realizations} realizations a point, "
          f"thresholds {thresholds} dB, delay {delay_threshold}, class map 0x{class_map:08X}", flush=True)
    print(f"{'case':>10} {'SNR':>5} " + " ".join(f"{name:>9}" for name in FIXED)
          + f" {'adaptive':>9} {'excess':>7}", flush=True)
    misses = 0
    for (case, snr_db), (fixed, adaptive, picks) in zip(grid, results):
        excess = adaptive - fixed.min()
        verdict = "ok" if excess <= MARGIN_DB else "off"
        misses += verdict == "off"
        counts = ",".join(f"{FIXED[code]}:{picks.count(code)}" for code in sorted(set(picks)))
        print(f"{case:>10} {snr_db:5.1f} " + " ".join(f"{value:9.2f}" for value in fixed)
              + f" {adaptive:9.2f} {excess:7.2f}  {verdict}  {counts}", flush=True)
    print(f"{label}, seed {seed}: worst excess of adaptive over the better fixed estimator "
          f"{worst_excess(results):.2f} dB against {MARGIN_DB} dB, {misses} of {len(grid)} points off",
          flush=True)
    return misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, nargs="+", default=[2000], help="seeds to measure on")
    parser.add_argument("--realizations", type=int, default=60)
    parser.add_argument("--snr", type=float, nargs="*", default=tce_model.SNR_GRID_DB)
    parser.add_argument("--cases", nargs="*", default=list(tce_model.CASES))
    parser.add_argument("--tune-seed", type=int, nargs="+",
                        help="tune thresholds and class map on these seeds, pooled, first")
    parser.add_argument("--tune-step", type=float, default=2.5, help="SNR threshold step of the search, dB")
    parser.add_argument("--values", nargs=5, metavar=("T0", "T1", "T2", "DELAY", "MAP"),
                        help="measure these thresholds (dB), delay threshold and class map (hex)")
    parser.add_argument("--no-reset", action="store_true", help="leave out the reset values")
    parser.add_argument("--bank-delays", type=float, nargs=2, metavar=("SHORT", "LONG"),
                        help="design delays of the banks of delay classes 0 and 1, in us")
    args = parser.parse_args()
    if args.bank_delays:
        tce_model.BANK_DESIGN = [(snr_db, delay * 1.0e-6) for snr_db, _ in tce_model.BANK_DESIGN[::2]
                                 for delay in args.bank_delays]
        print(f"check_adaptive: bank delays {args.bank_delays} us", flush=True)
    grid = [(case, snr_db) for case in args.cases for snr_db in args.snr]
    settings = []
    if not args.no_reset:
        settings.append(("reset", tce_model.SNR_THRESHOLDS_DB, tce_model.DELAY_THRESHOLD, tce_model.CLASS_MAP))
    if args.values:
        thresholds = tuple(float(value) for value in args.values[:3])
        settings.append(("given", thresholds, int(args.values[3]), int(args.values[4], 16)))

    # Tune on seeds of their own
    if args.tune_seed:
        points = [[] for _ in grid]
        for seed in args.tune_seed:
            rng = np.random.default_rng(seed)
            print(f"check_adaptive: drawing tuning seed {seed}", flush=True)
            for index, (case, snr_db) in enumerate(grid):
                points[index] += collect(rng, case, snr_db, args.realizations)
        print(f"check_adaptive: tuning on {len(grid)} points, {len(points[0])} realizations a point", flush=True)
        levels = np.arange(-5.0, 30.0 + args.tune_step / 2, args.tune_step)
        score, (thresholds, delay_threshold, class_map) = tune(points, levels, DELAY_THRESHOLDS)
        print(f"tuned: thresholds {thresholds} dB, delay {delay_threshold}, class map 0x{class_map:08X}, "
              f"worst excess {score:.2f} dB on the tuning seed", flush=True)
        settings.append(("tuned", thresholds, delay_threshold, class_map))

    # Measure every setting on the other seeds
    misses = 0
    for seed in args.seed:
        rng = np.random.default_rng(seed)
        print(f"check_adaptive: drawing seed {seed}", flush=True)
        points = [collect(rng, case, snr_db, args.realizations) for case, snr_db in grid]
        for label, thresholds, delay_threshold, class_map in settings:
            results = evaluate(points, thresholds, delay_threshold, class_map)
            missed = report(label, grid, results, seed, args.realizations, thresholds, delay_threshold,
                            class_map)
            if label == settings[-1][0]:
                misses += missed
    print(("PASS" if misses == 0 else "FAIL") + f" check_adaptive ({misses} points off)", flush=True)
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
