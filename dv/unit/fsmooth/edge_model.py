#!/usr/bin/env python3
"""Per-port edge extension of DFT smoothing in double precision."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import tce_model  # noqa: E402
from check_dft import plan  # noqa: E402


def code_turn(m):
    """exp(j pi m / 4)."""
    return np.exp(1j * np.pi * (np.asarray(m) % 8) / 4.0)


def table_angle(angle):
    """Angle in units of 2^-16 turn taken at the 1,024 steps of the rotation table."""
    index = ((np.asarray(angle) % 65536 + 32) >> 6) % 1024
    return np.exp(2j * np.pi * index / 1024.0)


def mirror(k, pilots):
    if k < 0:
        return min(-k, pilots - 1)
    return max(2 * (pilots - 1) - k, 0)


def edge_block(k, pilots):
    """First pilot of the edge block that an extension point at k takes."""
    j = mirror(k, pilots)
    if k < 0:
        return min(4 * (j >> 2), pilots - 4)
    return max(pilots - 4 - 4 * ((pilots - 1 - j) >> 2), 0)


def extension_point(z, k, comb, shifts, steps):
    """x(k) of a multi-port group, every antenna."""
    pilots = z.shape[0]
    first = edge_block(k, pilots)
    block = np.arange(first, first + 4)
    distance = comb * (k - first) - 3 * comb // 2
    total = np.zeros(z.shape[1], complex)
    for shift, step in zip(shifts, steps):
        despread = (z[block] * code_turn(-shift * block)[:, None]).sum(axis=0)
        if step != 0:
            despread = despread * table_angle(step * distance)
        total += despread * code_turn(shift * k)
    return total / 4.0


def idft_input(z, k0, points, comb, shifts, steps):
    """IDFT input of one sub-band: z inside, mirror or per-port extension outside."""
    pilots = z.shape[0]
    out = np.zeros((points, z.shape[1]), complex)
    for i in range(points):
        k = k0 + i
        if 0 <= k < pilots:
            out[i] = z[k]
        elif len(shifts) == 1:
            out[i] = z[mirror(k, pilots)]
        else:
            out[i] = extension_point(z, k, comb, shifts, steps)
    return out


def smooth(z, comb, prbs, first, alloc, window, steps, shifts, per_port=True):
    """Estimates [port][subcarrier of the allocation, antenna] of one comb group."""
    points, starts, splits = plan(comb, prbs)
    forward = comb * points
    spacing = 8
    for i, a in enumerate(shifts):
        for b in shifts[i + 1:]:
            gap = (a - b) % 8
            spacing = min(spacing, gap, 8 - gap)
    width = min(window, (512 * spacing) >> (comb.bit_length() - 1))
    length = max(1, (forward * width) >> 12)
    lead = length >> 2
    out = np.zeros((len(steps), 12 * prbs, z.shape[1]), complex)
    shifts = [(shift - shifts[0]) % 8 for shift in shifts]
    steps = [(step - steps[0] + 32768) % 65536 - 32768 for step in steps]
    bounds = [0] + splits + [12 * prbs]
    for band, k0 in enumerate(starts):
        if per_port:
            sequence = idft_input(z, k0, points, comb, shifts, steps)
        else:
            sequence = idft_input(z, k0, points, comb, shifts[:1], steps[:1])
        delay = np.fft.ifft(sequence, axis=0) * points
        for port, (step, shift) in enumerate(zip(steps, shifts)):
            t_forward = (forward * ((-step) % 65536) + 32768) >> 16
            t_pilot = (points * ((-comb * step) % 65536) + 32768) >> 16
            t_forward = 0 if t_forward == forward else t_forward
            t_pilot = 0 if t_pilot == points else t_pilot
            u0 = (t_forward - lead) % forward
            b0 = (t_pilot - lead - shift * points // 8) % points
            padded = np.zeros((forward, z.shape[1]), complex)
            for offset in range(length):
                padded[(u0 + offset) % forward] = delay[(b0 + offset) % points]
            spectrum = np.fft.fft(padded, axis=0) / points
            sc = first + k0 * comb + np.arange(forward)
            keep = (sc >= alloc + bounds[band]) & (sc < alloc + bounds[band + 1])
            theta = step * sc[keep] + 8192 * ((shift * k0) % 8)
            out[port, sc[keep] - alloc] = spectrum[keep] * np.conj(table_angle(theta))[:, None]
    return out


def group_case(rng, comb, prbs, shifts, steps, channel, antennas=2, prb_start=10, offset=0):
    """Noiseless group sequence z and the true channel of every port."""
    alloc = 12 * prb_start
    subcarriers = np.arange(alloc, alloc + 12 * prbs)
    first = alloc + (offset - alloc) % comb
    positions = np.arange(first, alloc + 12 * prbs, comb)
    index = np.arange(len(positions))
    truth = []
    z = np.zeros((len(positions), antennas), complex)
    for shift, step in zip(shifts, steps):
        if channel == "flat":
            response = np.exp(1j * rng.uniform(0.0, 2.0 * np.pi, (1, antennas)))
            response = np.repeat(response, len(subcarriers), axis=0)
        else:
            response = tce_model.channel_response(rng, channel, antennas, subcarriers,
                                                  np.array([0.0]))[0]
        truth.append(response)
        phase = code_turn(shift * index) * np.exp(2j * np.pi * ((step * positions) % 65536) / 65536)
        z += response[positions - alloc] * phase[:, None]
    lead = code_turn(-shifts[0] * index) * np.exp(-2j * np.pi * ((steps[0] * positions) % 65536) / 65536)
    return z * lead[:, None], truth, first, alloc


def mse_db(estimate, truth, rows=None):
    error = estimate - truth
    if rows is not None:
        error, truth = error[rows], truth[rows]
    return 10.0 * np.log10(np.mean(np.abs(error) ** 2) / np.mean(np.abs(truth) ** 2))


def figures(seed):
    """MSE of mirroring and per-port extension, whole allocation and edge PRBs."""
    cases = [
        (2, [1, 3, 5, 7], [0, 0, 0, 0]),
        (4, [0, 2, 4, 6], [0, 0, 0, 0]),
        (8, [0, 2, 4, 6], [0, 0, 0, 0]),
        (2, [0, 4], [0, 491]),
        (2, [0, 4], [0, -1966]),
        (2, [0], [0]),
    ]
    prbs = 48
    edges = np.r_[0:24, 12 * prbs - 24:12 * prbs]
    for comb, shifts, steps in cases:
        for channel in ("flat", "ped_a"):
            rng = np.random.default_rng(seed)
            z, truth, first, alloc = group_case(rng, comb, prbs, shifts, steps, channel)
            line = []
            for per_port in (False, True):
                est = smooth(z, comb, prbs, first, alloc, 512, steps, shifts, per_port)
                line.append(" ".join(f"{mse_db(est[p], truth[p]):6.1f}/{mse_db(est[p], truth[p], edges):6.1f}"
                                     for p in range(len(shifts))))
            print(f"D={comb} shifts {shifts} steps {steps} {channel}:")
            print(f"  mirror   {line[0]}")
            print(f"  per-port {line[1]}", flush=True)


# Error bounds in LSB of the Q1.15 estimate, those of doc/design/fsmooth.rst
RMS_BOUND = 4.0
PEAK_BOUND = 24.0


def read_dump(path):
    """Passes of a +dump file: groups with their ports and z, and the estimates."""
    passes = []
    for line in pathlib.Path(path).read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "pass":
            passes.append({"groups": [], "estimates": {}})
        elif fields[0] == "group":
            comb, prb_start, prbs, first, window, pilots = map(int, fields[1:])
            passes[-1]["groups"].append(dict(comb=comb, prb_start=prb_start, prbs=prbs,
                                             first=first, window=window, pilots=pilots,
                                             ports=[], z=[]))
        elif fields[0] == "port":
            passes[-1]["groups"][-1]["ports"].append(tuple(map(int, fields[1:])))
        elif fields[0] == "z":
            values = list(map(int, fields[1:]))
            passes[-1]["groups"][-1]["z"].append([complex(values[2 * a], values[2 * a + 1])
                                                  for a in range(len(values) // 2)])
        elif fields[0] == "est":
            user, port, sc = map(int, fields[1:4])
            values = list(map(int, fields[4:]))
            passes[-1]["estimates"][(user, port, sc)] = np.array(
                [complex(values[2 * a], values[2 * a + 1]) for a in range(len(values) // 2)])
        else:
            raise ValueError(f"unparsed line in {path}: {line}")
    return passes


def check(path):
    """Compare every estimate of a dump with the model, return the number of failures."""
    passes = read_dump(path)
    if not passes:
        print(f"FAIL {path}: no pass in the dump")
        return 1
    total = 0.0
    count = 0
    peak = 0.0
    missing = 0
    for index, item in enumerate(passes):
        for group in item["groups"]:
            z = np.array(group["z"])
            shifts = [port[2] for port in group["ports"]]
            steps = [port[3] for port in group["ports"]]
            alloc = 12 * group["prb_start"]
            if plan(group["comb"], group["prbs"]) is None:
                continue
            est = smooth(z, group["comb"], group["prbs"], group["first"], alloc, group["window"],
                         steps, shifts)
            est = np.clip(est.real, -32768, 32767) + 1j * np.clip(est.imag, -32768, 32767)
            for number, (user, port, _, _) in enumerate(group["ports"]):
                for offset in range(12 * group["prbs"]):
                    seen = item["estimates"].get((user, port, alloc + offset))
                    if seen is None:
                        missing += 1
                        continue
                    error = seen - est[number, offset]
                    parts = np.concatenate([error.real, error.imag])
                    total += float(np.sum(parts ** 2))
                    count += parts.size
                    peak = max(peak, float(np.max(np.abs(parts))))
        print(f"pass {index}: {len(item['groups'])} groups compared", flush=True)
    rms = np.sqrt(total / count) if count else float("inf")
    print(f"{path}: rms {rms:.2f} LSB, peak {peak:.1f} LSB over {count} components, "
          f"{missing} estimates missing")
    failed = missing > 0 or count == 0 or rms > RMS_BOUND or peak > PEAK_BOUND
    print(("FAIL " if failed else "PASS ") + f"edge_model check of {path}")
    return int(failed)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--check", metavar="DUMP", help="compare the estimates of a +dump file")
    args = parser.parse_args()
    if args.check:
        sys.exit(check(args.check))
    print("MSE in dB over the allocation / over the two PRBs at each edge, 48 PRBs")
    figures(args.seed)


if __name__ == "__main__":
    main()
