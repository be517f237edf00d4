# Float64 receive geometry

import math

import numpy as np

from .szb_image import DIVERGING, PLANE, SAMPLE_RATE, Wave

SEGMENT = 16


def scale(profile):
    return SAMPLE_RATE / (profile.speed / 32.0)


def element_xz(positions_um, elements):
    positions = np.array(positions_um[:elements], dtype=np.float64) * 1e-6
    return positions[:, 0], positions[:, 1]


def beam_vectors(beam):
    theta = beam.angle * 2.0 * math.pi / 65536.0
    origin = np.array(beam.origin_um, dtype=np.float64) * 1e-6
    return origin, math.sin(theta), math.cos(theta)


def depths(profile):
    return np.arange(profile.start, profile.start + profile.count, dtype=np.int64)


def focal_points(profile, beam, depth):
    """Focal point k o_b + r u_b in samples at depths m, two arrays."""
    k = scale(profile)
    origin, sin_theta, cos_theta = beam_vectors(beam)
    r = np.asarray(depth, dtype=np.float64) / 2.0
    return k * origin[0] + r * sin_theta, k * origin[1] + r * cos_theta


def transmit_tau(profile, beam, depth, wave=None):
    """Transmit term tau in samples at depths m, one value per depth.

    Focused r, plane F . n with n = (sin alpha, cos alpha), diverging
    |F - k v| - k |v|, without t_w.
    """
    wave = wave or Wave()
    r = np.asarray(depth, dtype=np.float64) / 2.0
    focus_x, focus_z = focal_points(profile, beam, depth)
    k = scale(profile)
    if wave.kind == PLANE:
        alpha = wave.angle * 2.0 * math.pi / 65536.0
        return focus_x * math.sin(alpha) + focus_z * math.cos(alpha)
    if wave.kind == DIVERGING:
        source_x = k * wave.source_um[0] * 1e-6
        source_z = k * wave.source_um[1] * 1e-6
        return np.hypot(focus_x - source_x, focus_z - source_z) - math.hypot(source_x, source_z)
    return r


def wave_time(profile, wave, x, z):
    """Float64 time at which a wave reaches points (x, z) in metres, in samples after T_k.

    Focused waves have no single origin here and raise ValueError.
    """
    wave = wave or Wave()
    k = scale(profile)
    x = np.asarray(x, dtype=np.float64)
    z = np.asarray(z, dtype=np.float64)
    if wave.kind == PLANE:
        alpha = wave.angle * 2.0 * math.pi / 65536.0
        travel = k * (x * math.sin(alpha) + z * math.cos(alpha))
    elif wave.kind == DIVERGING:
        source_x = wave.source_um[0] * 1e-6
        source_z = wave.source_um[1] * 1e-6
        travel = k * (np.hypot(x - source_x, z - source_z) - math.hypot(source_x, source_z))
    else:
        raise ValueError("a focused wave has no wave time")
    return travel + wave.t_w / 256.0


def delay(profile, positions_um, beam, depth, elements, wave=None):
    """Exact delay in samples relative to T_k, shape (elements, depths).

    wave is the Wave of the transmit profile (None for focused), and the delay
    is tau + |F - k e| + (t0 + t_w) / 256.
    """
    wave = wave or Wave()
    k = scale(profile)
    x, z = element_xz(positions_um, elements)
    focus_x, focus_z = focal_points(profile, beam, depth)
    dx = focus_x[None, :] - k * x[:, None]
    dz = focus_z[None, :] - k * z[:, None]
    tau = transmit_tau(profile, beam, depth, wave)
    return tau[None, :] + np.hypot(dx, dz) + (beam.t0 + wave.t_w) / 256.0


def segment_of(profile, depth):
    return (np.asarray(depth) - profile.start) // SEGMENT


def half_width(profile, segment):
    """Aperture half-width of each segment, applied one segment late."""
    range_s = (profile.start + SEGMENT * np.asarray(segment, dtype=np.float64)) / 2.0
    return np.maximum(0.0, range_s - 8.0) / (2.0 * profile.fnumber / 16.0)


def aperture(profile, positions_um, beam, depth, elements):
    """Active flag and window index per element and depth, shape (elements, depths)."""
    k = scale(profile)
    x, _ = element_xz(positions_um, elements)
    origin, _, _ = beam_vectors(beam)
    offset = np.abs(k * (x - origin[0]))
    h = half_width(profile, segment_of(profile, depth))
    enabled = np.zeros(elements, dtype=bool)
    enabled[[e for e in profile.aperture if e < elements]] = True
    active = enabled[:, None] & (offset[:, None] <= h[None, :])
    with np.errstate(divide="ignore", invalid="ignore"):
        ratio = np.where(h[None, :] > 0, 64.0 * offset[:, None] / h[None, :], 0.0)
    index = np.minimum(63, np.floor(ratio)).astype(np.int64)
    return active, index


def delay_and_sum(signal, weights, exact_delays, start_index):
    """Float64 delay-and-sum: signal(element, global time) summed with weights/65536."""
    total = np.zeros(exact_delays.shape[1])
    for element in range(exact_delays.shape[0]):
        weight = weights[element].astype(np.float64) / 65536.0
        if not weight.any():
            continue
        total += weight * signal(element, start_index + exact_delays[element])
    return total
