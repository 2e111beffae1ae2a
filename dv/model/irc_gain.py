#!/usr/bin/env python3
"""SINR gain of MMSE-IRC over diagonal-noise MMSE against one unscheduled interferer."""

import pathlib
import sys

import numpy as np

import tce_model

ANTENNAS = 8
PRBS = 48
PILOTS = (2, 11)
AMPLITUDE = 0.125
INTERFERER = 0.0625
NOISE_SIGMA = 0.01
REALIZATIONS = 200
SLOT_PAIRS = 8


def cgauss(rng, shape, variance=1.0):
    return np.sqrt(variance / 2.0) * (rng.normal(size=shape) + 1j * rng.normal(size=shape))


def qpsk(rng, shape):
    return (rng.choice([-1.0, 1.0], shape) + 1j * rng.choice([-1.0, 1.0], shape)) / np.sqrt(2.0)


def qam256(rng, shape):
    levels = np.arange(-15, 16, 2) / np.sqrt(170.0)
    return rng.choice(levels, shape) + 1j * rng.choice(levels, shape)


def weights(mean, cov, noise, irc):
    """Weight row of one layer with the loading of the first solver pass."""
    if irc:
        return tce_model.irc_weights(mean[:, None], cov, tce_model.irc_loading(noise))[0]
    return tce_model.mmse_weights(mean[:, None], noise)[0]


def one_slot(rng, desired, interferer, measure_ramp=True):
    """Post-equalization SINR in dB of IRC and of diagonal MMSE for one slot."""
    subcarriers = 12 * PRBS
    positions = tce_model.pilot_positions(0, subcarriers, 2, 0)
    free = np.setdiff1d(np.arange(subcarriers), positions)
    segments = subcarriers // 24
    solved = {True: {}, False: {}}
    cov_sum = np.zeros((segments, ANTENNAS, ANTENNAS), complex)
    dof_sum = np.zeros(segments)

    # Estimation and statistics of each pilot symbol
    for sym in PILOTS:
        pilots = qpsk(rng, len(positions))
        received = (INTERFERER * interferer[None, :] * qpsk(rng, (subcarriers, 1))
                    + cgauss(rng, (subcarriers, ANTENNAS), NOISE_SIGMA ** 2))
        received[positions] = (AMPLITUDE * desired[None, :] * pilots[:, None]
                               + INTERFERER * interferer[None, :] * qpsk(rng, (len(positions), 1))
                               + cgauss(rng, (len(positions), ANTENNAS), NOISE_SIGMA ** 2))
        ls = tce_model.ls_estimate(received[positions], pilots)

        # Fix the timing ramp at the first pilot symbol and remove it before estimation
        if sym == PILOTS[0]:
            step = tce_model.phase_step(positions, ls, 2) if measure_ramp else 0.0
        ramp = tce_model.ramp(step, np.arange(subcarriers))
        ls = ls / ramp[positions, None]
        estimate = tce_model.interpolate(positions, ls, 0, subcarriers)
        for seg in range(segments):
            low, high = 24 * seg, 24 * seg + 24
            here = (positions >= low) & (positions < high)
            reference = ls[here].mean(axis=0)
            restored = reference[None, :] * ramp[positions[here], None] * pilots[here, None]
            residual = np.concatenate([received[positions[here]] - restored,
                                       received[free[(free >= low) & (free < high)]]])
            cov_sum[seg] += residual.T @ np.conj(residual)
            dof_sum[seg] += len(residual) - 1
            mean = estimate[low:high].mean(axis=0)
            spread = (np.abs(estimate[low:high] - mean[None, :]) ** 2).mean(axis=0).sum()
            cov = cov_sum[seg] / dof_sum[seg]
            noise = (np.trace(cov).real + spread) / ANTENNAS
            for irc in (True, False):
                solved[irc][(seg, sym)] = weights(mean, cov, noise, irc)

    # Data symbols with the weights interpolated in time between the pilots
    out = {True: [], False: []}
    sent = []
    first, last = PILOTS
    for sym in range(14):
        if sym in PILOTS:
            continue
        data = qam256(rng, subcarriers)
        received = (AMPLITUDE * desired[None, :] * data[:, None]
                    + INTERFERER * interferer[None, :] * qpsk(rng, (subcarriers, 1))
                    + cgauss(rng, (subcarriers, ANTENNAS), NOISE_SIGMA ** 2))
        weight = min(max((sym - first) / (last - first), 0.0), 1.0)
        sent.append(data)
        for irc in (True, False):
            lanes = np.empty(subcarriers, complex)
            for seg in range(segments):
                row = (1.0 - weight) * solved[irc][(seg, first)] + weight * solved[irc][(seg, last)]
                band = slice(24 * seg, 24 * seg + 24)
                lanes[band] = received[band] @ row / ramp[band]
            out[irc].append(lanes)
    sent = np.concatenate(sent)
    result = {}
    for irc in (True, False):
        lanes = np.concatenate(out[irc])
        gain = np.vdot(sent, lanes) / np.vdot(sent, sent)
        error = lanes - gain * sent
        result[irc] = 10.0 * np.log10(np.abs(gain) ** 2 * np.mean(np.abs(sent) ** 2) / np.mean(np.abs(error) ** 2))
    return result[True], result[False]


def main():
    rng = np.random.default_rng(7)
    desired = cgauss(rng, ANTENNAS)
    interferer = cgauss(rng, ANTENNAS)
    desired *= np.sqrt(ANTENNAS) / np.linalg.norm(desired)
    interferer *= np.sqrt(ANTENNAS) / np.linalg.norm(interferer)

    # Monte-Carlo over noise, data and interferer symbols
    irc_db = []
    mmse_db = []
    for index in range(REALIZATIONS):
        irc, mmse = one_slot(rng, desired, interferer)
        irc_db.append(irc)
        mmse_db.append(mmse)
        if index % 50 == 49:
            print(f"{index + 1} slots: IRC {np.mean(irc_db):.2f} dB, MMSE {np.mean(mmse_db):.2f} dB", flush=True)
    gains = np.array(irc_db) - np.array(mmse_db)
    # Show what the timing ramp measured through the interference costs
    ramp_free = np.array([one_slot(rng, desired, interferer, False) for _ in range(REALIZATIONS // 4)])
    print(f"without the ramp measurement: IRC {ramp_free[:, 0].mean():.2f} dB, MMSE {ramp_free[:, 1].mean():.2f} dB",
          flush=True)
    tolerance = max(1.0, np.ceil(30.0 * gains.std() / np.sqrt(SLOT_PAIRS)) / 10.0)
    print(f"gain {gains.mean():.2f} dB, spread {gains.std():.2f} dB a slot, tolerance {tolerance:.1f} dB "
          f"for the mean of {SLOT_PAIRS} slot pairs", flush=True)

    # Write the case the irc_gain run reads
    path = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases" / "irc_interferer.txt"
    with open(path, "w") as handle:
        handle.write("# generated by dv/model/irc_gain.py, one value a line: desired and interferer channel of\n")
        handle.write("# 8 antennas (re, im), PRBs, amplitude, interferer amplitude, noise sigma, then the IRC SINR,\n")
        handle.write("# MMSE SINR, gain and gain spread of one slot in dB, slot pairs to average, tolerance in dB\n")
        values = [part for value in np.concatenate([desired, interferer]) for part in (value.real, value.imag)]
        values += [PRBS, AMPLITUDE, INTERFERER, NOISE_SIGMA, np.mean(irc_db), np.mean(mmse_db), gains.mean(),
                   gains.std(), SLOT_PAIRS, tolerance]
        for value in values:
            handle.write(f"{value:.9g}\n")
    print(f"wrote {path.name}", flush=True)
    print("PASS irc_gain_model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
