"""Double-precision model of Tornio-CE"""

import math
import pathlib

import numpy as np

SC_SPACING = 30.0e3
SYMBOLS = 14
SYMBOL_TIME = 0.5e-3 / SYMBOLS
CARRIER_HZ = 3.6e9
LIGHT_SPEED = 2.99792458e8
BUNDLE_SC = 24

# Tapped delay lines (delay in seconds, power in dB) from Appendix A, Tables A.1
# to A.3, of "Pilot-based uplink OFDMA channel estimation study"
CHANNELS = {
    "ped_a": ([0.0, 0.11e-6, 0.19e-6, 0.41e-6], [0.0, -9.7, -19.2, -22.8]),
    "veh_b": ([0.0, 0.30e-6, 8.9e-6, 12.9e-6, 17.1e-6, 20.0e-6], [-2.5, 0.0, -12.8, -10.0, -25.2, -16.0]),
    "sui_5": ([0.0, 5.0e-6, 10.0e-6], [0.0, -5.0, -10.0]),
}


def doppler_hz(speed_kmh):
    return speed_kmh / 3.6 * CARRIER_HZ / LIGHT_SPEED


# SUI-5 has no speed, so it keeps the 2 Hz of Table A.3
CASES = {
    "ped_a_3": ("ped_a", doppler_hz(3.0)),
    "ped_a_120": ("ped_a", doppler_hz(120.0)),
    "veh_b_120": ("veh_b", doppler_hz(120.0)),
    "sui_5": ("sui_5", 2.0),
}

SNR_GRID_DB = list(range(-5, 31, 5))


# ----------------------------------------------------------------------
# Channels
# ----------------------------------------------------------------------

def jakes_gains(rng, doppler, times, oscillators=16):
    """Rayleigh gain over time by a sum of sinusoids with Jakes' spectrum."""
    angle = 2.0 * np.pi * (np.arange(oscillators) + rng.uniform()) / oscillators
    phase = rng.uniform(0.0, 2.0 * np.pi, (2, oscillators))
    omega = 2.0 * np.pi * doppler * np.cos(angle)
    arg = np.outer(times, omega)
    real = np.cos(arg + phase[0]).sum(axis=1)
    imag = np.sin(arg + phase[1]).sum(axis=1)
    return (real + 1j * imag) / np.sqrt(oscillators)


def tap_gains(rng, model, antennas, times, doppler):
    """Tap gains G[time, tap, antenna] of one tapped-delay-line realization."""
    delays, powers = CHANNELS[model]
    power = 10.0 ** (np.asarray(powers) / 10.0)
    power /= power.sum()
    gains = np.zeros((len(times), len(delays), antennas), complex)
    for tap, tap_power in enumerate(power):
        for ant in range(antennas):
            gains[:, tap, ant] = jakes_gains(rng, doppler, times) * np.sqrt(tap_power)
    return gains


def response_from_taps(gains, delays, subcarriers):
    """Frequency response H[time, subcarrier, antenna] at carrier subcarriers."""
    ramp = np.exp(-2j * np.pi * SC_SPACING * np.outer(np.asarray(subcarriers), delays))
    return np.einsum("kt,sta->ska", ramp, gains)


def channel_response(rng, model, antennas, subcarriers, times, doppler=0.0):
    """Frequency response H[time, subcarrier, antenna] of a fresh realization."""
    gains = tap_gains(rng, model, antennas, times, doppler)
    return response_from_taps(gains, CHANNELS[model][0], subcarriers)


# ----------------------------------------------------------------------
# Pilot geometry and least squares
# ----------------------------------------------------------------------

def first_pilot(first_sc, comb, offset):
    return first_sc + (offset - first_sc) % comb


def pilot_positions(first_sc, count_sc, comb, offset):
    """Carrier subcarriers of a user's pilot REs, aligned to subcarrier zero."""
    return np.arange(first_pilot(first_sc, comb, offset), first_sc + count_sc, comb)


def effective_shift(cshift, cover):
    return (cshift + 4 * cover) % 8


def code(shift, count):
    """Cover and cyclic-shift code W[(s k) mod 8] of pilot indices 0 to count - 1."""
    return np.exp(1j * np.pi * ((shift * np.arange(count)) % 8) / 4.0)


def ls_estimate(received, pilots, shift=0):
    """Least-squares estimate y / (p W) at each pilot RE (antennas last)."""
    return received / (pilots * code(shift, len(pilots)))[:, None]


def despread(estimates, positions, comb):
    """Mean over blocks of four pilots, the last block ending at the last pilot."""
    count = estimates.shape[0]
    last = (count - 1) // 4
    starts = [4 * block for block in range(last)] + [count - 4]
    values = np.array([estimates[start:start + 4].mean(axis=0) for start in starts])
    places = np.array([positions[start] + 3 * comb // 2 for start in starts])
    return places, values


# ----------------------------------------------------------------------
# Timing ramp
# ----------------------------------------------------------------------

def phase_step(positions, estimates, spacing):
    """Ramp in turns a subcarrier from products of estimates exactly spacing apart."""
    total = 0.0j
    anchor = 0
    for index in range(1, len(positions)):
        gap = positions[index] - positions[anchor]
        if gap == spacing:
            total += np.vdot(estimates[anchor], estimates[index])
            anchor = index
        elif gap > spacing:
            anchor = index
    if total == 0:
        return 0.0
    return np.angle(total) / (2.0 * np.pi * spacing)


def ramp(step, subcarriers):
    return np.exp(2j * np.pi * step * np.asarray(subcarriers, float))


# ----------------------------------------------------------------------
# Estimators, each from ramp-free LS estimates to every subcarrier of the allocation
# ----------------------------------------------------------------------

def interpolate(positions, estimates, first_sc, count_sc):
    """Linear interpolation with the end lines extended past the first and last pilot."""
    subcarriers = np.arange(first_sc, first_sc + count_sc)
    if len(positions) == 1:
        return np.repeat(estimates[:1], count_sc, axis=0)
    right = np.clip(np.searchsorted(positions, subcarriers, side="right"), 1, len(positions) - 1)
    p0 = np.asarray(positions)[right - 1]
    p1 = np.asarray(positions)[right]
    weight = ((subcarriers - p0) / (p1 - p0))[:, None]
    return estimates[right - 1] + weight * (estimates[right] - estimates[right - 1])


def average_bundles(positions, estimates):
    """Replace each pilot by the mean of the pilots in its two-PRB bundle."""
    bundles = np.asarray(positions) // BUNDLE_SC
    out = np.empty_like(estimates)
    for bundle in np.unique(bundles):
        members = bundles == bundle
        out[members] = estimates[members].mean(axis=0)
    return out


def averaging(positions, estimates, first_sc, count_sc):
    return interpolate(positions, average_bundles(positions, estimates), first_sc, count_sc)


def correlation(delay, lags):
    """Real frequency correlation of a two-sided exponential delay profile centered on zero."""
    return 1.0 / (1.0 + (2.0 * np.pi * delay * SC_SPACING * np.asarray(lags, float)) ** 2)


def design_matrix(comb, delay, snr):
    """Bank matrix C_D: row k, column j weights the estimate at bundle subcarrier j."""
    matrix = np.zeros((BUNDLE_SC, BUNDLE_SC))
    rows = np.arange(BUNDLE_SC)
    for offset in range(comb):
        columns = np.arange(offset, BUNDLE_SC, comb)
        r_pp = correlation(delay, columns[:, None] - columns[None, :])
        r_hp = correlation(delay, rows[:, None] - columns[None, :])
        matrix[:, columns] = r_hp @ np.linalg.inv(r_pp + np.eye(len(columns)) / snr)
    return matrix


# Design point of each bank, by class (2 x SNR class + delay class): SNR in dB and delay in seconds
BANK_DESIGN = [(snr_db, delay) for snr_db in (-5.0, 5.0, 15.0, 25.0) for delay in (0.1e-6, 3.0e-6)]


def design_banks():
    """Eight banks of three matrices, quantized to 16 bits with 14 fraction bits as the block holds them."""
    banks = []
    for snr_db, delay in BANK_DESIGN:
        matrices = {}
        for comb in (2, 4, 8):
            matrix = np.round(design_matrix(comb, delay, 10.0 ** (snr_db / 10.0)) * 2 ** 14)
            matrices[comb] = np.clip(matrix, -32768, 32767) / 2 ** 14
        banks.append(matrices)
    return banks


def lmmse(positions, estimates, first_sc, count_sc, comb, offset, matrix):
    """Per-bundle LMMSE with one bank matrix, a missing pilot taking its nearest present one."""
    out = np.empty((count_sc, estimates.shape[1]), complex)
    where = {int(sc): index for index, sc in enumerate(positions)}
    for start in range((first_sc // BUNDLE_SC) * BUNDLE_SC, first_sc + count_sc, BUNDLE_SC):
        columns = np.arange(offset, BUNDLE_SC, comb)
        present = [m for m, column in enumerate(columns) if start + column in where]
        values = []
        for m, column in enumerate(columns):
            nearest = min(present, key=lambda other: (abs(other - m), other))
            values.append(estimates[where[start + columns[nearest]]])
        bundle = matrix[:, columns] @ np.array(values)
        low = max(start, first_sc)
        high = min(start + BUNDLE_SC, first_sc + count_sc)
        out[low - first_sc:high - first_sc] = bundle[low - start:high - start]
    return out


def dft_sizes(limit):
    sizes = set()
    for a in range(8):
        for b in range(4):
            for c in range(3):
                size = 24 * 2 ** a * 3 ** b * 5 ** c
                if size <= limit:
                    sizes.add(size)
    return sorted(sizes)


def dft_subbands(comb, prb_count):
    """Sub-bands (IDFT size, first pilot indices, splits) of an allocation, None for the fallback."""
    subcarriers = 12 * prb_count
    if subcarriers // comb < 12:
        return None
    pilots = -(-subcarriers // comb)
    edge = 24 // comb
    width = pilots + 2 * edge
    for count in range(1, 5):
        for points in dft_sizes(1152 // comb):
            if count == 1:
                if points >= width:
                    return points, [-edge - (points - width) // 2], []
                continue
            if count * points < width + 2 * edge * (count - 1):
                continue
            stride = -(-(width - points) // (count - 1))
            if stride > points - 2 * edge:
                continue
            spare = (count - 1) * stride + points - width
            starts = [-edge - spare // 2 + band * stride for band in range(count)]
            splits = []
            for band in range(count - 1):
                low = starts[band + 1] + edge
                high = starts[band] + points - edge
                split = 12 * (((low + high) * comb // 2) // 12)
                guarded = all(split - first >= low * comb and split - 1 - first < high * comb
                              for first in range(comb))
                if not (0 < split < subcarriers and (not splits or split > splits[-1]) and guarded):
                    break
                splits.append(split)
            if len(splits) == count - 1:
                return points, starts, splits
    return None


def mirror(index, count):
    if index < 0:
        return min(-index, count - 1)
    if index > count - 1:
        return max(2 * (count - 1) - index, 0)
    return index


def dft_smoothing(sequence, first_sc, prb_start, prb_count, comb, shift, step, spacing=8,
                  window_len=512, extension=None):
    """DFT smoothing of one port from its comb group's sequence z[k, antenna].

    shift and step are the port's relative to the group's first port, whose code
    and ramp the sequence no longer carries. extension(k) gives the sequence at
    a pilot index k outside it, and mirroring is used without it.
    """
    plan = dft_subbands(comb, prb_count)
    if plan is None:
        return None
    points, starts, splits = plan
    count = sequence.shape[0]
    forward = comb * points
    window = min(window_len, (512 * spacing) >> int(math.log2(comb)))
    length = max(1, (forward * window) >> 12)
    precursor = length >> 2
    alloc = 12 * prb_start
    out = np.zeros((12 * prb_count, sequence.shape[1]), complex)
    bounds = [0] + splits + [12 * prb_count]
    for band, start in enumerate(starts):
        indices = start + np.arange(points)
        taps = sequence[[mirror(index, count) for index in indices]]
        if extension is not None:
            for place in np.flatnonzero((indices < 0) | (indices >= count)):
                taps[place] = extension(int(indices[place]))
        delay = np.fft.ifft(taps, axis=0) * points
        to_forward = int(round(forward * ((-step) % 1.0))) % forward
        to_idft = int(round(points * ((-comb * step) % 1.0))) % points
        cyclic = shift * points // 8
        first_out = (to_forward - precursor) % forward
        first_in = (to_idft - precursor - cyclic) % points
        padded = np.zeros((forward, sequence.shape[1]), complex)
        bins = np.arange(length)
        padded[(first_out + bins) % forward] = delay[(first_in + bins) % points]
        values = np.fft.fft(padded, axis=0) / points

        # Rotate back the code value at the sub-band's first pilot
        values = values * np.exp(-1j * np.pi * ((shift * start) % 8) / 4.0)
        subcarriers = first_sc + start * comb + np.arange(forward)
        keep = (subcarriers >= alloc + bounds[band]) & (subcarriers < alloc + bounds[band + 1])
        out[subcarriers[keep] - alloc] = values[keep] * ramp(-step, subcarriers[keep])[:, None]
    return out


# ----------------------------------------------------------------------
# Measurements and adaptive selection
# ----------------------------------------------------------------------

USEFUL_SYMBOL = 1.0 / SC_SPACING
DELAY_UNIT = USEFUL_SYMBOL / 4096
SNR_THRESHOLDS_DB = (0.0, 10.0, 20.0)
DELAY_THRESHOLD = 61
CLASS_MAP = 0x11443232
POLICY_NAMES = {1: "linear", 2: "averaging", 3: "dft", 4: "lmmse"}


def measure(positions, estimates, spacing, multi_port=False):
    """SNR in dB and RMS delay spread in units of 1/4096 symbol from lags 0, S and 2S."""
    sums = np.zeros(3, complex)
    previous = None
    anchor = 0
    run = False
    for index in range(1, len(positions)):
        gap = positions[index] - positions[anchor]
        if gap == spacing:
            if run:
                now = estimates[index]
                sums += [np.vdot(now, now), np.vdot(estimates[anchor], now), np.vdot(estimates[previous], now)]
            previous, anchor, run = anchor, index, True
        elif gap > spacing:
            anchor, run = index, False
    power0 = sums[0].real
    lag1 = abs(sums[1])
    lag2 = abs(sums[2])
    num = 4 * lag1 - lag2
    den = 3 * power0 - 4 * lag1 + lag2
    dif = lag1 - lag2
    if num <= 0:
        return -128.0, 0.0
    snr = 128.0 if den <= 0 else 10.0 * np.log10(num / den) - (10.0 * np.log10(4.0) if multi_port else 0.0)
    delay = 0.0 if dif <= 0 else np.sqrt(dif / num) * 4096.0 / (np.sqrt(2.0) * np.pi * spacing)
    return snr, delay


def measure_flagged(positions, estimates, spacing, multi_port=False):
    """SNR, delay spread and whether each could be measured: no triple or no noise term flags the SNR."""
    snr, delay = measure(positions, estimates, spacing, multi_port)
    measured = -128.0 < snr < 128.0
    return snr, delay, measured, snr > -128.0


def choose(snr, delay, comb, prb_count, thresholds=SNR_THRESHOLDS_DB, delay_threshold=DELAY_THRESHOLD,
           class_map=CLASS_MAP):
    """Estimator of an adaptive user and its class, from the selection rule."""
    snr_class = sum(snr >= threshold for threshold in thresholds)
    delay_class = int(delay >= delay_threshold)
    klass = 2 * snr_class + delay_class
    wanted = POLICY_NAMES.get((class_map >> (4 * klass)) & 15, "linear")
    if wanted == "dft" and prb_count < comb:
        wanted = "linear"
    return wanted, klass


# ----------------------------------------------------------------------
# Receivers
# ----------------------------------------------------------------------

def segment_means(channel, first_sc, count_sc):
    """Mean channel over each two-PRB bundle of the allocation, keyed by PRB start."""
    means = []
    for sc in range(first_sc, first_sc + count_sc, 12):
        bundle = (sc // BUNDLE_SC) * BUNDLE_SC
        low = max(bundle, first_sc) - first_sc
        high = min(bundle + BUNDLE_SC, first_sc + count_sc) - first_sc
        means.append((sc, channel[low:high].mean(axis=0)))
    return means


def mrc_weights(channel):
    """MRC weights W[layer, antenna] of a channel H[antenna, layer]."""
    energy = np.einsum("al,al->l", channel.conj(), channel).real
    return channel.conj().T / energy[:, None]


def mmse_weights(channel, noise):
    """Diagonal-noise MMSE weights (H^H H + N I)^-1 H^H."""
    layers = channel.shape[1]
    gram = channel.conj().T @ channel
    return np.linalg.solve(gram + noise * np.eye(layers), channel.conj().T)


IRC_LOADING = (2.0 ** -4, 2.0 ** 3)
IRC_LOADING_FLOOR = (2.0 ** -30, 2.0 ** -23)


def irc_loading(noise, solver_pass=0):
    """Diagonal loading of an IRC solver pass, never below the floor of that pass."""
    return max(IRC_LOADING[solver_pass] * noise, IRC_LOADING_FLOOR[solver_pass])


def irc_weights(channel, covariance, loading=0.0):
    """MMSE-IRC weights (H^H R^-1 H + I)^-1 H^H R^-1 with R loaded on its diagonal."""
    loaded = covariance + loading * np.eye(covariance.shape[0])
    whitened = np.linalg.solve(loaded, channel)
    gram = channel.conj().T @ whitened
    return np.linalg.solve(gram + np.eye(channel.shape[1]), whitened.conj().T)


def mrc(mean_channel, received):
    """MRC of the received antennas with a segment's mean channel."""
    return np.conj(mean_channel) @ received / np.vdot(mean_channel, mean_channel).real


def qam(rng, bits, count):
    """Unit-power square QAM symbols."""
    levels = 1 << (bits // 2)
    norm = np.sqrt(2.0 * (levels * levels - 1) / 3.0)
    i_level = rng.integers(0, levels, count)
    q_level = rng.integers(0, levels, count)
    return ((2 * i_level - levels + 1) + 1j * (2 * q_level - levels + 1)) / norm


# ----------------------------------------------------------------------
# Estimation of one user and pilot symbol
# ----------------------------------------------------------------------

ESTIMATORS = ("linear", "averaging", "dft", "lmmse")
BANKS = None
RULE = None


def estimate_user(received, pilots, first_sc, count_sc, comb, offset, shift=0, estimator="linear",
                  step=None, banks=None):
    """Ramp-free estimate of one single-port user, with the ramp step and the estimator it used.

    received holds the samples y[k, antenna] at the user's pilot REs and pilots
    the host's unit-modulus pilot values. When step is None it is measured from
    these pilots, as at the user's first pilot symbol. An adaptive user picks
    its estimator from the SNR and delay spread of these pilots.
    """
    global BANKS
    global RULE
    positions = pilot_positions(first_sc, count_sc, comb, offset)[:len(pilots)]
    estimates = ls_estimate(received, pilots, shift)
    if step is None:
        step = phase_step(positions, estimates, comb)
    flat = estimates * ramp(-step, positions)[:, None]
    RULE = RULE or read_rule()
    measured = user_states([measure_states(positions, estimates, comb)])
    wanted, _, klass = choose_by_mse(measured, comb, False, count_sc // 12, RULE[0], RULE[1])
    if estimator == "adaptive":
        estimator = wanted
    if estimator == "dft" and count_sc // 12 < comb:
        estimator = "linear"

    # Run the estimator
    if estimator == "linear":
        out = interpolate(positions, flat, first_sc, count_sc)
    elif estimator == "averaging":
        out = averaging(positions, flat, first_sc, count_sc)
    elif estimator == "lmmse":
        if banks is None:
            BANKS = BANKS or design_banks()
            banks = BANKS
        out = lmmse(positions, flat, first_sc, count_sc, comb, offset % comb, banks[klass][comb])
    elif estimator == "dft":
        # Smooth the ramp-free estimates, because a one-port group is its own first port
        out = dft_smoothing(flat, positions[0], first_sc // 12, count_sc // 12, comb, 0, 0.0)
    else:
        raise ValueError(f"unknown estimator {estimator}")
    return out, step, estimator


def noise_terms(comb):
    """Noise-only MSE terms over sigma^2/A^2: pilot, interpolated, extrapolated."""
    return 1.0, (2 * comb - 1) / (3 * comb), (8 * comb - 1) / (3 * comb)


# ----------------------------------------------------------------------
# Comb group of one user with several ports
# ----------------------------------------------------------------------

def group_step(positions, sequence, shifts, comb):
    """One ramp for every port of a user, from the products of its despread estimates summed over ports."""
    if len(shifts) == 1:
        return phase_step(positions, sequence * np.conj(code(shifts[0], len(positions)))[:, None], comb)
    total = 0.0j
    for shift in shifts:
        places, values = despread(sequence * np.conj(code(shift, len(positions)))[:, None], positions, comb)
        anchor = 0
        for index in range(1, len(places)):
            gap = places[index] - places[anchor]
            if gap == 4 * comb:
                total += np.vdot(values[anchor], values[index])
                anchor = index
            elif gap > 4 * comb:
                anchor = index
    return 0.0 if total == 0 else np.angle(total) / (2.0 * np.pi * 4 * comb)


def shift_spacing(shifts):
    """Smallest cyclic distance between the shifts of a group, in eighths of the symbol, 8 for one port."""
    if len(shifts) == 1:
        return 8
    return min(min((a - b) % 8, (b - a) % 8) for a in shifts for b in shifts if a != b)


def port_extension(group, shifts, comb, steps=None):
    """Per-port edge extension of a group sequence, as doc/design/fsmooth.rst (Per-port extension) builds it.

    group is the sequence in the frame of the group's first port. Each port is
    despread over the four pilots of the block that holds the mirror index of
    an extension point, turned by its relative ramp to the point and re-spread
    with its relative code. steps are the ports' relative ramps in turns a
    subcarrier, zero for the ports of one user.
    """
    count = group.shape[0]
    relative = [(shift - shifts[0]) % 8 for shift in shifts]
    steps = steps if steps is not None else [0.0] * len(shifts)

    def extend(index):
        mirrored = mirror(index, count)
        if index < 0:
            first = min(4 * (mirrored >> 2), count - 4)
        else:
            first = max(count - 4 - 4 * ((count - 1 - mirrored) >> 2), 0)
        block = np.arange(first, first + 4)
        distance = comb * (index - first) - 3 * comb / 2
        total = 0.0
        for shift, step in zip(relative, steps):
            despread_sum = (group[block] * np.exp(-1j * np.pi * ((shift * block) % 8) / 4.0)[:, None]).sum(axis=0)
            turned = despread_sum * np.exp(2j * np.pi * step * distance)
            total = total + turned * np.exp(1j * np.pi * ((shift * index) % 8) / 4.0)
        return total / 4.0
    return extend


def estimate_group(received, pilots, first_sc, count_sc, comb, offset, shifts, estimator="linear", step=None,
                   banks=None, bank=0, edge="port"):
    """Ramp-free estimates of every port of a one-user comb group, the ramp step and the estimator used.

    received holds y[k, antenna] at the group's pilot REs. A group of one port
    is estimated at every pilot, a group of several from the estimates
    despread over blocks of four pilots with the user's ramp removed first.
    edge is "port" for the per-port extension of DFT smoothing and "mirror"
    for the mirrored group sequence.
    """
    positions = pilot_positions(first_sc, count_sc, comb, offset)[:len(pilots)]
    sequence = received / pilots[:, None]
    if step is None:
        step = group_step(positions, sequence, shifts, comb)
    flat = sequence * ramp(-step, positions)[:, None]
    multi = len(shifts) > 1
    port_values = []
    for shift in shifts:
        own = flat * np.conj(code(shift, len(positions)))[:, None]
        port_values.append(despread(own, positions, comb) if multi else (positions, own))
    used = estimator
    if used == "dft" and count_sc // 12 < comb:
        used = "linear"
    if used == "lmmse" and multi:
        used = "linear"
    outputs = []
    for index, (places, values) in enumerate(port_values):
        if used == "linear":
            out = interpolate(places, values, first_sc, count_sc)
        elif used == "averaging":
            out = averaging(places, values, first_sc, count_sc)
        elif used == "lmmse":
            if banks is None:
                banks = design_banks()
            out = lmmse(places, values, first_sc, count_sc, comb, offset % comb, banks[bank][comb])
        elif used == "dft":
            relative = (shifts[index] - shifts[0]) % 8
            group = flat * np.conj(code(shifts[0], len(positions)))[:, None]
            extension = port_extension(group, shifts, comb) if multi and edge == "port" else None
            out = dft_smoothing(group, positions[0], first_sc // 12, count_sc // 12, comb, relative, 0.0,
                                spacing=shift_spacing(shifts), extension=extension)
        else:
            raise ValueError(f"unknown estimator {estimator}")
        outputs.append(out)
    return outputs, step, used


# ----------------------------------------------------------------------
# Measurement states and the choice by predicted MSE
# ----------------------------------------------------------------------

SNR_HIGH_DB = 50.0
SNR_LOW_DB = -20.0
SPREAD_HIGH = 1085.0
SNR_BANDS_DB = (0.0, 10.0, 20.0)
COMBS = (2, 4, 8)
RULE_SIZES = (1, 5, 17, 95)
BANK_SPREAD = 64.0
DEFAULT_ESTIMATOR = "averaging"


def measure_states(positions, estimates, spacing, multi_port=False):
    """SNR and delay spread of one stream with their states, from the second difference and lags S and 2S.

    Returns (snr_state, snr in dB, ds_state, delay spread in units of 1/4096
    symbol); a state is "valid", "none", "low" or "high", and the value of a
    state other than valid is the one its state table gives.
    """
    power0 = weighted = 0.0
    lag1 = lag2 = 0.0j
    triples = 0
    previous = None
    anchor = 0
    run = False
    for index in range(1, len(positions)):
        gap = positions[index] - positions[anchor]
        if gap == spacing:
            if run:
                h0, h1, h2 = estimates[index], estimates[anchor], estimates[previous]
                power0 += np.vdot(h0, h0).real
                weighted += (np.vdot(h0, h0) + 4 * np.vdot(h1, h1) + np.vdot(h2, h2)).real
                lag1 += np.vdot(h1, h0) + np.vdot(h2, h1)
                lag2 += np.vdot(h2, h0)
                triples += 1
            previous, anchor, run = anchor, index, True
        elif gap > spacing:
            anchor, run = index, False
    if triples == 0:
        return "none", 0.0, "none", 0.0
    b = abs(lag1)
    c = abs(lag2)
    den = weighted - 4 * b + 2 * c
    num = 6 * power0 - den
    if den <= 0:
        snr_state, snr = "high", SNR_HIGH_DB
    else:
        snr = 10.0 * np.log10(num / den) - (10.0 * np.log10(4.0) if multi_port else 0.0) if num > 0 else -np.inf
        if snr > SNR_HIGH_DB:
            snr_state, snr = "high", SNR_HIGH_DB
        elif num <= 0 or snr < SNR_LOW_DB:
            snr_state, snr = "low", SNR_LOW_DB
        else:
            snr_state = "valid"
    a1 = b / 2.0
    a2 = c
    if (a2 == 0 and a1 > 0) or (a1 > 0 and a1 >= 64 * a2):
        return snr_state, snr, "high", SPREAD_HIGH / spacing
    if a1 - a2 <= 0:
        return snr_state, snr, "valid", 0.0
    g = np.log(a1 / a2) / 3.0
    return snr_state, snr, "valid", 4096.0 * np.sqrt(g) / (np.sqrt(2.0) * np.pi) / spacing


def user_states(ports):
    """One user's SNR and delay spread from the (snr_state, snr, ds_state, ds) of each of its ports."""
    snr_states = [port[0] for port in ports]
    ds_states = [port[2] for port in ports]
    valid_snr = [port[1] for port in ports if port[0] == "valid"]
    valid_ds = [port[3] for port in ports if port[2] == "valid"]
    snr_state = next(state for state in ("none", "low", "valid", "high") if state in snr_states)
    ds_state = next(state for state in ("none", "high", "valid") if state in ds_states)
    snr = min(valid_snr) if snr_state == "valid" else {"none": 0.0, "low": SNR_LOW_DB, "high": SNR_HIGH_DB}[snr_state]
    spacing_ds = max(valid_ds) if ds_state == "valid" else None
    return snr_state, snr, ds_state, spacing_ds


def comb_class(comb):
    return COMBS.index(comb)


def size_class(prb_count):
    return sum(prb_count >= edge for edge in (3, 9, 33))


def spread_class(delay, ds_state, spacing):
    if ds_state == "high":
        return 3
    return sum(delay * spacing >= edge for edge in (16, 64, 256))


def snr_band(snr, snr_state):
    if snr_state == "high":
        return 3
    return sum(snr >= edge for edge in SNR_BANDS_DB)


def rule_gain(comb, multi, prb_count, averaging=False):
    """White-noise gain of linear interpolation or averaging over an allocation, by the rule of the study.

    Between two estimates t of a spacing from the lower one the gain is
    (1 - t)^2 + t^2, t spacings beyond an edge estimate (1 + t)^2 + t^2, a
    lone estimate 1; averaging divides each end by the estimate count of its
    bundle. The mean is taken over every subcarrier and every estimate offset.
    """
    spacing = 4 * comb if multi else comb
    count_sc = 12 * prb_count
    total = 0.0
    for offset in range(spacing):
        places = np.arange(offset, count_sc, spacing)
        if len(places) == 0:
            places = np.array([count_sc - 1])
        bundles = places // BUNDLE_SC
        share = np.array([np.sum(bundles == bundle) for bundle in bundles]) if averaging else np.ones(len(places))
        for sc in range(count_sc):
            if len(places) == 1:
                total += 1.0 / share[0]
                continue
            if sc < places[0]:
                t = (places[0] - sc) / spacing
                total += (1 + t) ** 2 / share[0] + t ** 2 / share[1]
            elif sc > places[-1]:
                t = (sc - places[-1]) / spacing
                total += (1 + t) ** 2 / share[-1] + t ** 2 / share[-2]
            else:
                low = min(np.searchsorted(places, sc, side="right") - 1, len(places) - 2)
                t = (sc - places[low]) / spacing
                total += (1 - t) ** 2 / share[low] + t ** 2 / share[low + 1]
    return total / (spacing * count_sc) * (0.25 if multi else 1.0)


_GAINS = {}

# Averaging gains GA of doc/design/finterp.rst (Noise term) in 1/16 dB, by comb class, port class
# and size class; two ends in one bundle hold the same mean, so they do not add as independent
AVERAGING_GAINS = (((-125, -161, -170, -173), (-116, -156, -173, -179)),
                   ((-76, -115, -124, -127), (-96, -114, -134, -142)),
                   ((-20, -60, -76, -83), (-96, -84, -106, -121)))


def gain_db(estimator, comb, multi, prb_count, window=512, lmmse_gain_db=None):
    """Noise gain G of an estimator in dB, as the selection rule defines it."""
    if estimator == "dft":
        return 10.0 * np.log10(comb * 512 / 4096) + 10.0 * np.log10(window / 512)
    if estimator == "lmmse":
        return lmmse_gain_db
    if estimator == "averaging":
        return AVERAGING_GAINS[comb_class(comb)][int(multi)][size_class(prb_count)] / 16.0
    key = (estimator, comb, multi, size_class(prb_count))
    if key not in _GAINS:
        _GAINS[key] = 10.0 * np.log10(rule_gain(comb, multi, RULE_SIZES[key[3]], estimator == "averaging"))
    return _GAINS[key]


def bank_gains_db(banks):
    """Noise gain of every bank and comb factor: the squared coefficients of one offset over 24, mean over offsets."""
    gains = np.zeros((len(banks), len(COMBS)))
    for bank, matrices in enumerate(banks):
        for index, comb in enumerate(COMBS):
            matrix = matrices[comb]
            values = [np.sum(matrix[:, offset::comb] ** 2) / BUNDLE_SC for offset in range(comb)]
            gains[bank, index] = 10.0 * np.log10(np.mean(values))
    return gains


def bias_index(comb, multi, prb_count, spread):
    return 32 * comb_class(comb) + 16 * int(multi) + 4 * size_class(prb_count) + spread


RULE_FILE = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases" / "est_rule.txt"


def read_bias_table(path=RULE_FILE):
    """Bias bytes a[index][estimator] (bias -a/4 dB) from the file that check_adaptive.py writes."""
    return read_rule(path)[0]


def read_rule(path=RULE_FILE):
    """Bias bytes and the LMMSE gains in dB by bank and comb class (-g/4 dB) of the reset values."""
    table = np.zeros((96, 4), int)
    gains = np.zeros((8, 3))
    with open(path) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if len(fields) == 6 and fields[0] == "bias":
                table[int(fields[1])] = [int(value) for value in fields[2:]]
            elif len(fields) == 4 and fields[0] == "gain":
                gains[int(fields[1]), int(fields[2])] = -int(fields[3]) / 4.0
    return table, gains


def bank_delay(spread, ds_state, delay, bank_spread=BANK_SPREAD):
    """Delay class of the LMMSE bank from the delay spread, or with bank_spread None from spread class 2 or 3."""
    if bank_spread is None:
        return int(spread >= 2)
    return int(ds_state == "high" or (ds_state == "valid" and delay >= bank_spread))


def log_fixed(value):
    """L(v) of doc/design/stats.rst in 1/256 of a bit, from the leading one and six bits below it."""
    value = int(value)
    length = value.bit_length()
    bits = value >> (length - 7) if length >= 7 else value << (7 - length)
    return 256 * (length - 1) + int(np.floor(256.0 * np.log2(1.0 + (bits & 63) / 64.0) + 0.5))


# Power sum SP[k] of the predicted MSE in 1/16 dB
POWER_SUM = [int(np.floor(16.0 * 10.0 * np.log10(1.0 + 10.0 ** (-(4 * k + 2) / 160.0)) + 0.5)) for k in range(128)]


def whole(value):
    return int(np.floor(value + 0.5))


def rule_gain_16(estimator, comb, multi, prb_count, window, lmmse_gain_db):
    """Noise gain G of the rule in 1/16 dB, as the tables and registers hold it."""
    if estimator == "dft":
        return whole(160.0 * np.log10(comb * 512 / 4096)) + whole(48 * (log_fixed(window) - 2304) / 256.0)
    if estimator == "lmmse":
        return -4 * int(np.clip(whole(-4.0 * lmmse_gain_db), 0, 255))
    return whole(16.0 * gain_db(estimator, comb, multi, prb_count))


def choose_by_mse(measured, comb, multi, prb_count, table, lmmse_gains, banks_loaded=True, window=512,
                  default=DEFAULT_ESTIMATOR, dft_wired=True, bank_spread=BANK_SPREAD):
    """Estimator, reason and bank of an adaptive user by the rule of predicted MSE.

    measured is the user's (snr_state, snr, ds_state, ds). The reason is
    "predicted" or "unmeasured", and the fallbacks of a default estimator
    follow the forced rule. bank_spread is the delay spread threshold of
    the long-delay banks, and None takes the spread class instead.
    """
    snr_state, snr, ds_state, delay = measured
    spacing = 4 * comb if multi else comb

    # Read the measurement in the units of est_meas, as the rule does
    snr_16 = whole(16.0 * snr)
    if ds_state == "valid":
        delay = float(whole(delay))
    possible = snr_state not in ("none", "low") and ds_state != "none"
    spread = spread_class(delay, ds_state, spacing) if ds_state != "none" else 0
    band = snr_band(snr_16 / 16.0, snr_state) if snr_state not in ("none", "low") else 0
    bank = 2 * band + bank_delay(spread, ds_state, delay, bank_spread)
    if not possible:
        wanted = default
        if wanted == "dft" and (not dft_wired or prb_count < comb):
            wanted = "linear"
        if wanted == "lmmse" and (multi or not banks_loaded):
            wanted = "linear"
        return wanted, "unmeasured", bank
    available = ["linear", "averaging"]
    if dft_wired and prb_count >= comb:
        available.append("dft")
    if not multi and banks_loaded:
        available.append("lmmse")

    # Score in 1/16 dB with the power sum table, the lower estimator code winning a tie
    scores = []
    for name in available:
        bias = -4 * int(table[bias_index(comb, multi, prb_count, spread)][ESTIMATORS.index(name)])
        if snr_state == "high":
            scores.append(bias)
            continue
        noise = rule_gain_16(name, comb, multi, prb_count, window, lmmse_gains[bank, comb_class(comb)]) - snr_16
        scores.append(max(noise, bias) + POWER_SUM[min(127, abs(noise - bias) >> 2)])
    return available[int(np.argmin(scores))], "predicted", bank
