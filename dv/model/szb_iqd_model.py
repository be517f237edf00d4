# IQ demodulator model

import math

import numpy as np

FORMAT_RF = 0
FORMAT_IQ = 1
SINE_ENTRIES = 4096
FIR_TAPS = 32
FIR_HALF = 16
IQ_MIN = -(1 << 15)
IQ_MAX = (1 << 15) - 1
SINE = np.floor(32767.0 * np.sin(2.0 * np.pi * np.arange(SINE_ENTRIES) / SINE_ENTRIES) + 0.5).astype(np.int64)


def is_iq(profile):
    return profile.fmt == FORMAT_IQ


def decimation(profile):
    return 1 << (profile.decimation & 3)


def output_count(profile):
    """Samples of a line: count in RF format, ceil(count / D) in IQ format."""
    if not is_iq(profile):
        return profile.count
    return -(-profile.count // decimation(profile))


def nco(increment, depth):
    """Cosine and minus sine of the NCO at depth indices, 15 fraction bits."""
    phase = (int(increment) * np.asarray(depth, dtype=np.int64)) % (1 << 32)
    index = ((phase + (1 << 19)) >> 20) % SINE_ENTRIES
    return SINE[(index + 1024) % SINE_ENTRIES], SINE[(SINE_ENTRIES - index) % SINE_ENTRIES]


def fir_taps(half):
    half = np.asarray(half, dtype=np.int64)
    return np.concatenate([half, half[::-1]])


def filter_windows(values, factor, samples):
    """u[D i + 15 - j] for i < samples and j < 32, with zeros outside the line."""
    newest = factor * np.arange(samples)[:, None] + FIR_HALF - 1 - np.arange(FIR_TAPS)[None, :]
    inside = (newest >= 0) & (newest < len(values))
    return np.where(inside, values[np.clip(newest, 0, max(len(values) - 1, 0))], 0)


def demodulate(rf, profile):
    """Fixed-point I and Q of one line and the number of clipped samples."""
    rf = np.asarray(rf, dtype=np.int64)
    depth = profile.start + np.arange(len(rf), dtype=np.int64)
    cosine, minus_sine = nco(profile.nco, depth)

    # Mix to baseband
    mixed_i = (rf * cosine + (1 << 14)) >> 15
    mixed_q = (rf * minus_sine + (1 << 14)) >> 15

    # Filter and decimate
    taps = fir_taps(profile.fir)
    samples = output_count(profile)
    factor = decimation(profile)
    acc_i = (filter_windows(mixed_i, factor, samples) * taps[None, :]).sum(axis=1)
    acc_q = (filter_windows(mixed_q, factor, samples) * taps[None, :]).sum(axis=1)
    raw_i = (acc_i + (1 << 14)) >> 15
    raw_q = (acc_q + (1 << 14)) >> 15
    clipped = (raw_i < IQ_MIN) | (raw_i > IQ_MAX) | (raw_q < IQ_MIN) | (raw_q > IQ_MAX)
    return np.clip(raw_i, IQ_MIN, IQ_MAX), np.clip(raw_q, IQ_MIN, IQ_MAX), int(clipped.sum())


def demodulate_float(rf, profile):
    """Float64 reference with the exact NCO phase and no rounding, complex."""
    rf = np.asarray(rf, dtype=np.float64)
    depth = profile.start + np.arange(len(rf), dtype=np.float64)
    turns = (profile.nco / 2.0 ** 32) * depth
    mixed = rf * np.exp(-2j * math.pi * turns)
    taps = fir_taps(profile.fir) / 2.0 ** 15
    windows = filter_windows(mixed, decimation(profile), output_count(profile))
    return (windows * taps[None, :]).sum(axis=1)


def interleave(i_values, q_values):
    """Line samples as 16-bit halves in memory order, I then Q of each sample."""
    result = np.empty(2 * len(i_values), dtype=np.int64)
    result[0::2] = i_values
    result[1::2] = q_values
    return result


def design_fir(cutoff):
    """Windowed-sinc half with a passband gain of 2 (the half sums to 32,768)."""
    position = np.arange(FIR_TAPS) - (FIR_TAPS - 1) / 2.0
    ideal = 2.0 * cutoff * np.sinc(2.0 * cutoff * position) * np.hamming(FIR_TAPS)
    half = np.floor(ideal[:FIR_HALF] / ideal[:FIR_HALF].sum() * 32768.0 + 0.5).astype(np.int64)
    half[FIR_HALF - 1] += 32768 - int(half.sum())
    return [int(value) for value in half]
