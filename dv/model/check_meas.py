#!/usr/bin/env python3
"""SNR and delay-spread bias of the top-level model against the double-precision model"""

import collections
import sys

import numpy as np

import tce_model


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
                    "positions": [],
                    "estimates": [],
                })
            elif fields[0] == "pos":
                values = np.array([int(value) for value in fields[2:]], float)
                measurements[-1]["positions"].append(int(fields[1]))
                measurements[-1]["estimates"].append(values[0::2] + 1j * values[1::2])
    return measurements


def main():
    measurements = read_dump(sys.argv[1])
    groups = collections.defaultdict(list)
    for item in measurements:
        snr, delay = tce_model.measure(item["positions"], np.array(item["estimates"]), item["group"][0])
        groups[item["group"]].append((item["snr"] - snr, item["delay"] - delay,
                                      item["snr"] - item["truth_snr"], item["delay"] - item["truth_delay"]))
    print(f"check_meas: {len(measurements)} measurements in {len(groups)} groups", flush=True)
    print("check_meas:  D  spread(us)  sigma  count  snr-double(dB)  delay-double  snr-channel(dB)  delay-channel")
    for key in sorted(groups):
        bias = np.array(groups[key]).mean(axis=0)
        print(f"check_meas: {key[0]:2d}  {key[1]:9.1f}  {key[2]:5.3f}  {len(groups[key]):5d}"
              f"  {bias[0]:14.3f}  {bias[1]:12.2f}  {bias[2]:15.2f}  {bias[3]:13.1f}")
    every = np.array([value for values in groups.values() for value in values])
    print(f"check_meas: worst group mean against double precision: snr "
          f"{max(abs(np.array(groups[k]).mean(axis=0)[0]) for k in groups):.3f} dB, delay "
          f"{max(abs(np.array(groups[k]).mean(axis=0)[1]) for k in groups):.2f} units")
    return 0 if len(every) else 1


if __name__ == "__main__":
    sys.exit(main())
