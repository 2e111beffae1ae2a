#!/usr/bin/env python3
"""Checks of the double-precision model"""

import sys

import numpy as np

import tce_model


def measure_noise_terms(comb, realizations, rng, sigma=0.1, prbs=4):
    count_sc = 12 * prbs
    positions = tce_model.pilot_positions(0, count_sc, comb, 0)
    sums = np.zeros(3)
    counts = np.zeros(3)
    for _ in range(realizations):
        gain = (rng.normal() + 1j * rng.normal()) / np.sqrt(2)
        noise = sigma * (rng.normal(size=len(positions)) + 1j * rng.normal(size=len(positions))) / np.sqrt(2)
        estimate = tce_model.interpolate(positions, (gain + noise)[:, None], 0, count_sc)[:, 0]
        error = np.abs(estimate - gain) ** 2
        sc = np.arange(count_sc)
        classes = np.where(np.isin(sc, positions), 0, np.where(sc > positions[-1], 2, 1))
        for cls in range(3):
            sums[cls] += error[classes == cls].sum()
            counts[cls] += (classes == cls).sum()
    return sums / counts / sigma ** 2


def smoothing_noise(comb, realizations, rng, prbs=24, sigma=0.1):
    """Noise of DFT smoothing on a noise-only sequence, over the study's L/M."""
    count = len(tce_model.pilot_positions(0, 12 * prbs, comb, 0))
    total = 0.0
    for _ in range(realizations):
        noise = sigma * (rng.normal(size=(count, 1)) + 1j * rng.normal(size=(count, 1))) / np.sqrt(2)
        out = tce_model.dft_smoothing(noise, 0, 0, prbs, comb, 0, 0.0)
        total += np.mean(np.abs(out[12:-12]) ** 2)
    points = tce_model.dft_subbands(comb, prbs)[0]
    length = max(1, (comb * points * 512) >> 12)
    return total / realizations / sigma ** 2, length / points


def smoothing_error(rng, offset, shift, comb=2, prbs=8, realizations=4):
    """Noiseless Pedestrian-A MSE of DFT smoothing of a one-port user with a timing offset and a shift."""
    first_sc = 48
    count_sc = 12 * prbs
    subcarriers = np.arange(first_sc, first_sc + count_sc)
    total = 0.0
    for _ in range(realizations):
        channel = tce_model.channel_response(rng, "ped_a", 8, subcarriers, [0.0])[0]
        channel = channel * np.exp(-2j * np.pi * tce_model.SC_SPACING * subcarriers * offset)[:, None]
        positions = tce_model.pilot_positions(first_sc, count_sc, comb, 0)
        pilots = np.exp(1j * np.pi / 4 * (2 * rng.integers(0, 4, len(positions)) + 1))
        received = channel[positions - first_sc] * (pilots * tce_model.code(shift, len(positions)))[:, None]
        out, step, _ = tce_model.estimate_user(received, pilots, first_sc, count_sc, comb, 0, shift, "dft")
        total += np.mean(np.abs(out * tce_model.ramp(step, subcarriers)[:, None] - channel) ** 2)
    return 10.0 * np.log10(total / realizations)


def evm_flat(rng, receiver, offset, prbs=8, comb=4, interferer=False):
    """Noiseless flat-channel 256-QAM EVM through one receiver, with a timing offset in seconds."""
    first_sc = 24
    count_sc = 12 * prbs
    subcarriers = np.arange(first_sc, first_sc + count_sc)
    gain = (rng.normal(size=8) + 1j * rng.normal(size=8)) / np.sqrt(2)
    ramp = np.exp(-2j * np.pi * tce_model.SC_SPACING * subcarriers * offset)
    channel = ramp[:, None] * gain[None, :]

    # Estimate from one pilot symbol
    positions = tce_model.pilot_positions(first_sc, count_sc, comb, 1)
    pilots = np.exp(1j * np.pi / 4 * (2 * rng.integers(0, 4, len(positions)) + 1))
    received = channel[positions - first_sc] * pilots[:, None]
    estimate, step, _ = tce_model.estimate_user(received, pilots, first_sc, count_sc, comb, 1)

    # Data with an optional co-channel interferer that the covariance holds
    data = tce_model.qam(rng, 8, count_sc)
    samples = channel * data[:, None]
    covariance = 1.0e-6 * np.eye(8)
    if interferer:
        other = (rng.normal(size=8) + 1j * rng.normal(size=8)) / np.sqrt(2)
        samples = samples + np.outer(tce_model.qam(rng, 8, count_sc), other)
        covariance = covariance + np.outer(other, other.conj())
    out = np.empty(count_sc, complex)
    for start, mean in tce_model.segment_means(estimate, first_sc, count_sc):
        column = mean[:, None]
        if receiver == "mrc":
            weights = tce_model.mrc_weights(column)
        elif receiver == "mmse":
            weights = tce_model.mmse_weights(column, 1.0e-6)
        else:
            weights = tce_model.irc_weights(column, covariance)
        rows = slice(start - first_sc, start - first_sc + 12)
        out[rows] = (samples[rows] @ weights.T)[:, 0]
    out *= tce_model.ramp(-step, subcarriers)
    return 10.0 * np.log10(np.mean(np.abs(out - data) ** 2) / np.mean(np.abs(data) ** 2))


def group_mse(rng, model, comb, ports, offset, snr_db, estimator, prbs=24, realizations=4):
    """MSE of the ports of a one-user group with a timing offset in seconds, against the true channels."""
    first_sc = 48
    count_sc = 12 * prbs
    subcarriers = np.arange(first_sc, first_sc + count_sc)
    ramp = np.exp(-2j * np.pi * tce_model.SC_SPACING * subcarriers * offset)[:, None]
    total = 0.0
    for _ in range(realizations):
        base = int(rng.integers(0, 8))
        spacing = {1: 8, 2: 4, 3: 2, 4: 2}[ports]
        shifts = [(base + spacing * port) % 8 for port in range(ports)]
        comb_offset = int(rng.integers(0, comb))
        positions = tce_model.pilot_positions(first_sc, count_sc, comb, comb_offset)
        pilots = np.exp(1j * np.pi / 4 * (2 * rng.integers(0, 4, len(positions)) + 1))
        if model == "flat":
            channels = [ramp * ((rng.normal(size=8) + 1j * rng.normal(size=8)) / np.sqrt(2))[None, :]
                        for _ in shifts]
        else:
            channels = [ramp * tce_model.channel_response(rng, model, 8, subcarriers, [0.0])[0] for _ in shifts]
        received = sum(channel[positions - first_sc] * (pilots * tce_model.code(shift, len(positions)))[:, None]
                       for channel, shift in zip(channels, shifts))
        sigma = 10.0 ** (-snr_db / 20.0)
        received = received + sigma * (rng.normal(size=received.shape) + 1j * rng.normal(size=received.shape)) / np.sqrt(2)
        outs, step, _ = tce_model.estimate_group(received, pilots, first_sc, count_sc, comb, comb_offset, shifts,
                                                 estimator)
        total += np.mean([np.mean(np.abs(out * tce_model.ramp(step, subcarriers)[:, None] - channel) ** 2)
                          for out, channel in zip(outs, channels)])
    return 10.0 * np.log10(total / realizations)


def main():
    rng = np.random.default_rng(1)
    failed = 0

    # Check the noise-only terms of linear interpolation
    for comb in (2, 4, 8):
        measured = measure_noise_terms(comb, 4000, rng)
        for name, value, theory in zip(("pilot", "interpolated", "extrapolated"), measured,
                                       tce_model.noise_terms(comb)):
            ok = abs(value / theory - 1.0) < 0.05
            failed += not ok
            print(f"D={comb} {name}: {value:.4f} against {theory:.4f} {'ok' if ok else 'off'}", flush=True)

    # Check the smoothing noise term L/M
    for comb in (2, 4):
        value, theory = smoothing_noise(comb, 400, rng)
        ok = abs(value / theory - 1.0) < 0.05
        failed += not ok
        print(f"D={comb} DFT smoothing noise: {value:.4f} against L/M {theory:.4f} {'ok' if ok else 'off'}",
              flush=True)

    # Check DFT smoothing of one port against timing offsets and shifts
    for offset in (0.0, 0.25e-6, 1.0e-6):
        worst = max(smoothing_error(rng, offset, shift) for shift in range(8))
        ok = worst < -35.0
        failed += not ok
        print(f"D=2 DFT smoothing, noiseless Pedestrian-A, offset {offset * 1e6:.2f} us, shifts 0 to 7: "
              f"worst MSE {worst:.1f} dB {'ok' if ok else 'off'}", flush=True)

    # Check noiseless EVM through every receiver, with and without a timing offset
    for receiver in ("mrc", "mmse", "irc"):
        for offset in (0.0, 0.8e-6, -2.0e-6):
            evm = max(evm_flat(rng, receiver, offset) for _ in range(20))
            ok = evm < -40.0
            failed += not ok
            print(f"{receiver} offset {offset * 1e6:+.1f} us: worst EVM {evm:.1f} dB {'ok' if ok else 'off'}",
                  flush=True)
    evm = max(evm_flat(rng, "irc", 0.5e-6, interferer=True) for _ in range(20))
    ok = evm < -40.0
    failed += not ok
    print(f"irc with a co-channel interferer: worst EVM {evm:.1f} dB {'ok' if ok else 'off'}", flush=True)
    # Check a port of a one-user group of two to four ports against a one-port group on a flat
    # channel, and against the same group without offset on Pedestrian-A, where despreading over
    # four pilots costs the group its own loss whatever the offset
    for model in ("flat", "ped_a"):
        for estimator in ("linear", "dft"):
            for comb in (2, 4, 8):
                offset = 0.9 / (16.0 * comb * tce_model.SC_SPACING)
                seed = int(rng.integers(0, 1 << 30))
                single = group_mse(np.random.default_rng(seed), model, comb, 1, offset, 30.0, estimator)
                for ports in (2, 3, 4):
                    value = group_mse(np.random.default_rng(seed), model, comb, ports, offset, 30.0, estimator)
                    still = group_mse(np.random.default_rng(seed), model, comb, ports, 0.0, 30.0, estimator)
                    reference = single if model == "flat" else still
                    ok = value <= reference + 1.0
                    failed += not ok
                    print(f"{model} {estimator} D={comb} {ports} ports at 30 dB, offset {offset * 1e6:.2f} us: "
                          f"{value:.1f} dB, without offset {still:.1f} dB, one port {single:.1f} dB "
                          f"{'ok' if ok else 'off'}", flush=True)
    print(("PASS" if failed == 0 else "FAIL") + " check_model")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
