# Bit-exact delay generator model

import numpy as np

from .szb_image import DIVERGING, PLANE, Wave

SEGMENT = 16
PHASE_BITS = 6
CORDIC_GAIN = 652032874
CORDIC_ANGLES = [
    536870912, 316933406, 167458907, 85004756, 42667331,
    21354465, 10679838, 5340245, 2670163, 1335087,
    667544, 333772, 166886, 83443, 41722,
    20861, 10430, 5215, 2608, 1304,
    652, 326, 163, 81, 41,
    20, 10, 5, 3, 1,
]


def speed_scale(speed):
    return (1360 << 32) // speed


def cordic(theta):
    """Cosine and sine of a steering angle, 30 fraction bits."""
    x, y, z = CORDIC_GAIN, 0, theta << 16
    for i, angle in enumerate(CORDIC_ANGLES):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - angle
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + angle
    return x, y


def isqrt(values):
    """Exact floor square root of non-negative int64 values below 2**62."""
    values = np.asarray(values, dtype=np.int64)
    root = np.floor(np.sqrt(values.astype(np.float64))).astype(np.int64)
    for _ in range(3):
        root = np.where(root * root > values, root - 1, root)
        root = np.where((root + 1) * (root + 1) <= values, root + 1, root)
    return root


def transmit_term(scale, settings, starts, wave=None):
    """TAU of a wave at depths m = starts, 12 fraction bits, one value per depth.

    scale is K, settings the Beam of the receive profile, starts an int64 array
    and wave a Wave (None is the focused kind). The focused term is 2048 m.
    """
    starts = np.asarray(starts, dtype=np.int64)
    wave = wave or Wave()
    if wave.kind == PLANE:
        cos_a, sin_a = cordic(wave.angle)
        cos_d, _ = cordic(settings.angle - wave.angle)
        origin_x = (scale * settings.origin_um[0]) >> 20
        origin_z = (scale * settings.origin_um[1]) >> 20
        along = (origin_x * sin_a + origin_z * cos_a + (1 << 29)) >> 30
        return along + ((starts * cos_d + (1 << 18)) >> 19)
    if wave.kind == DIVERGING:
        cos_b, sin_b = cordic(settings.angle)
        source_x = (scale * wave.source_um[0]) >> 20
        source_z = (scale * wave.source_um[1]) >> 20
        source = int(isqrt(np.array([source_x * source_x + source_z * source_z]))[0])
        focus_x = scale * settings.origin_um[0] + 2 * starts * sin_b
        focus_z = scale * settings.origin_um[1] + 2 * starts * cos_b
        gap_x = (focus_x >> 20) - source_x
        gap_z = (focus_z >> 20) - source_z
        return isqrt(gap_x * gap_x + gap_z * gap_z) - source
    return 2048 * starts


def to_int16(values):
    return ((np.asarray(values, dtype=np.int64) + 32768) & 0xFFFF) - 32768


class DelayGenerator:
    """Delays, phases and weights of one receive profile for every element and beam."""

    def __init__(self, image, profile, beams, elements, slots=4, wave=None):
        """wave is the Wave of the firing's transmit profile, None for focused."""
        self.slots = slots
        self.wave = wave or Wave()
        self.image = image
        self.profile = profile
        self.beams = beams
        self.elements = elements
        self.scale = speed_scale(profile.speed)
        positions = np.array(image.positions_um[:elements], dtype=np.int64)
        self.x = positions[:, 0]
        self.z = positions[:, 1]
        self.enabled = np.zeros(elements, dtype=bool)
        self.enabled[[e for e in profile.aperture if e < elements]] = True
        self.window = np.array(image.window, dtype=np.int64)
        self.segments = (profile.count + SEGMENT - 1) // SEGMENT

    def segment_starts(self):
        return self.profile.start + SEGMENT * np.arange(self.segments + 1, dtype=np.int64)

    def exact_points(self, beam):
        """D_s for s = 0..S, shape (elements, S + 1), 8 fraction bits."""
        settings = self.profile.beams[beam]
        cos_b, sin_b = cordic(settings.angle)
        starts = self.segment_starts()
        k = self.scale
        focus_x = k * settings.origin_um[0] + 2 * starts * sin_b
        focus_z = k * settings.origin_um[1] + 2 * starts * cos_b
        element_x = (k * self.x) >> 20
        element_z = (k * self.z) >> 20
        dx = (focus_x[None, :] >> 20) - element_x[:, None]
        dz = (focus_z[None, :] >> 20) - element_z[:, None]
        distance = isqrt(dx * dx + dz * dz)
        tau = transmit_term(k, settings, starts, self.wave)
        return ((tau[None, :] + distance + 8) >> 4) + settings.t0 + self.wave.t_w

    def segment_weights(self, beam):
        """Active flag and weight per segment, shape (elements, S + 1)."""
        starts = self.segment_starts()
        settings = self.profile.beams[beam]
        lateral = np.abs(self.x - settings.origin_um[0])
        product = self.scale * self.profile.fnumber * lateral
        reach = starts - 16
        deep = reach > 0
        safe_reach = np.where(deep, reach, 1)
        active = np.where(deep[None, :], product[:, None] <= safe_reach[None, :] * (1 << 34),
                          (lateral == 0)[:, None])
        index = np.where(deep[None, :],
                         np.minimum(63, product[:, None] // (safe_reach[None, :] * (1 << 28))), 0)
        weight = np.where(active & self.enabled[:, None] & (beam < self.beams),
                          self.window[index], 0)
        return active & self.enabled[:, None], weight

    def taps(self, phase_bits=PHASE_BITS):
        """p, ph, w, D(m) and active per element, beam and depth, shape (elements, 4, count)."""
        count = self.profile.count
        beams_total = min(len(self.profile.beams), self.slots)
        shape = (self.elements, beams_total, count)
        delay = np.zeros(shape, dtype=np.int64)
        phase = np.zeros(shape, dtype=np.int64)
        weight = np.zeros(shape, dtype=np.int64)
        fine = np.zeros(shape, dtype=np.int64)
        active = np.zeros(shape, dtype=bool)
        offset = np.arange(count, dtype=np.int64)
        segment = offset // SEGMENT
        step = offset % SEGMENT
        for beam in range(beams_total):
            points = self.exact_points(beam)
            slope = points[:, 1:] - points[:, :-1]
            value = 16 * points[:, segment] + step[None, :] * slope[:, segment]
            fine_delay = value >> 4
            shift = 8 - phase_bits
            quantized = (fine_delay + (1 << (shift - 1))) >> shift
            delay[:, beam, :] = to_int16(quantized >> phase_bits)
            phase[:, beam, :] = quantized & ((1 << phase_bits) - 1)
            fine[:, beam, :] = fine_delay
            segment_active, segment_weight = self.segment_weights(beam)
            weight[:, beam, :] = segment_weight[:, segment]
            active[:, beam, :] = segment_active[:, segment] & (beam < self.beams)
        return delay, phase, weight, fine, active
