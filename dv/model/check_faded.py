#!/usr/bin/env python3
"""Estimate MSE of a faded top-level run against the double-precision model"""

import argparse
import collections
import pathlib
import re
import sys

import numpy as np

import tce_model

TOLERANCE_DB = 0.25
MARGIN_DB = 0.5
FIXED = ("linear", "averaging", "dft", "lmmse")
FULL_SCALE = 32768.0


def read_channel(path):
    with open(path) as handle:
        handle.readline()
        taps = int(handle.readline().split()[1])
        antennas = int(handle.readline().split()[1])
        realizations = int(handle.readline().split()[1])
        delays = np.array([float(value) for value in handle.readline().split()[1:]])
        values = np.loadtxt(handle)
    gains = (values[:, 0] + 1j * values[:, 1]).reshape(realizations, tce_model.SYMBOLS, taps, antennas)
    return delays, gains


def read_dump(path):
    header = {}
    slots = []
    estimates = collections.defaultdict(dict)
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            if kind in ("channel", "policy", "antennas"):
                header[kind] = fields[1]
            elif kind == "slot":
                slots.append({"slot": int(fields[2]), "snr": float(fields[3]), "amplitude": float(fields[4]),
                              "sigma": float(fields[5]), "mask": int(fields[6]), "users": {}, "rx": {}})
            elif kind == "user":
                values = [int(value) for value in fields[1:10]]
                slots[-1]["users"][values[0]] = {
                    "realization": values[1], "prb_start": values[2], "prb_count": values[3], "comb": values[4],
                    "offset": values[5], "shift": values[6], "step": values[7], "accepted": values[8],
                    "timing": float(fields[10]), "pilots": collections.defaultdict(dict), "shifts": [values[6]]}
                if len(fields) > 11:
                    layers = int(fields[11])
                    slots[-1]["users"][values[0]]["shifts"] = [int(value) for value in fields[12:12 + layers]]
            elif kind == "pilot":
                user, index, k, real, imag = (int(value) for value in fields[1:])
                slots[-1]["users"][user]["pilots"][index][k] = complex(real, imag) / FULL_SCALE
            elif kind == "rx":
                values = [int(value) for value in fields[1:]]
                slots[-1]["rx"][(values[0], values[1])] = (np.array(values[2::2]) + 1j * np.array(values[3::2]))
            elif kind == "est":
                values = [int(value) for value in fields[1:]]
                slot, user, port, pidx, sym, sc = values[:6]
                h = np.array(values[6::2]) + 1j * np.array(values[7::2])
                estimates[(slot, user, port, pidx)][sc] = h
    return header, slots, estimates


def true_channel(gains, delays, realization, sym, subcarriers, antennas, timing=0.0):
    ramp = np.exp(-2j * np.pi * tce_model.SC_SPACING * np.outer(subcarriers, np.asarray(delays) + timing))
    return ramp @ gains[realization % gains.shape[0], sym, :, :antennas]


def group_choice(received, pilots, user):
    """Estimator of an adaptive group by predicted MSE, from the measurements of its ports combined."""
    comb = user["comb"]
    positions = tce_model.pilot_positions(12 * user["prb_start"], 12 * user["prb_count"], comb, user["offset"])
    positions = positions[:len(pilots)]
    measured = []
    for shift in user["shifts"]:
        own = received / pilots[:, None] * np.conj(tce_model.code(shift, len(positions)))[:, None]
        places, values = tce_model.despread(own, positions, comb)
        measured.append(tce_model.measure_states(places, values, 4 * comb, True))
    tce_model.RULE = tce_model.RULE or tce_model.read_rule()
    return tce_model.choose_by_mse(tce_model.user_states(measured), comb, True, user["prb_count"],
                                   tce_model.RULE[0], tce_model.RULE[1])[0]


def group_estimates(received, pilots, user, policy, step):
    """Model estimates of every port of a group of several ports, with the ramp put back."""
    first_sc = 12 * user["prb_start"]
    count_sc = 12 * user["prb_count"]
    subcarriers = np.arange(first_sc, first_sc + count_sc)
    if policy == "adaptive":
        policy = group_choice(received, pilots, user)
    outs, step, _ = tce_model.estimate_group(received, pilots, first_sc, count_sc, user["comb"], user["offset"],
                                             user["shifts"], policy, step)
    return [out * tce_model.ramp(step, subcarriers)[:, None] for out in outs], step


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump")
    parser.add_argument("--results", help="append one line a grid point to this file")
    parser.add_argument("--target3", action="store_true",
                        help="also hold the adaptive MSE of the block within 0.5 dB of the model's better fixed "
                             "estimator on the same samples")
    args = parser.parse_args()
    header, slots, estimates = read_dump(args.dump)
    channel_path = pathlib.Path(header["channel"])
    case = re.sub(r"^faded_", "", channel_path.stem)
    policy = header["policy"]
    antennas = int(header["antennas"])
    delays, gains = read_channel(channel_path)
    print(f"check_faded: {case}, policy {policy}, {len(slots)} slots, {antennas} antennas", flush=True)
    target3 = args.target3 and policy == "adaptive"
    if args.target3 and not target3:
        print(f"--target3 needs an adaptive dump, not {policy}", flush=True)
        return 1

    # Accumulate both errors against the true channel per SNR point
    error_hw = collections.defaultdict(float)
    error_dp = collections.defaultdict(float)
    error_fixed = collections.defaultdict(lambda: np.zeros(len(FIXED)))
    count = collections.defaultdict(int)
    failures = 0
    for slot_index, slot in enumerate(slots):
        symbols = [sym for sym in range(tce_model.SYMBOLS) if slot["mask"] >> sym & 1]
        for user_index, user in slot["users"].items():
            if not user["accepted"]:
                continue
            first_sc = 12 * user["prb_start"]
            count_sc = 12 * user["prb_count"]
            subcarriers = np.arange(first_sc, first_sc + count_sc)
            step = None
            for pidx, sym in enumerate(symbols):
                pilots = np.array([user["pilots"][pidx][k] for k in sorted(user["pilots"][pidx])])
                positions = tce_model.pilot_positions(first_sc, count_sc, user["comb"], user["offset"])
                positions = positions[:len(pilots)]
                received = np.array([slot["rx"][(sym, sc)] for sc in positions]) / FULL_SCALE
                if len(user["shifts"]) > 1:
                    models, step = group_estimates(received, pilots, user, policy, step)
                    models = [model / slot["amplitude"] for model in models]
                else:
                    model, step, used = tce_model.estimate_user(received, pilots, first_sc, count_sc, user["comb"],
                                                                user["offset"], user["shift"], policy, step)
                    models = [model * tce_model.ramp(step, subcarriers)[:, None] / slot["amplitude"]]

                # Put the block's own ramp back on the estimates of every port
                for port, model in enumerate(models):
                    seen = estimates.get((slot_index, user_index, port, pidx), {})
                    if sorted(seen) != list(subcarriers):
                        print(f"slot {slot_index} user {user_index} port {port} pidx {pidx}: {len(seen)} "
                              f"estimates, expected {count_sc}", flush=True)
                        failures += 1
                        continue
                    angle = (user["step"] * subcarriers) % 65536 / 65536.0
                    block = np.array([seen[sc] for sc in subcarriers]) / FULL_SCALE
                    block = block * np.exp(2j * np.pi * angle)[:, None] / slot["amplitude"]
                    truth = true_channel(gains, delays, user["realization"] + port, sym, subcarriers, antennas,
                                         user["timing"])
                    point = (slot["snr"], len(models) > 1)
                    error_hw[point] += np.sum(np.abs(block - truth) ** 2)
                    error_dp[point] += np.sum(np.abs(model - truth) ** 2)
                    count[point] += truth.size
                if len(models) > 1:
                    continue
                truth = true_channel(gains, delays, user["realization"], sym, subcarriers, antennas,
                                     user["timing"])
                point = (slot["snr"], False)

                # Run every fixed estimator of the model on the same samples
                if target3:
                    for index, name in enumerate(FIXED):
                        fixed, _, _ = tce_model.estimate_user(received, pilots, first_sc, count_sc, user["comb"],
                                                              user["offset"], user["shift"], name, step)
                        fixed = fixed * tce_model.ramp(step, subcarriers)[:, None] / slot["amplitude"]
                        error_fixed[point][index] += np.sum(np.abs(fixed - truth) ** 2)

    # Compare per SNR point
    print(f"{'SNR dB':>7} {'ports':>6} {'block MSE dB':>13} {'model MSE dB':>13} {'difference dB':>14}", flush=True)
    lines = []
    for point in sorted(count):
        mse_hw = 10.0 * np.log10(error_hw[point] / count[point])
        mse_dp = 10.0 * np.log10(error_dp[point] / count[point])
        difference = mse_hw - mse_dp
        verdict = "ok" if abs(difference) <= TOLERANCE_DB else "off"
        failures += verdict == "off"
        kind = "group" if point[1] else "one"
        print(f"{point[0]:7.1f} {kind:>6} {mse_hw:13.2f} {mse_dp:13.2f} {difference:14.3f}  {verdict}", flush=True)
        label = policy if not point[1] else f"{policy}_group"
        lines.append(f"{case}\t{label}\t{point[0]:.1f}\t{mse_hw:.3f}\t{mse_dp:.3f}\t{difference:.3f}\t{verdict}\n")

    # Compare the block's adaptive choice with the model's better fixed estimator
    if target3:
        print(f"{'SNR dB':>7} {'adaptive dB':>12} " + " ".join(f"{name:>9}" for name in FIXED)
              + f" {'excess dB':>10}", flush=True)
        for point in sorted(count):
            if point[1]:
                continue
            adaptive = 10.0 * np.log10(error_hw[point] / count[point])
            fixed = 10.0 * np.log10(error_fixed[point] / count[point])
            excess = adaptive - fixed.min()
            verdict = "ok" if excess <= MARGIN_DB else "off"
            failures += verdict == "off"
            print(f"{point[0]:7.1f} {adaptive:12.2f} " + " ".join(f"{value:9.2f}" for value in fixed)
                  + f" {excess:10.2f}  {verdict}", flush=True)
    if not count:
        print("no estimates compared", flush=True)
        failures += 1
    if args.results:
        with open(args.results, "a") as handle:
            handle.writelines(lines)
    print(("PASS" if failures == 0 else "FAIL") + f" check_faded {case} {policy}", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
