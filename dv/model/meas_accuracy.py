#!/usr/bin/env python3
"""Range and accuracy of the SNR and delay spread measurement in double precision"""

import argparse
import sys

import numpy as np

import tce_model

SIZES = (1, 2, 8, 32, 273)
SNRS = (-5, 10, 30)
COMBS = (2, 8)
CASES = ("ped_a_3", "veh_b_120", "sui_5")


def measure(positions, estimates, spacing, multi=False):
    """States and values of one stream, as the SNR and delay spread section defines them."""
    p0 = pw = 0.0
    lag1 = lag2 = 0j
    triples = 0
    anchor = previous = None
    run = False
    for index in range(len(positions)):
        if anchor is None:
            anchor, run = index, False
            continue
        gap = positions[index] - positions[anchor]
        if gap == spacing:
            if run:
                h0, h1, h2 = estimates[index], estimates[anchor], estimates[previous]
                p0 += np.vdot(h0, h0).real
                pw += (np.vdot(h0, h0) + 4 * np.vdot(h1, h1) + np.vdot(h2, h2)).real
                lag1 += np.vdot(h1, h0) + np.vdot(h2, h1)
                lag2 += np.vdot(h2, h0)
                triples += 1
            previous, anchor, run = anchor, index, True
        elif gap > spacing:
            anchor, run = index, False
    if triples == 0:
        return ("none", 0.0), ("none", 0.0)
    den = pw - 4 * abs(lag1) + 2 * abs(lag2)
    num = 6 * p0 - den
    if den <= 0:
        snr = ("high", 50.0)
    elif num <= 0:
        snr = ("low", -20.0)
    else:
        value = 10 * np.log10(num / den) - (10 * np.log10(4.0) if multi else 0.0)
        snr = ("high", 50.0) if value > 50 else ("low", -20.0) if value < -20 else ("valid", value)
    a1, a2 = abs(lag1) / 2, abs(lag2)
    if a1 > 0 and (a2 == 0 or a1 >= 64 * a2):
        spread = ("high", 1085.0 / spacing)
    elif a1 <= a2:
        spread = ("valid", 0.0)
    else:
        spread = ("valid", 4096 * np.sqrt(np.log(a1 / a2) / 3) / (np.sqrt(2) * np.pi) / spacing)
    return snr, spread


def cell(rng, case, snr_db, prbs, comb, realizations):
    model, doppler = tce_model.CASES[case]
    delays = tce_model.CHANNELS[model][0]
    first = 48
    count = 12 * prbs
    subcarriers = np.arange(first, first + count)
    snr = 10.0 ** (snr_db / 10.0)
    errors = []
    spreads = []
    flagged = 0
    for _ in range(realizations):
        gains = tce_model.tap_gains(rng, model, 8, [0.0], doppler)
        channel = tce_model.response_from_taps(gains, delays, subcarriers)[0]
        positions = tce_model.pilot_positions(first, count, comb, 0)
        noise = rng.normal(size=(len(positions), 8)) + 1j * rng.normal(size=(len(positions), 8))
        estimates = channel[positions - first] + noise / np.sqrt(2.0 * snr)
        estimates = estimates * np.exp(-2j * np.pi * 30e3 * 0.5e-6 * positions)[:, None]
        (snr_state, snr_value), (spread_state, spread_value) = measure(positions, estimates, comb)
        if snr_state == "valid":
            errors.append(snr_value - snr_db)
        else:
            flagged += 1
        if spread_state == "valid":
            spreads.append(spread_value)
    return errors, spreads, flagged


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--realizations", type=int, default=40)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    print("meas_accuracy: case comb PRB SNR(dB) mean(dB) sd(dB) not-valid spread(units)", flush=True)
    for case in CASES:
        for comb in COMBS:
            for prbs in SIZES:
                for snr_db in SNRS:
                    count = args.realizations if prbs < 100 else max(4, args.realizations // 5)
                    errors, spreads, flagged = cell(rng, case, snr_db, prbs, comb, count)
                    mean = f"{np.mean(errors):6.2f}" if errors else "     -"
                    spread = f"{np.mean(spreads):6.1f}" if spreads else "     -"
                    deviation = f"{np.std(errors):5.2f}" if errors else "    -"
                    print(f"meas_accuracy: {case:9s} {comb} {prbs:3d} {snr_db:3d} {mean} {deviation}"
                          f" {flagged:3d}/{count:<3d} {spread}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
