"""Double-precision model of the Tornio-CE estimation and MRC chain."""

import numpy as np

SC_SPACING = 30.0e3

# Tapped delay lines (delay in seconds, power in dB) from Appendix A, Tables A.1
# to A.3, of "Pilot-based uplink OFDMA channel estimation study"
CHANNELS = {
    "ped_a": ([0.0, 0.11e-6, 0.19e-6, 0.41e-6], [0.0, -9.7, -19.2, -22.8]),
    "veh_b": ([0.0, 0.30e-6, 8.9e-6, 12.9e-6, 17.1e-6, 20.0e-6], [-2.5, 0.0, -12.8, -10.0, -25.2, -16.0]),
    "sui_5": ([0.0, 5.0e-6, 10.0e-6], [0.0, -5.0, -10.0]),
}


def jakes_gains(rng, doppler_hz, times, oscillators=16):
    """Rayleigh tap gains over time by a sum of sinusoids with Jakes' spectrum."""
    angle = 2.0 * np.pi * (np.arange(oscillators) + rng.uniform()) / oscillators
    phase = rng.uniform(0.0, 2.0 * np.pi, (2, oscillators))
    omega = 2.0 * np.pi * doppler_hz * np.cos(angle)
    arg = np.outer(times, omega)
    real = np.cos(arg + phase[0]).sum(axis=1)
    imag = np.sin(arg + phase[1]).sum(axis=1)
    return (real + 1j * imag) / np.sqrt(oscillators)


def channel_response(rng, model, antennas, subcarriers, times, doppler_hz=0.0):
    """Frequency response H[time, subcarrier, antenna] of a tapped delay line."""
    delays, powers = CHANNELS[model]
    power = 10.0 ** (np.asarray(powers) / 10.0)
    power /= power.sum()
    response = np.zeros((len(times), len(subcarriers), antennas), complex)
    for delay, tap_power in zip(delays, power):
        ramp = np.exp(-2j * np.pi * SC_SPACING * np.asarray(subcarriers) * delay)
        for ant in range(antennas):
            gains = jakes_gains(rng, doppler_hz, times) * np.sqrt(tap_power)
            response[:, :, ant] += np.outer(gains, ramp)
    return response


def pilot_positions(first_sc, count_sc, comb, offset):
    """Carrier subcarriers of a user's pilot REs, aligned to subcarrier zero."""
    first = first_sc + (offset - first_sc) % comb
    return np.arange(first, first_sc + count_sc, comb)


def ls_estimate(received, pilots):
    """Least-squares estimate y / p at each pilot RE (antennas last)."""
    return received / pilots[:, None]


def despread(estimates, codes):
    """Despread one port of a comb group over blocks of four pilots."""
    count = estimates.shape[0]
    blocks = (count - 1) // 4 + 1
    out = []
    for block in range(blocks):
        start = min(4 * block, count - 4)
        window = slice(start, start + 4)
        out.append((estimates[window] * np.conj(codes[window])[:, None]).mean(axis=0))
    return np.array(out)


def interpolate(positions, estimates, first_sc, count_sc):
    """Linear interpolation with the end lines extended past the first and last pilot."""
    subcarriers = np.arange(first_sc, first_sc + count_sc)
    if len(positions) == 1:
        return np.repeat(estimates[:1], count_sc, axis=0)
    out = np.empty((count_sc, estimates.shape[1]), complex)
    for index, sc in enumerate(subcarriers):
        right = int(np.clip(np.searchsorted(positions, sc, side="right"), 1, len(positions) - 1))
        p0, p1 = positions[right - 1], positions[right]
        weight = (sc - p0) / (p1 - p0)
        out[index] = estimates[right - 1] + weight * (estimates[right] - estimates[right - 1])
    return out


def segment_means(channel, first_sc, count_sc):
    """Mean channel over each two-PRB bundle of the allocation."""
    means = []
    for sc in range(first_sc, first_sc + count_sc, 12):
        bundle = (sc // 24) * 24
        low = max(bundle, first_sc) - first_sc
        high = min(bundle + 24, first_sc + count_sc) - first_sc
        means.append((sc, channel[low:high].mean(axis=0)))
    return means


def mrc(mean_channel, received):
    """MRC of the received antennas with a segment's mean channel."""
    return np.conj(mean_channel) @ received / np.vdot(mean_channel, mean_channel).real


def noise_terms(comb):
    """Noise-only MSE terms over sigma^2/A^2: pilot, interpolated, extrapolated."""
    return 1.0, (2 * comb - 1) / (3 * comb), (8 * comb - 1) / (3 * comb)
