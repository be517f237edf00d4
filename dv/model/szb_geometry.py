# Float64 receive geometry

import math

import numpy as np

from .szb_image import SAMPLE_RATE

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


def delay(profile, positions_um, beam, depth, elements):
    """Exact delay in samples relative to T_k, shape (elements, depths)."""
    k = scale(profile)
    x, z = element_xz(positions_um, elements)
    origin, sin_theta, cos_theta = beam_vectors(beam)
    r = np.asarray(depth, dtype=np.float64) / 2.0
    focus_x = k * origin[0] + r * sin_theta
    focus_z = k * origin[1] + r * cos_theta
    dx = focus_x[None, :] - k * x[:, None]
    dz = focus_z[None, :] - k * z[:, None]
    return r[None, :] + np.hypot(dx, dz) + beam.t0 / 256.0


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
