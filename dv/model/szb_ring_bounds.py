# Validator ring bounds in fixed point

import math
from dataclasses import dataclass

from .szb_dgen_model import CORDIC_ANGLES

CORDIC_START = 40752055
CORDIC_STEPS = 24
HALF_TURN = 32768
QUARTER_TURN = 16384
OFFSET_LIMIT = 1 << 25
START_LIMIT = 32767
RANGE_LIMIT = (1 << 22) - 1
DISTANCE_LIMIT = 1 << 23
DEPTH_LIMIT = 16383
MARGIN = 8


@dataclass
class RingTap:
    beam: int
    element: int
    oldest: bool
    newest: bool


def direction(angle):
    """Sine and cosine of a steering angle with 20 fraction bits, as the validator's CORDIC gives them."""
    folded = abs(angle) > QUARTER_TURN
    if folded:
        angle = angle - HALF_TURN if angle > 0 else angle + HALF_TURN
    x, y, z = CORDIC_START, 0, angle << 16
    for step in range(CORDIC_STEPS):
        if z >= 0:
            x, y, z = x - (y >> step), y + (x >> step), z - CORDIC_ANGLES[step]
        else:
            x, y, z = x + (y >> step), y - (x >> step), z + CORDIC_ANGLES[step]
    cosine, sine = (x + 32) >> 6, (y + 32) >> 6
    if folded:
        cosine, sine = -cosine, -sine
    return sine, cosine


def ring_taps(positions_um, profile, beams, channels, latency=None, additions=None):
    """Oldest-sample and newest-sample bound of every enabled element and beam below the count.

    additions holds the transmit additions (X_b, Y_b) of each beam in 1/256
    sample, the largest over the pairs that name the profile; None is 0.
    """
    scale = ((1360 << 31) // profile.speed + 1) >> 1
    latency = profile.latency if latency is None else latency
    start = min(profile.start, START_LIMIT)
    taps = []
    for beam in range(beams):
        settings = profile.beams[beam]
        sine, cosine = direction(settings.angle)
        offset = max(-OFFSET_LIMIT, min(OFFSET_LIMIT - 1, settings.t0))
        older, newer = additions[beam] if additions is not None else (0, 0)
        origin_x, origin_z = settings.origin_um
        for element in sorted(set(profile.aperture)):
            if element >= channels:
                continue
            element_x, element_z = positions_um[element]

            # Offsets to the origin in the rotated frame of the beam
            vx = ((element_x - origin_x) * scale + (1 << 17)) >> 18
            vz = ((element_z - origin_z) * scale + (1 << 17)) >> 18
            along_fine = (vx * sine + vz * cosine) >> 20
            along = (vx * sine + vz * cosine + (1 << 23)) >> 24
            across = (vx * cosine - vz * sine + (1 << 23)) >> 24

            # Range at which the element enters the aperture
            if element_x == origin_x:
                entry = 128 * start
            else:
                lateral = max(abs(vx) - 1, 0)
                entry = min(max(128 * start, ((lateral * profile.fnumber) >> 7) + 2048), RANGE_LIMIT)

            oldest = along_fine > 16 * ((1020 - latency) * 256 + offset - older)
            skip = entry > 128 * (start + profile.count + 1)
            gap = entry - along
            reach = entry + 256 * latency - offset - 1280 - newer
            newest = not skip and (reach < 0 or abs(gap) >= DISTANCE_LIMIT or abs(across) >= DISTANCE_LIMIT
                                   or gap * gap + across * across > min(reach, DISTANCE_LIMIT - 1) ** 2)
            taps.append(RingTap(beam, element, oldest, newest))
    return taps


def ring_range_fails(positions_um, profile, beams, channels, latency=None, additions=None):
    return any(tap.oldest or tap.newest
               for tap in ring_taps(positions_um, profile, beams, channels, latency, additions))


def isqrt(value):
    return math.isqrt(value) if value > 0 else 0


def transmit_additions(profile, settings, wave):
    """Transmit additions (X, Y) of one pair and beam in 1/256 sample, as the validator forms them.

    X adds to the oldest-sample bound and Y to the newest-sample bound. Focused
    and kind 3 add -t_w and t_w; plane and diverging add their transmit terms
    at the line's last and first depths with a margin of 8/256 sample.
    """
    first = min(profile.start, DEPTH_LIMIT)
    last = min(profile.start + profile.count - 1, DEPTH_LIMIT) if profile.count else first
    offset = max(-OFFSET_LIMIT, min(OFFSET_LIMIT - 1, wave.t_w))
    kind = wave.kind & 3
    if kind not in (1, 2):
        return -offset, offset
    scale = ((1360 << 31) // profile.speed + 1) >> 1
    sine, cosine = direction(settings.angle)
    origin_x, origin_z = settings.origin_um

    def half_depth(depth, unit):
        return (depth * unit + (1 << 12)) >> 13

    if kind == 1:
        wave_sine, wave_cosine = direction(wave.angle)
        wide_x = (scale * origin_x + (1 << 21)) >> 22
        wide_z = (scale * origin_z + (1 << 21)) >> 22
        cos_difference = (cosine * wave_cosine + sine * wave_sine + (1 << 19)) >> 20
        along = (wide_x * wave_sine + wide_z * wave_cosine + (1 << 19)) >> 20
        newer = offset + along + half_depth(first, cos_difference - (1 << 20)) + MARGIN
        older = MARGIN - offset - along - half_depth(last, cos_difference - (1 << 20))
        return older, newer
    source_x, source_z = wave.source_um
    length = isqrt((source_x * source_x + source_z * source_z) << 8)
    source = (scale * length + (1 << 25)) >> 26
    wide_x = (scale * (origin_x - source_x) + (1 << 21)) >> 22
    wide_z = (scale * (origin_z - source_z) + (1 << 21)) >> 22

    def gap(depth):
        gap_x = wide_x + half_depth(depth, sine)
        gap_z = wide_z + half_depth(depth, cosine)
        return isqrt(gap_x * gap_x + gap_z * gap_z)

    newer = offset - source - 128 * first + gap(first) + MARGIN
    older = source + 128 * last - offset - gap(last) + MARGIN
    return older, newer


def latency_window(positions_um, profile, beams, channels):
    """Smallest and largest line latency that pass both bounds, or None when none does."""
    highest = 0xFFFF
    lowest = max(0, 2 - profile.start)

    def newest_ok(latency):
        return not any(tap.newest for tap in ring_taps(positions_um, profile, beams, channels, latency))

    def oldest_ok(latency):
        return not any(tap.oldest for tap in ring_taps(positions_um, profile, beams, channels, latency))

    # Both bounds are monotonic in the latency, so bisect each
    if not newest_ok(highest):
        return None
    low, high = lowest, highest
    while low < high:
        middle = (low + high) // 2
        if newest_ok(middle):
            high = middle
        else:
            low = middle + 1
    smallest = low
    if not oldest_ok(lowest):
        return None
    low, high = lowest, highest
    while low < high:
        middle = (low + high + 1) // 2
        if oldest_ok(middle):
            low = middle
        else:
            high = middle - 1
    largest = low
    return (smallest, largest) if smallest <= largest else None
