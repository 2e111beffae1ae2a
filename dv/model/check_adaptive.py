#!/usr/bin/env python3
"""Adaptive selection against the better fixed estimator in double precision"""

import argparse
import sys

import numpy as np

import tce_model

MARGIN_DB = 0.5
FIXED = ("linear", "averaging", "dft", "lmmse")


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


def tune(points):
    """Search thresholds, delay threshold and every class map for the least worst excess."""
    maps = np.array(np.meshgrid(*[np.arange(4)] * 8, indexing="ij")).reshape(8, -1).T
    best = (np.inf, None)
    levels = np.arange(-5.0, 30.1, 5.0)
    errors = [np.array([record[4] for record in records]) for records in points]
    floors = np.array([10.0 * np.log10(error.mean(axis=0)).min() for error in errors])
    for low in levels:
        for middle in levels[levels > low]:
            for high in levels[levels > middle]:
                for delay_threshold in (30, 61, 120, 240):
                    sums = np.zeros((len(points), 8, 4))
                    for index, records in enumerate(points):
                        labels = classes(records, (low, middle, high), delay_threshold)
                        for klass in np.unique(labels):
                            sums[index, klass] = errors[index][labels == klass].sum(axis=0)
                    totals = np.zeros((len(points), len(maps)))
                    for klass in range(8):
                        totals += sums[:, klass, maps[:, klass]]
                    counts = np.array([len(records) for records in points])[:, None]
                    excess = (10.0 * np.log10(totals / counts) - floors[:, None]).max(axis=0)
                    pick = int(np.argmin(excess))
                    if excess[pick] < best[0]:
                        class_map = sum(int(code + 1) << (4 * klass) for klass, code in enumerate(maps[pick]))
                        best = (float(excess[pick]), ((low, middle, high), delay_threshold, class_map))
    return best


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=2000)
    parser.add_argument("--realizations", type=int, default=60)
    parser.add_argument("--snr", type=float, nargs="*", default=tce_model.SNR_GRID_DB)
    parser.add_argument("--cases", nargs="*", default=list(tce_model.CASES))
    parser.add_argument("--tune-seed", type=int, help="tune thresholds and class map on this seed first")
    parser.add_argument("--bank-delays", type=float, nargs=2, metavar=("SHORT", "LONG"),
                        help="design delays of the banks of delay classes 0 and 1, in us")
    args = parser.parse_args()
    if args.bank_delays:
        tce_model.BANK_DESIGN = [(snr_db, delay * 1.0e-6) for snr_db, _ in tce_model.BANK_DESIGN[::2]
                                 for delay in args.bank_delays]
        print(f"check_adaptive: bank delays {args.bank_delays} us", flush=True)
    grid = [(case, snr_db) for case in args.cases for snr_db in args.snr]
    thresholds = tce_model.SNR_THRESHOLDS_DB
    delay_threshold = tce_model.DELAY_THRESHOLD
    class_map = tce_model.CLASS_MAP

    # Tune on one seed
    if args.tune_seed is not None:
        rng = np.random.default_rng(args.tune_seed)
        print(f"check_adaptive: tuning on seed {args.tune_seed}, {len(grid)} points", flush=True)
        points = [collect(rng, case, snr_db, args.realizations) for case, snr_db in grid]
        score, (thresholds, delay_threshold, class_map) = tune(points)
        print(f"tuned: thresholds {thresholds} dB, delay {delay_threshold}, class map 0x{class_map:08X}, "
              f"worst excess {score:.2f} dB on the tuning seed", flush=True)

    # Measure on another seed, with the reset values and with the tuned ones
    rng = np.random.default_rng(args.seed)
    points = [collect(rng, case, snr_db, args.realizations) for case, snr_db in grid]
    settings = [("reset", tce_model.SNR_THRESHOLDS_DB, tce_model.DELAY_THRESHOLD, tce_model.CLASS_MAP)]
    if args.tune_seed is not None:
        settings.append(("tuned", thresholds, delay_threshold, class_map))
    misses = 0
    for label, thresholds, delay_threshold, class_map in settings:
        print(f"check_adaptive: {label} values on seed {args.seed}, {args.realizations} realizations a point, "
              f"thresholds {thresholds} dB, delay {delay_threshold}, class map 0x{class_map:08X}", flush=True)
        print(f"{'case':>10} {'SNR':>5} " + " ".join(f"{name:>9}" for name in FIXED)
              + f" {'adaptive':>9} {'excess':>7}", flush=True)
        results = evaluate(points, thresholds, delay_threshold, class_map)
        for (case, snr_db), (fixed, adaptive, picks) in zip(grid, results):
            excess = adaptive - fixed.min()
            verdict = "ok" if excess <= MARGIN_DB else "off"
            misses += verdict == "off" and label == settings[-1][0]
            counts = ",".join(f"{FIXED[code]}:{picks.count(code)}" for code in sorted(set(picks)))
            print(f"{case:>10} {snr_db:5.1f} " + " ".join(f"{value:9.2f}" for value in fixed)
                  + f" {adaptive:9.2f} {excess:7.2f}  {verdict}  {counts}", flush=True)
        print(f"{label}: worst excess of adaptive over the better fixed estimator {worst_excess(results):.2f} dB "
              f"against {MARGIN_DB} dB", flush=True)
    print(("PASS" if misses == 0 else "FAIL") + f" check_adaptive ({misses} points off)", flush=True)
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
