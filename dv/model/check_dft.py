#!/usr/bin/env python3
"""Check smoothed estimates of a top-level run against a double-precision model."""

import sys

import numpy as np

# Error bounds in LSB of the Q1.15 estimate, those of doc/design/fsmooth.rst
RMS_BOUND = 4.0
PEAK_BOUND = 24.0

# Largest difference of the NMSE against the true channel, block against model
NMSE_BOUND_DB = 0.25


def ceil_div(a, b):
    return -((-a) // b)


def supported(n):
    if n < 12 or n > 3072 or n % 12:
        return False
    rest = n // 12
    for factor in (2, 3, 5):
        while rest % factor == 0:
            rest //= factor
    return rest == 1


def plan(d, n):
    """Sub-bands (IDFT size, starts, splits) of the table rule, or None for the fallback."""
    width = 12 * n
    if width // d < 12:
        return None
    e = 24 // d
    total = ceil_div(width, d) + 2 * e
    sizes = [p for p in range(24, 1152 // d + 1, 24) if supported(p) and supported(d * p)]
    for count in range(1, 5):
        for points in sizes:
            if count == 1:
                if points >= total:
                    return points, [-e - (points - total) // 2], []
                continue
            if count * points < total + 2 * e * (count - 1):
                continue
            stride = ceil_div(total - points, count - 1)
            if stride > points - 2 * e:
                continue
            spare = (count - 1) * stride + points - total
            starts = [-e - spare // 2 + b * stride for b in range(count)]
            splits = []
            for b in range(count - 1):
                low = starts[b + 1] + e
                high = starts[b] + points - e
                split = 12 * (((low + high) * d // 2) // 12)
                good = 0 < split < width and (b == 0 or split > splits[-1])
                good = good and all(split - f >= low * d and split - 1 - f < high * d for f in range(d))
                if not good:
                    break
                splits.append(split)
            if len(splits) == count - 1:
                return points, starts, splits
    raise ValueError(f"no sub-band plan for D={d}, {n} PRBs")


def extension_point(z, k, j, d, steps, shifts):
    """Per-port extension point at pilot index k with mirror index j, relative shifts and steps."""
    pilots = z.shape[0]
    if k < 0:
        first = min(4 * (j >> 2), pilots - 4)
    else:
        first = max(pilots - 4 - 4 * ((pilots - 1 - j) >> 2), 0)
    block = np.arange(first, first + 4)
    distance = d * (k - first) - 3 * d / 2
    total = np.zeros(z.shape[1], complex)
    for step, shift in zip(steps, shifts):
        despread = (z[block] * np.exp(-1j * np.pi * ((shift * block) % 8) / 4.0)[:, None]).sum(axis=0)
        turned = despread * np.exp(2j * np.pi * ((step * distance) % 65536) / 65536.0)
        total += turned * np.exp(1j * np.pi * ((shift * k) % 8) / 4.0)
    return total / 4.0


def smooth(z, d, n, first, alloc, window, steps, shifts):
    """Estimates [port][subcarrier of the allocation, antenna] in LSB of Q1.15."""
    points, starts, splits = plan(d, n)
    forward = d * points
    pilots = z.shape[0]
    spacing = 8
    for i, a in enumerate(shifts):
        for b in shifts[i + 1:]:
            gap = (a - b) % 8
            spacing = min(spacing, gap, 8 - gap)
    width = min(window, (512 * spacing) >> (d.bit_length() - 1))
    length = max(1, (forward * width) >> 12)
    lead = length >> 2
    out = np.zeros((len(steps), 12 * n, z.shape[1]), complex)

    # The sequence carries every port relative to the group's first port
    shifts = [(shift - shifts[0]) % 8 for shift in shifts]
    steps = [(step - steps[0] + 32768) % 65536 - 32768 for step in steps]
    bounds = [0] + splits + [12 * n]
    for b, k0 in enumerate(starts):
        wanted = np.arange(k0, k0 + points)
        index = np.where(wanted < 0, np.minimum(-wanted, pilots - 1), wanted)
        index = np.where(wanted > pilots - 1, np.maximum(2 * (pilots - 1) - wanted, 0), index)
        taps = z[index].astype(complex)
        if len(shifts) > 1:
            for place in np.flatnonzero(index != wanted):
                taps[place] = extension_point(z, int(wanted[place]), int(index[place]), d, steps, shifts)
        delay = np.fft.ifft(taps, axis=0) * points
        for port, (step, shift) in enumerate(zip(steps, shifts)):
            t_forward = (forward * ((-step) % 65536) + 32768) >> 16
            t_pilot = (points * ((-d * step) % 65536) + 32768) >> 16
            t_forward = 0 if t_forward == forward else t_forward
            t_pilot = 0 if t_pilot == points else t_pilot
            u0 = (t_forward - lead) % forward
            b0 = (t_pilot - lead - shift * points // 8) % points
            padded = np.zeros((forward, z.shape[1]), complex)
            for offset in range(length):
                padded[(u0 + offset) % forward] = delay[(b0 + offset) % points]
            spectrum = np.fft.fft(padded, axis=0) / points
            sc = first + k0 * d + np.arange(forward)
            keep = (sc >= alloc + bounds[b]) & (sc < alloc + bounds[b + 1])
            # Take the angle at the 1,024 steps of the rotation table, which is part of the rule
            code = 8192 * ((shift * k0) % 8)
            index = (((step * sc[keep] + code) % 65536 + 32) >> 6) % 1024
            out[port, sc[keep] - alloc] = spectrum[keep] * np.exp(-2j * np.pi * index / 1024)[:, None]
    return out


def read_dump(path):
    groups = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] == "group":
                keys = ("sym", "d", "prb_start", "prb_count", "first", "pilots", "window", "ports")
                groups.append(dict(zip(keys, map(int, fields[1:]))))
                groups[-1].update(z=[], ports_list=[], truth={}, est={})
            elif fields[0] == "port":
                index, user, port, step, shift = map(int, fields[1:])
                groups[-1]["ports_list"].append((user, port, step, shift))
            elif fields[0] in ("z", "truth", "est"):
                head = 2 if fields[0] == "z" else 3
                values = np.array(list(map(float, fields[head:])))
                value = values[0::2] + 1j * values[1::2]
                if fields[0] == "z":
                    groups[-1]["z"].append(value)
                else:
                    groups[-1][fields[0]][(int(fields[1]), int(fields[2]))] = value
    return groups


def nmse_db(value, truth):
    return 10.0 * np.log10(np.sum(np.abs(value - truth) ** 2) / np.sum(np.abs(truth) ** 2))


def leakage(entry, truth, index):
    """Power that the other ports of the group leave in a port's estimate, over its own power."""
    d, first, alloc = entry["d"], entry["first"], 12 * entry["prb_start"]
    pilots = entry["pilots"]
    steps = [port[2] for port in entry["ports_list"]]
    shifts = [port[3] for port in entry["ports_list"]]
    sc = first + d * np.arange(pilots)
    others = np.zeros((pilots, truth.shape[2]), complex)
    for other, (step, shift) in enumerate(zip(steps, shifts)):
        if other == index:
            continue
        ramp = np.exp(2j * np.pi * (((step - steps[0]) * sc) % 65536) / 65536)[:, None]
        code = np.exp(1j * np.pi * (((shift - shifts[0]) * np.arange(pilots)) % 8) / 4)[:, None]
        others += truth[other][sc - alloc] * ramp * code
    leak = smooth(others, d, entry["prb_count"], first, alloc, entry["window"], steps, shifts)[index]
    return 10.0 * np.log10(np.sum(np.abs(leak) ** 2) / np.sum(np.abs(truth[index]) ** 2))


def main():
    path = sys.argv[1] if len(sys.argv) > 1 else "build/top/dft_numpy_dump.txt"
    groups = read_dump(path)
    if not groups:
        print(f"no smoothed comb group in {path}")
        print("FAIL check_dft")
        return 1
    failed = 0
    squares = 0.0
    components = 0
    for entry in groups:
        z = np.array(entry["z"])
        alloc = 12 * entry["prb_start"]
        width = 12 * entry["prb_count"]
        steps = [port[2] for port in entry["ports_list"]]
        shifts = [port[3] for port in entry["ports_list"]]
        model = smooth(z, entry["d"], entry["prb_count"], entry["first"], alloc, entry["window"],
                       steps, shifts)
        truth = np.array([[entry["truth"].get((i, alloc + s), np.full(z.shape[1], np.nan))
                           for s in range(width)] for i in range(len(steps))])
        for index, (user, port, step, shift) in enumerate(entry["ports_list"]):
            seen = np.array([entry["est"].get((index, alloc + s), np.full(z.shape[1], np.nan))
                             for s in range(width)])
            name = f"user {user} port {port} sym {entry['sym']} D={entry['d']} {entry['prb_count']} PRBs"
            if np.isnan(seen).any():
                print(f"{name}: estimates missing")
                failed += 1
                continue
            error = np.concatenate([(seen - model[index]).real.ravel(),
                                    (seen - model[index]).imag.ravel()])
            rms = np.sqrt(np.mean(error ** 2))
            peak = np.abs(error).max()
            squares += np.sum(error ** 2)
            components += error.size
            ok = rms <= RMS_BOUND and peak <= PEAK_BOUND
            report = f"{name} step {step} shift {shift}: rms {rms:.2f} LSB, peak {peak:.1f} LSB"

            # Error against the true channel, and the leakage of the other ports
            if not np.isnan(truth[index]).any():
                seen_db = nmse_db(seen, truth[index])
                model_db = nmse_db(model[index], truth[index])
                ok = ok and abs(seen_db - model_db) <= NMSE_BOUND_DB
                report += f", NMSE {seen_db:.2f} dB (model {model_db:.2f} dB)"
                edge = np.r_[0:12, width - 12:width]
                inner = np.r_[12:width - 12]
                if inner.size:
                    report += (f", first and last PRB {nmse_db(seen[edge], truth[index][edge]):.2f} dB"
                               f" against {nmse_db(seen[inner], truth[index][inner]):.2f} dB inside")
                if len(steps) > 1 and not np.isnan(truth).any():
                    report += f", leakage {leakage(entry, truth, index):.2f} dB"
            failed += not ok
            print(report + (" ok" if ok else " off"), flush=True)
    total = np.sqrt(squares / components) if components else float("nan")
    print(f"{len(groups)} group passes, {components} components, rms {total:.2f} LSB "
          f"(bounds {RMS_BOUND} rms, {PEAK_BOUND} peak, {NMSE_BOUND_DB} dB on the NMSE)")
    print(("PASS" if failed == 0 else "FAIL") + " check_dft")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
