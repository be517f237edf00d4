# Validator rules of compound groups and transmit waves

import math

import numpy as np

from . import szb_geometry as geometry
from .szb_image import DIVERGING, FIRST, FOCUSED, LAST, MIDDLE, PLANE, SINGLE
from .szb_ring_bounds import ring_range_fails, transmit_additions

BAD_FORMAT = 5
RING_RANGE = 10
BAD_GROUP = 16
BAD_WAVE = 17
GROUP_MAX = 16
SHIFT_MAX = 4
ANGLE_MAX = 8192
RING_LAST = 1023
WINDOW_BEFORE = 3
WINDOW_AFTER = 4


def used_rx(image, build):
    return sorted({entry.rx for entry in image.entries if entry.rx < min(len(image.rx_profiles),
                                                                         build.rx_profiles)})


def used_tx(image, build):
    return sorted({entry.tx for entry in image.entries if entry.tx < min(len(image.tx_profiles),
                                                                         build.tx_profiles)})


def beam_count(image, build, rx):
    """Largest beam count of the entries that name a receive profile, capped at the build's."""
    return min(max(entry.beams for entry in image.entries if entry.rx == rx), build.beams)


def pairs(image, build):
    """(transmit, receive) profile pairs that the list names, both within their counts."""
    return sorted({(entry.tx, entry.rx) for entry in image.entries
                   if entry.tx < min(len(image.tx_profiles), build.tx_profiles)
                   and entry.rx < min(len(image.rx_profiles), build.rx_profiles)})


def shift_fails(image, build):
    """BAD_FORMAT of a used receive profile whose compound shift is above 4."""
    return any(image.rx_profiles[rx].shift > SHIFT_MAX for rx in used_rx(image, build))


def group_faults(image, build):
    """Reasons for BAD_GROUP, one string each, empty when the list's groups are well formed."""
    faults = []
    entries = image.entries[:4096]
    group = []
    for index, entry in enumerate(entries):
        position = entry.position & 3
        open_group = bool(group)
        if position in (SINGLE, FIRST) and open_group:
            faults.append(f"entry {index}: a {'single' if position == SINGLE else 'first'} "
                          f"entry inside the group of entry {group[0]}")
            group = []
        if position in (MIDDLE, LAST) and not open_group:
            faults.append(f"entry {index}: a {'middle' if position == MIDDLE else 'last'} entry "
                          f"outside a group")
            continue
        if position == FIRST:
            group = [index]
        elif position in (MIDDLE, LAST):
            first = entries[group[0]]
            if (entry.rx, entry.line, entry.beams) != (first.rx, first.line, first.beams):
                faults.append(f"entry {index}: receive profile, line index or beam count differs "
                              f"from entry {group[0]}")
            group.append(index)
            if len(group) == GROUP_MAX + 1:
                faults.append(f"group of entry {group[0]}: more than {GROUP_MAX} entries")
            if position == LAST:
                group = []
    if group:
        faults.append(f"group of entry {group[0]}: crosses the wrap of the list")

    # A receive profile named by any entry that is not a single is grouped
    grouped = sorted({entry.rx for entry in entries if entry.position & 3 != SINGLE
                      and entry.rx < min(len(image.rx_profiles), build.rx_profiles)})
    for rx in grouped:
        if image.rx_profiles[rx].count > build.accumulator_depth:
            faults.append(f"receive profile {rx}: count {image.rx_profiles[rx].count} above the "
                          f"accumulator depth {build.accumulator_depth}")
    return faults


def source_bound_ok(profile, beams, source_z):
    """Virtual-source bound 17 (oz_b - z_v) >= 4 c for the beams below the count."""
    return all(17 * (beam.origin_um[1] - source_z) >= 4 * profile.speed for beam in profile.beams[:beams])


def wave_faults(image, build):
    """Reasons for BAD_WAVE, one string each, over the used transmit profiles."""
    faults = []
    for tx in used_tx(image, build):
        wave = image.tx_profiles[tx].wave
        kind = wave.kind & 3
        if kind == 3:
            faults.append(f"transmit profile {tx}: wave kind 3")
        elif kind == PLANE and abs(wave.angle) > ANGLE_MAX:
            faults.append(f"transmit profile {tx}: plane-wave angle {wave.angle}")
        elif kind == DIVERGING:
            if wave.source_um[1] >= 0:
                faults.append(f"transmit profile {tx}: virtual source at z {wave.source_um[1]}")
                continue
            for pair_tx, rx in pairs(image, build):
                if pair_tx != tx:
                    continue
                profile = image.rx_profiles[rx]
                if not source_bound_ok(profile, beam_count(image, build, rx), wave.source_um[1]):
                    faults.append(f"transmit profile {tx}: virtual source inside the bound of "
                                  f"receive profile {rx}")
    return faults


def entry_range(profile, settings, element_x):
    """Exact range at which an element enters the aperture, in samples of one-way range."""
    k = 1360.0 / profile.speed
    if element_x == settings.origin_um[0]:
        return profile.start / 2.0
    return max(profile.start / 2.0,
               2.0 * (profile.fnumber / 16.0) * k * abs(element_x - settings.origin_um[0]) + 8.0)


def transmit_offsets(profile, settings, wave):
    """T = tau - r at the line's first and last depths, float64 samples."""
    depth = np.array([profile.start, profile.start + profile.count - 1], dtype=np.int64)
    offset = geometry.transmit_tau(profile, settings, depth, wave) - depth / 2.0
    return float(offset[0]), float(offset[1])


def wave_ring_values(positions_um, profile, beams, channels, wave, latency=None):
    """Exact oldest and newest values of the ring bounds with a transmit term.

    Returns one (beam, element, oldest, newest) per enabled element and beam,
    where oldest must be at most 1,023 and newest at most L; newest is None for
    an element that never enters the aperture within the line.
    """
    latency = profile.latency if latency is None else latency
    k = 1360.0 / profile.speed
    values = []
    for beam in range(beams):
        settings = profile.beams[beam]
        theta = settings.angle * 2.0 * math.pi / 65536.0
        sin_b, cos_b = math.sin(theta), math.cos(theta)
        offset = (settings.t0 + wave.t_w) / 256.0
        first, last = transmit_offsets(profile, settings, wave)
        origin_x, origin_z = settings.origin_um
        for element in sorted(set(profile.aperture)):
            if element >= channels:
                continue
            element_x, element_z = positions_um[element]
            lead = k * ((element_x - origin_x) * sin_b + (element_z - origin_z) * cos_b)
            oldest = latency + lead - offset - last + WINDOW_BEFORE
            reach = entry_range(profile, settings, element_x)
            newest = None
            if reach <= (profile.start + profile.count - 1) / 2.0:
                focus_x = k * origin_x + reach * sin_b
                focus_z = k * origin_z + reach * cos_b
                distance = math.hypot(focus_x - k * element_x, focus_z - k * element_z)
                newest = distance - reach + offset + first + WINDOW_AFTER + 1
            values.append((beam, element, oldest, newest))
    return values


def exact_pair_ring_fails(positions_um, profile, beams, channels, wave, latency=None):
    """RING_RANGE of one (transmit, receive) pair by the exact float64 rule, without margins."""
    latency = profile.latency if latency is None else latency
    for _, _, oldest, newest in wave_ring_values(positions_um, profile, beams, channels, wave, latency):
        if oldest > RING_LAST or (newest is not None and newest > latency):
            return True
    return False


def beam_additions(profile, beams, waves):
    """(X_b, Y_b) of each beam below the count, the largest additions over the waves of the pairs."""
    additions = []
    for beam in range(beams):
        terms = [transmit_additions(profile, profile.beams[beam], wave) for wave in waves]
        additions.append((max(term[0] for term in terms), max(term[1] for term in terms)))
    return additions


def pair_ring_fails(positions_um, profile, beams, channels, wave, latency=None):
    """RING_RANGE of one (transmit, receive) pair in the validator's fixed-point arithmetic."""
    return ring_range_fails(positions_um, profile, beams, channels, latency,
                            beam_additions(profile, beams, [wave]))


def profile_ring_fails(positions_um, profile, beams, channels, waves, latency=None):
    """RING_RANGE of a receive profile with the waves of every pair that names it, bit for bit."""
    return ring_range_fails(positions_um, profile, beams, channels, latency,
                            beam_additions(profile, beams, waves))


def ring_fails(image, build):
    """RING_RANGE over every receive profile with the pairs that the list names."""
    waves = {}
    for tx, rx in pairs(image, build):
        waves.setdefault(rx, []).append(image.tx_profiles[tx].wave)
    for rx, paired in sorted(waves.items()):
        if profile_ring_fails(image.positions_um, image.rx_profiles[rx], beam_count(image, build, rx),
                              build.channels, paired):
            return True
    return False


def compound_codes(image, build):
    """Codes of the compounding rules: BAD_FORMAT for the shift, BAD_GROUP and BAD_WAVE."""
    codes = []
    if shift_fails(image, build):
        codes.append(BAD_FORMAT)
    if group_faults(image, build):
        codes.append(BAD_GROUP)
    if wave_faults(image, build):
        codes.append(BAD_WAVE)
    return codes
