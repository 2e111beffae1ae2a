#!/usr/bin/env python3
"""SNR and delay spread of the top-level model against the double-precision model, states included"""

import collections
import sys

import numpy as np

import tce_model

STATES = ("valid", "none", "low", "high")
SNR_TOLERANCE_DB = 0.2
SNR_CHECKED_BELOW_DB = 30.0
DELAY_TOLERANCE = 0.03
DELAY_FLOOR = 1.0
EDGE_DB = 0.1


def read_dump(path):
    measurements = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "meas":
                comb, spread, sigma = int(fields[1]), float(fields[2]), float(fields[3])
                measurements.append({
                    "group": (comb, spread, sigma),
                    "snr": int(fields[4]) / 16.0,
                    "delay": float(fields[5]),
                    "truth_snr": float(fields[6]),
                    "truth_delay": float(fields[7]),
                    "snr_state": STATES[int(fields[9])],
                    "ds_state": STATES[int(fields[10])],
                    "multi": int(fields[11]),
                    "prbs": int(fields[12]),
                    "positions": [],
                    "estimates": [],
                })
            elif fields[0] == "pos":
                values = np.array([int(value) for value in fields[2:]], float)
                measurements[-1]["positions"].append(int(fields[1]))
                measurements[-1]["estimates"].append(values[0::2] + 1j * values[1::2])
    return measurements


def near_edge(snr):
    """Whether a double-precision SNR lies so close to a state edge that rounding may move it."""
    return any(abs(snr - edge) < EDGE_DB for edge in (tce_model.SNR_LOW_DB, tce_model.SNR_HIGH_DB))


def main():
    measurements = read_dump(sys.argv[1])
    groups = collections.defaultdict(list)
    states = collections.Counter()
    failures = 0
    for item in measurements:
        spacing = item["group"][0] * (4 if item["multi"] else 1)
        snr_state, snr, ds_state, delay = tce_model.measure_states(
            item["positions"], np.array(item["estimates"]), spacing, bool(item["multi"]))
        states[(item["snr_state"], item["ds_state"])] += 1

        # Check the states, then the values where both are valid
        if item["snr_state"] != snr_state and not near_edge(snr):
            failures += 1
            print(f"check_meas: D={item['group'][0]} {item['prbs']} PRB: snr state {item['snr_state']}, "
                  f"double precision {snr_state} ({snr:.2f} dB)", flush=True)
        if item["ds_state"] != ds_state:
            failures += 1
            print(f"check_meas: D={item['group'][0]} {item['prbs']} PRB: delay state {item['ds_state']}, "
                  f"double precision {ds_state} ({delay:.1f} units)", flush=True)
        snr_error = item["snr"] - snr if item["snr_state"] == snr_state == "valid" else 0.0
        delay_error = item["delay"] - delay if item["ds_state"] == ds_state == "valid" else 0.0
        if snr_state == "valid" and snr < SNR_CHECKED_BELOW_DB and abs(snr_error) > SNR_TOLERANCE_DB:
            failures += 1
            print(f"check_meas: D={item['group'][0]} {item['prbs']} PRB: snr {item['snr']:.3f} dB, double "
                  f"precision {snr:.3f} dB", flush=True)
        if ds_state == "valid" and abs(delay_error) > DELAY_TOLERANCE * delay + DELAY_FLOOR:
            failures += 1
            print(f"check_meas: D={item['group'][0]} {item['prbs']} PRB: delay {item['delay']:.1f}, double "
                  f"precision {delay:.2f} units", flush=True)
        truth = item["snr"] - item["truth_snr"] if item["snr_state"] == "valid" else np.nan
        groups[item["group"]].append((snr_error, delay_error, truth, item["delay"] - item["truth_delay"]))
    print(f"check_meas: {len(measurements)} measurements in {len(groups)} groups, states (snr, delay) "
          + ", ".join(f"{a}/{b} {n}" for (a, b), n in sorted(states.items())), flush=True)
    print("check_meas:  D  spread(us)  sigma  count  snr-double(dB)  delay-double  snr-channel(dB)  delay-channel")
    for key in sorted(groups):
        bias = np.nanmean(np.array(groups[key]), axis=0) if len(groups[key]) else np.zeros(4)
        print(f"check_meas: {key[0]:2d}  {key[1]:9.1f}  {key[2]:5.3f}  {len(groups[key]):5d}"
              f"  {bias[0]:14.3f}  {bias[1]:12.2f}  {bias[2]:15.2f}  {bias[3]:13.1f}")
    every = np.array([value for values in groups.values() for value in values])
    if len(every):
        print(f"check_meas: largest difference from double precision: snr {np.max(np.abs(every[:, 0])):.3f} dB, "
              f"delay {np.max(np.abs(every[:, 1])):.2f} units", flush=True)
    print(("PASS" if failures == 0 and len(every) else "FAIL") + f" check_meas ({failures} measurements off)",
          flush=True)
    return 0 if failures == 0 and len(every) else 1


if __name__ == "__main__":
    sys.exit(main())
