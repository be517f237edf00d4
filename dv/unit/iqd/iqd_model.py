"""IQ demodulator reference, fixed point and float64"""

import math

import numpy as np

FIR_TAPS = 32
HALF_TAPS = FIR_TAPS // 2
SINE_ENTRIES = 4096
SINE_AMPLITUDE = 32767
MIX_FRACTION = 15
FIR_FRACTION = 15
RF_MAX = (1 << 15) - 1
RF_MIN = -(1 << 15)


def sine_entry(index):
    """round(32767 sin(2 pi i / 4096)), rounding half away from zero."""
    value = SINE_AMPLITUDE * math.sin(2.0 * math.pi * index / SINE_ENTRIES)
    return int(math.copysign(math.floor(abs(value) + 0.5), value))


SINE = [sine_entry(index) for index in range(SINE_ENTRIES)]


def nco(increment, depth):
    """Cosine and minus sine at depth m."""
    phase = (increment * depth) % (1 << 32)
    index = ((phase + (1 << 19)) >> 20) % SINE_ENTRIES
    return SINE[(index + 1024) % SINE_ENTRIES], SINE[(SINE_ENTRIES - index) % SINE_ENTRIES]


def sat16(value):
    return min(max(value, RF_MIN), RF_MAX)


def full_taps(half):
    return list(half) + list(reversed(half))


def output_count(count, decim):
    step = 1 << decim
    return (count + step - 1) // step


def demodulate(rf, start, increment, half, decim):
    """Fixed-point IQ line: list of (I, Q, clipped)."""
    mixed_i = []
    mixed_q = []
    for n, sample in enumerate(rf):
        cosine, minus_sine = nco(increment, start + n)
        mixed_i.append((sample * cosine + (1 << (MIX_FRACTION - 1))) >> MIX_FRACTION)
        mixed_q.append((sample * minus_sine + (1 << (MIX_FRACTION - 1))) >> MIX_FRACTION)
    taps = full_taps(half)
    step = 1 << decim
    count = len(rf)
    outputs = []
    for i in range(output_count(count, decim)):
        newest = step * i + HALF_TAPS - 1
        acc_i = 0
        acc_q = 0
        for j in range(FIR_TAPS):
            n = newest - j
            if 0 <= n < count:
                acc_i += taps[j] * mixed_i[n]
                acc_q += taps[j] * mixed_q[n]
        scaled_i = (acc_i + (1 << (FIR_FRACTION - 1))) >> FIR_FRACTION
        scaled_q = (acc_q + (1 << (FIR_FRACTION - 1))) >> FIR_FRACTION
        clipped = sat16(scaled_i) != scaled_i or sat16(scaled_q) != scaled_q
        outputs.append((sat16(scaled_i), sat16(scaled_q), clipped))
    return outputs


def demodulate_float(rf, start, increment, half, decim):
    """float64 reference with the exact phase and no rounding."""
    rf = np.asarray(rf, dtype=np.float64)
    depth = start + np.arange(len(rf), dtype=np.float64)
    mixed = rf * np.exp(-2j * np.pi * (increment / 2.0**32) * depth)
    taps = np.asarray(full_taps(half), dtype=np.float64) / 2.0**FIR_FRACTION
    step = 1 << decim
    outputs = np.zeros(output_count(len(rf), decim), dtype=np.complex128)
    for i in range(len(outputs)):
        newest = step * i + HALF_TAPS - 1
        for j in range(FIR_TAPS):
            n = newest - j
            if 0 <= n < len(rf):
                outputs[i] += taps[j] * mixed[n]
    return outputs
