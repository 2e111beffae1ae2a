#!/usr/bin/env python3
"""Adaptive choice by predicted MSE against the better fixed estimator in double precision"""

import argparse
import collections
import multiprocessing
import pathlib
import pickle
import sys
import zlib

import numpy as np

import tce_model

MARGIN_DB = 0.5
HIGH_SNR_DB = 10.0
FIT_TARGET_DB = 0.2
FIT_WEIGHT = 0.01
FIT_SWEEPS = 3
FIXED = ("linear", "averaging", "dft", "lmmse")
GRID_SIZES = (12, 144)
GRID_PORTS = (1, 2, 4)
DERIVE_SIZES = (2, 8, 12, 144)
TABLE = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases" / "est_rule.txt"
BANKS = tce_model.design_banks()
LMMSE_GAINS = tce_model.bank_gains_db(BANKS)


def port_shifts(rng, ports):
    """Effective shifts of one user's ports, orthogonal over a block of four pilots."""
    base = int(rng.integers(0, 8))
    spacing = {1: 8, 2: 4, 3: 2, 4: 2}[ports]
    return [(base + spacing * port) % 8 for port in range(ports)]


def realization(rng, case, snr_db, prbs, ports, comb, noiseless, bank_spread=tce_model.BANK_SPREAD, rounded=False):
    """Measurements and the error of every fixed estimator for one pilot symbol of one user."""
    model, doppler = tce_model.CASES[case]
    delays = tce_model.CHANNELS[model][0]
    first_sc = 48
    count_sc = 12 * prbs
    offset = int(rng.integers(0, comb))
    shifts = port_shifts(rng, ports)
    subcarriers = np.arange(first_sc, first_sc + count_sc)
    channels = [tce_model.response_from_taps(tce_model.tap_gains(rng, model, 8, [0.0], doppler), delays,
                                             subcarriers)[0] for _ in shifts]
    positions = tce_model.pilot_positions(first_sc, count_sc, comb, offset)
    pilots = np.exp(1j * np.pi / 4 * (2 * rng.integers(0, 4, len(positions)) + 1))
    clean = sum(channel[positions - first_sc] * (pilots * tce_model.code(shift, len(positions)))[:, None]
                for channel, shift in zip(channels, shifts))
    sigma = 10.0 ** (-snr_db / 20.0)
    noise = (rng.normal(size=clean.shape) + 1j * rng.normal(size=clean.shape)) * sigma / np.sqrt(2.0)
    received = clean + noise

    # Measure every port as the measurement pass does and combine them for the user
    measured = []
    for shift in shifts:
        own = received / pilots[:, None] * np.conj(tce_model.code(shift, len(positions)))[:, None]
        if ports == 1:
            measured.append(tce_model.measure_states(positions, own, comb))
        else:
            places, values = tce_model.despread(own, positions, comb)
            measured.append(tce_model.measure_states(places, values, 4 * comb, True))
    user = tce_model.user_states(measured)
    _, _, bank = tce_model.choose_by_mse(user, comb, ports > 1, prbs, np.zeros((96, 4), int), LMMSE_GAINS,
                                         bank_spread=bank_spread)

    # Bank of the delay spread rounded to whole units, as the block reads it
    whole = user[:3] + (None if user[3] is None else float(np.floor(user[3] + 0.5)),)
    _, _, rounded_bank = tce_model.choose_by_mse(whole, comb, ports > 1, prbs, np.zeros((96, 4), int), LMMSE_GAINS,
                                                 bank_spread=bank_spread)

    # Run every fixed estimator, and on the noiseless samples for the bias
    errors, biases = [], []
    step = None
    for name in FIXED:
        outs, step, _ = tce_model.estimate_group(received, pilots, first_sc, count_sc, comb, offset, shifts, name,
                                                 step, BANKS, bank)
        errors.append(np.mean([np.mean(np.abs(out * tce_model.ramp(step, subcarriers)[:, None] - channel) ** 2)
                               for out, channel in zip(outs, channels)]))
        if noiseless:
            outs, _, _ = tce_model.estimate_group(clean, pilots, first_sc, count_sc, comb, offset, shifts, name,
                                                  step, BANKS, bank)
            biases.append(np.mean([np.mean(np.abs(out * tce_model.ramp(step, subcarriers)[:, None] - channel) ** 2)
                                   for out, channel in zip(outs, channels)]))
    rounded_error = errors[3]
    if rounded and ports == 1 and rounded_bank != bank:
        outs, _, _ = tce_model.estimate_group(received, pilots, first_sc, count_sc, comb, offset, shifts, "lmmse",
                                              step, BANKS, rounded_bank)
        rounded_error = np.mean(np.abs(outs[0] * tce_model.ramp(step, subcarriers)[:, None] - channels[0]) ** 2)
    return {"measured": user, "comb": comb, "ports": ports, "prbs": prbs, "bank": bank, "snr_db": snr_db,
            "errors": np.array(errors), "biases": np.array(biases), "rounded_lmmse": rounded_error}


def draw_point(job):
    """Every realization of one grid point, combs in turn, from a generator of the seed and point."""
    seed, index, case, snr_db, prbs, ports, count, noiseless, bank_spread, rounded = job
    rng = np.random.default_rng([seed, index])
    combs = [comb for comb in tce_model.COMBS if ports == 1 or 12 * prbs // comb >= 4]
    return [realization(rng, case, snr_db, prbs, ports, combs[k % len(combs)], noiseless, bank_spread, rounded)
            for k in range(count)]


def draw(seed, points, realizations, noiseless, workers, cache=None, bank_spread=tce_model.BANK_SPREAD,
         rounded=False):
    """Realizations of every point, kept in the cache folder when one is given."""
    key = f"{seed}_{realizations}_{int(noiseless)}_{zlib.crc32(repr(points).encode()):08x}"
    key += "_class" if bank_spread is None else f"_bank{bank_spread:g}"

    # Keep draws apart from those of the earlier scoring in double precision, whose banks differ
    key += "_rule16"
    if rounded:
        key += "_rounded"
    path = pathlib.Path(cache) / f"draw_{key}.pickle" if cache else None
    if path and path.exists():
        print(f"check_adaptive: seed {seed} taken from {path}", flush=True)
        return pickle.loads(path.read_bytes())
    jobs = [(seed, index, case, snr_db, prbs, ports, realizations, noiseless, bank_spread, rounded)
            for index, (case, snr_db, prbs, ports) in enumerate(points)]
    with multiprocessing.Pool(workers) as pool:
        result = pool.map(draw_point, jobs)
    if path:
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_bytes(pickle.dumps(result))
    return result


def band_of(measured, bands):
    """SNR band whose bias table a user takes, 0 when the table has one band."""
    snr_state, snr = measured[:2]
    if bands == 1 or snr_state in ("none", "low"):
        return 0
    return tce_model.snr_band(snr, snr_state)


def cell_of(record, bands=1):
    """Bias index of a realization, or None where the user falls back for want of a measurement."""
    snr_state, _, ds_state, delay = record["measured"]
    if snr_state in ("none", "low") or ds_state == "none":
        return None
    multi = record["ports"] > 1
    spacing = 4 * record["comb"] if multi else record["comb"]
    spread = tce_model.spread_class(delay, ds_state, spacing)
    return 96 * band_of(record["measured"], bands) + tce_model.bias_index(record["comb"], multi, record["prbs"], spread)


def noise_power(record, name):
    """Noise term of the rule for one estimator of a realization, as a power."""
    snr_state, snr, _, _ = record["measured"]
    if snr_state == "high":
        return 0.0
    comb = record["comb"]
    gain = tce_model.gain_db(name, comb, record["ports"] > 1, record["prbs"],
                             lmmse_gain_db=LMMSE_GAINS[record["bank"], tce_model.comb_class(comb)])
    return 10.0 ** ((gain - snr) / 10.0)


def derive(point_records, method, bands=1):
    """Bias bytes a[index][estimator] from the mean MSE above the noise term in each cell.

    With method "noiseless" the part above the noise term is the error of the
    same estimator on the noiseless samples, which is exact for every one of
    them because each is linear in its input. "noiseless-high" takes the same
    error from the realizations measured at HIGH_SNR_DB or more only, where
    the spread class follows the channel and the LMMSE bank is the one
    designed for little noise, and "lmmse-high" does so for LMMSE alone,
    whose bias depends on the bank. With "excess" it is the error on the noisy
    samples less the rule's noise term at the measured SNR. A
    cell without realizations takes the nearest spread class, then the
    nearest size class, of the same comb and port class, and with several
    SNR bands the nearest band after that. "fit" starts from
    the "noiseless" table and then moves each byte to where the adaptive
    choice comes closest to the better fixed estimator over the points.
    """
    records = [record for point in point_records for record in point]
    sums = np.zeros((96 * bands, 4))
    counts = np.zeros((96 * bands, 4))
    for record in records:
        index = cell_of(record, bands)
        if index is None:
            continue
        high = record["measured"][1] >= HIGH_SNR_DB
        for column, name in enumerate(FIXED):
            if method == "noiseless-high" and not high:
                continue
            if method == "lmmse-high" and name == "lmmse" and not high:
                continue
            counts[index, column] += 1
            if method in ("noiseless", "noiseless-high", "lmmse-high", "fit"):
                sums[index, column] += record["biases"][column]
            else:
                sums[index, column] += record["errors"][column] - noise_power(record, name)
    table = np.zeros((96 * bands, 4), int)
    for index in range(96 * bands):
        band, base = index // 96, index % 96 & ~15
        zc, sc = (index >> 2) & 3, index & 3
        order = sorted(((other_band, other) for other_band in range(bands) for other in range(16)),
                       key=lambda item: (abs(item[0] - band), abs((item[1] >> 2) - zc), abs((item[1] & 3) - sc), item))
        for column in range(4):
            source = next((96 * other_band + base + other for other_band, other in order
                           if counts[96 * other_band + base + other, column]), None)
            if source is None:
                continue
            mean = max(sums[source, column] / counts[source, column], 10.0 ** (-63.75 / 10.0))
            table[index, column] = int(np.clip(np.round(-40.0 * np.log10(mean)), 0, 255))
    if method == "fit":
        table = fit(point_records, table)
    return table, counts[:, 0]


def fit(point_records, table):
    """Move every bias byte, cell by cell, to lower the excess of the adaptive choice over the points.

    Each point costs max(0, excess - FIT_TARGET_DB)^2 plus FIT_WEIGHT times
    its excess, so the worst points count most. A user that falls back for
    want of a measurement keeps its choice whatever the table.
    """
    records = [record for point in point_records for record in point]
    point = np.concatenate([np.full(len(records_of), index) for index, records_of in enumerate(point_records)])
    errors = np.array([record["errors"] for record in records])
    cells = np.array([-1 if cell_of(record) is None else cell_of(record) for record in records])
    high = np.array([record["measured"][0] == "high" for record in records])
    noise = np.zeros((len(records), 4))
    available = np.zeros((len(records), 4), bool)
    fixed_pick = np.zeros(len(records), int)
    for row, record in enumerate(records):
        multi = record["ports"] > 1
        available[row] = [True, True, record["prbs"] >= record["comb"], not multi]
        if cells[row] < 0:
            name, _, _ = tce_model.choose_by_mse(record["measured"], record["comb"], multi, record["prbs"], table,
                                                 LMMSE_GAINS)
            fixed_pick[row] = FIXED.index(name)
            continue
        for column, name in enumerate(FIXED):
            noise[row, column] = tce_model.gain_db(
                name, record["comb"], multi, record["prbs"],
                lmmse_gain_db=LMMSE_GAINS[record["bank"], tce_model.comb_class(record["comb"])]) - record["measured"][1]
    count = len(point_records)
    best = np.stack([np.bincount(point, errors[:, column], minlength=count) for column in range(4)], 1).min(axis=1)

    def picks(rows):
        bias = -table[cells[rows]].astype(float) / 4.0
        score = 10.0 * np.log10(10.0 ** (noise[rows] / 10.0) + 10.0 ** (bias / 10.0))
        score = np.where(high[rows, None], bias, score)
        return np.argmin(np.where(available[rows], score, np.inf), axis=1)

    def cost(sums):
        excess = 10.0 * np.log10(sums / best)
        return np.sum(np.maximum(0.0, excess - FIT_TARGET_DB) ** 2) + FIT_WEIGHT * np.sum(excess)

    # Start from the choice of the noiseless table
    chosen = fixed_pick.copy()
    measured_rows = np.flatnonzero(cells >= 0)
    chosen[measured_rows] = picks(measured_rows)
    taken = errors[np.arange(len(records)), chosen]
    sums = np.bincount(point, taken, minlength=count)

    # Sweep every byte of every cell over its range
    table = table.copy()
    for sweep in range(FIT_SWEEPS):
        for index in range(96):
            rows = np.flatnonzero(cells == index)
            if len(rows) == 0:
                continue
            for column in range(4):
                base = sums - np.bincount(point[rows], taken[rows], minlength=count)
                kept, kept_cost = table[index, column], cost(sums)
                for value in range(0, 256, 2):
                    table[index, column] = value
                    trial = base + np.bincount(point[rows], errors[rows, picks(rows)], minlength=count)
                    trial_cost = cost(trial)
                    if trial_cost < kept_cost - 1e-12:
                        kept, kept_cost = value, trial_cost
                table[index, column] = kept
                taken[rows] = errors[rows, picks(rows)]
                sums = base + np.bincount(point[rows], taken[rows], minlength=count)
        excess = 10.0 * np.log10(sums / best)
        print(f"check_adaptive: fit sweep {sweep + 1} of {FIT_SWEEPS}, worst excess {excess.max():.2f} dB, "
              f"{int(np.sum(excess > MARGIN_DB))} points off", flush=True)
    return table


def write_table(table, counts, path, seeds, realizations, method):
    """Write the reset values of EST_BIAS and EST_LMMSE_GAIN as the testbench reads them."""
    gains = np.clip(np.round(-4.0 * LMMSE_GAINS), 0, 255).astype(int)
    with open(path, "w") as handle:
        handle.write(f"# Reset values of EST_BIAS and EST_LMMSE_GAIN, generated by dv/model/check_adaptive.py "
                     f"--derive-seed {' '.join(str(seed) for seed in seeds)} --realizations {realizations} "
                     f"--method {method} --write-table\n")
        handle.write("# bias <index 32 dc + 16 pc + 4 zc + sc> <a of linear, averaging, DFT, LMMSE, bias -a/4 dB>"
                     "  # realizations of the cell\n")
        for index in range(96):
            handle.write(f"bias {index:2d} " + " ".join(f"{value:3d}" for value in table[index])
                         + f"  # {int(counts[index])}\n")
        handle.write("# gain <bank> <comb class> <g, noise gain -g/4 dB of tce_model.design_banks()>\n")
        for bank in range(len(BANKS)):
            for dc in range(len(tce_model.COMBS)):
                handle.write(f"gain {bank} {dc} {gains[bank, dc]:3d}\n")


def evaluate(point_records, table, bank_spread=tce_model.BANK_SPREAD):
    """MSE in dB of every fixed estimator and of the choice, and the choice counts."""
    errors = np.array([record["errors"] for record in point_records])
    bands = len(table) // 96
    picks = []
    for record in point_records:
        band = band_of(record["measured"], bands)
        name, _, bank = tce_model.choose_by_mse(record["measured"], record["comb"], record["ports"] > 1,
                                                record["prbs"], table[96 * band:96 * band + 96], LMMSE_GAINS,
                                                bank_spread=bank_spread)
        if name == "lmmse" and bank != record["bank"]:
            raise RuntimeError("the bank of the choice differs from the one the realization used")
        picks.append(FIXED.index(name))
    adaptive = errors[np.arange(len(picks)), picks].mean()
    return 10.0 * np.log10(errors.mean(axis=0)), 10.0 * np.log10(adaptive), picks


def rounding_report(seed, points, draws):
    """Print how far the fixed LMMSE MSE of one-port points moves when the delay spread is rounded to whole units."""
    shifts = []
    for (case, snr_db, prbs, ports), records in zip(points, draws):
        if ports != 1:
            continue
        exact = np.mean([record["errors"][3] for record in records])
        whole = np.mean([record["rounded_lmmse"] for record in records])
        shifts.append((abs(10.0 * np.log10(whole / exact)), case, snr_db, prbs))
    worst = max(shifts)
    print(f"seed {seed}: LMMSE with the delay spread rounded to whole units moves a one-port point by at most "
          f"{worst[0]:.2f} dB ({worst[1]} at {worst[2]:.0f} dB, {worst[3]} PRBs), "
          f"{sum(shift[0] > 0.25 for shift in shifts)} of {len(shifts)} points by more than 0.25 dB", flush=True)


def report(seed, points, draws, table, bank_spread=tce_model.BANK_SPREAD):
    """Print every point and return the worst excess and the number of points above the margin."""
    print(f"{'case':>10} {'SNR':>5} {'PRB':>4} {'ports':>5} " + " ".join(f"{name:>9}" for name in FIXED)
          + f" {'adaptive':>9} {'excess':>7}", flush=True)
    misses = 0
    worst = -np.inf
    for (case, snr_db, prbs, ports), records in zip(points, draws):
        fixed, adaptive, picks = evaluate(records, table, bank_spread)
        excess = adaptive - fixed.min()
        worst = max(worst, excess)
        verdict = "ok" if excess <= MARGIN_DB else "off"
        misses += verdict == "off"
        counts = ",".join(f"{FIXED[code]}:{picks.count(code)}" for code in sorted(set(picks)))
        print(f"{case:>10} {snr_db:5.1f} {prbs:4d} {ports:5d} " + " ".join(f"{value:9.2f}" for value in fixed)
              + f" {adaptive:9.2f} {excess:7.2f}  {verdict}  {counts}", flush=True)
    print(f"seed {seed}: worst excess of adaptive over the better fixed estimator {worst:.2f} dB against "
          f"{MARGIN_DB} dB, {misses} of {len(points)} points off", flush=True)
    return worst, misses


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, nargs="+", default=[2], help="seeds to measure on")
    parser.add_argument("--realizations", type=int, default=12, help="realizations a point, combs in turn")
    parser.add_argument("--snr", type=float, nargs="*", default=tce_model.SNR_GRID_DB)
    parser.add_argument("--cases", nargs="*", default=list(tce_model.CASES))
    parser.add_argument("--sizes", type=int, nargs="*", default=list(GRID_SIZES))
    parser.add_argument("--ports", type=int, nargs="*", default=list(GRID_PORTS))
    parser.add_argument("--derive-seed", type=int, nargs="+", help="derive the bias table on these seeds first")
    parser.add_argument("--write-table", action="store_true", help=f"write the derived table to {TABLE}")
    parser.add_argument("--table", default=str(TABLE), help="bias table to measure when none is derived")
    parser.add_argument("--method", choices=("noiseless", "noiseless-high", "lmmse-high", "excess", "fit"),
                        default="noiseless",
                        help="how the derivation takes the part of the MSE above the noise term")
    parser.add_argument("--bank-spread", type=float, default=tce_model.BANK_SPREAD,
                        help="delay spread in units of 1/4096 symbol from which the LMMSE bank of the long delay "
                             "is taken")
    parser.add_argument("--bank-class", action="store_true",
                        help="take the LMMSE bank of the long delay from spread class 2 or 3 instead")
    parser.add_argument("--rounded-spread", action="store_true",
                        help="also give the move of the LMMSE points when the delay spread is read in whole units")
    parser.add_argument("--bias-bands", action="store_true",
                        help="derive one bias table for each SNR band and take the band of the measured SNR")
    parser.add_argument("--workers", type=int, default=4)
    parser.add_argument("--cache", help="keep the drawn realizations in this folder and reuse them")
    args = parser.parse_args()
    if args.bank_class:
        args.bank_spread = None
    bands = len(tce_model.SNR_BANDS_DB) + 1 if args.bias_bands else 1
    if args.bias_bands and (not args.derive_seed or args.write_table or args.method == "fit"):
        parser.error("--bias-bands needs --derive-seed and takes neither --write-table nor --method fit")

    # Derive the table on seeds of its own
    if args.derive_seed:
        points = [(case, snr_db, prbs, ports) for case in tce_model.CASES for snr_db in tce_model.SNR_GRID_DB
                  for prbs in DERIVE_SIZES for ports in GRID_PORTS]
        point_records = []
        for seed in args.derive_seed:
            print(f"check_adaptive: deriving on seed {seed}, {len(points)} points, {args.realizations} "
                  f"realizations a point", flush=True)
            point_records += draw(seed, points, args.realizations, True, args.workers, args.cache, args.bank_spread)
        table, counts = derive(point_records, args.method, bands)
        if args.write_table:
            write_table(table, counts, args.table, args.derive_seed, args.realizations, args.method)
            print(f"check_adaptive: table written to {args.table}", flush=True)
    else:
        table = tce_model.read_bias_table(args.table)
        print(f"check_adaptive: table read from {args.table}", flush=True)

    # Measure on the other seeds
    points = [(case, snr_db, prbs, ports) for case in args.cases for snr_db in args.snr for prbs in args.sizes
              for ports in args.ports]
    misses = 0
    worst = -np.inf
    for seed in args.seed:
        print(f"check_adaptive: measuring on seed {seed}, {len(points)} points, {args.realizations} realizations "
              f"a point", flush=True)
        draws = draw(seed, points, args.realizations, False, args.workers, args.cache, args.bank_spread,
                     args.rounded_spread)
        seed_worst, seed_misses = report(seed, points, draws, table, args.bank_spread)
        if args.rounded_spread:
            rounding_report(seed, points, draws)
        worst = max(worst, seed_worst)
        misses += seed_misses
    print(("PASS" if misses == 0 else "FAIL") + f" check_adaptive (worst excess {worst:.2f} dB, {misses} points off)",
          flush=True)
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
