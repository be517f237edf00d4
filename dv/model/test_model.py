# Reference model self-tests

import json
import math
import os
import sys
import tempfile
import zlib

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from . import szb_geometry as geometry
from .build_case import corrupt_words, load_case, table_code, write_case
from .szb_check import Checker
from .szb_dgen_model import DelayGenerator, cordic, isqrt, speed_scale, transmit_term
from .szb_image import (DIVERGING, FIRST, FULL, LAST, MIDDLE, PLANE, REDUCED, Beam, Entry, Image,
                        RxProfile, TxProfile, Wave, crc32_words,
                        decode_image, encode_image, hann_window, linear_positions, read_list_hex,
                        write_list_hex)
from .szb_iqd_model import (SINE, demodulate, demodulate_float, design_fir, fir_taps, interleave, nco,
                            output_count)
from .szb_rx_model import (Firing, ReceiveInput, bad_active_taps, dc_remove, effective_positions,
                           falling_entries, fine_delay, gain_at, interpolator_bias, load_coefficients,
                           parse_coefficients)
from .szb_ring_bounds import direction, latency_window, ring_range_fails
from .szb_stimulus import Stimulus, read_stim_hex, write_stim_hex

REPO_ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(REPO_ROOT, "dv", "tests", "cases")
# A word of the image outside the header, covered by the image CRC
BODY_WORD = 8


# CRC
def test_crc_known_vectors():
    assert zlib.crc32(b"123456789") == 0xCBF43926
    assert crc32_words([0x34333231, 0x38373635]) == zlib.crc32(b"12345678")
    assert crc32_words([]) == 0
    assert crc32_words([0]) == 0x2144DF1C


def test_image_crc_excludes_checksum_words():
    image = sample_image(REDUCED)
    words = encode_image(image)
    copy = words.copy()
    copy[4] = 0
    copy[5] = 0
    assert words[4] == crc32_words(copy)
    entries = []
    for entry in image.entries:
        entries.extend(entry.words())
    assert words[5] == crc32_words(entries)


def test_table_codes_of_corrupted_images():
    image = sample_image(REDUCED)
    words = encode_image(image)
    assert table_code(words, image.entries, None) == 0
    assert table_code(corrupt_words(words, "magic"), image.entries, "magic") == 2
    assert table_code(corrupt_words(words, "image_crc"), image.entries, "image_crc") == 3
    assert table_code(corrupt_words(words, "list_crc"), image.entries, "list_crc") == 4
    assert table_code(words, image.entries, "fetch") == 1
    assert table_code(words, image.entries[:1], None) == 4
    changed = words.copy()
    changed[BODY_WORD] ^= 1
    assert table_code(changed, image.entries, None) == 3
    assert (corrupt_words(words, "list_crc") != words).sum() == 1


# Image layout
def sample_image(build):
    elements = build.channels
    image = Image(build=build, probe_id=0x5A, element_map=list(reversed(range(elements))),
                  mask=list(range(0, elements, 2)), positions_um=linear_positions(elements, 250),
                  window=hann_window())
    profile = RxProfile(speed=49280, fnumber=24, start=37, count=300, latency=55, decimation=2,
                        nco=0x12345678,
                        beams=[Beam((-300, 10), -8192, 372 * 256 + 17), Beam((300, -10), 8192, -5),
                               Beam((0, 0), 100, 0), Beam((1, 2), 3, 4)],
                        aperture=[1, 3, 5, elements - 1], fir=[-3, 7] + [0] * 14,
                        gain=list(range(100, 164)))
    image.rx_profiles = [RxProfile(beams=[Beam()] * 4), profile]
    image.tx_profiles = [TxProfile(enable=[0, elements - 1], segments=[(8, 1), (9, 2), (10, 0)],
                                   hv_level=2)]
    image.entries = [Entry(0, 1, 7, 1234, 2), Entry(0, 0, 65535, 0xFFFFF, 1)]
    return image


def test_image_layout_round_trip():
    for build in (REDUCED, FULL):
        image = sample_image(build)
        words = encode_image(image)
        assert len(words) == {"reduced": 3328, "full": 12544}[build.name]
        assert words[0] == 0x535A4246
        assert words[2] == 0x0201
        assert words[3] == 2
        decoded = decode_image(words, build, image.entries)
        assert decoded.probe_id == 0x5A
        assert decoded.element_map == image.element_map
        assert decoded.mask == image.mask
        assert decoded.window == image.window
        assert decoded.positions_um == image.positions_um
        profile = decoded.rx_profiles[1]
        original = image.rx_profiles[1]
        for name in ("speed", "fnumber", "start", "count", "latency", "decimation", "nco",
                     "aperture", "fir", "gain"):
            assert getattr(profile, name) == getattr(original, name), name
        for beam, expected in zip(profile.beams, original.beams):
            assert (beam.origin_um, beam.angle, beam.t0) == (tuple(expected.origin_um), expected.angle,
                                                              expected.t0)
        assert decoded.tx_profiles[0].segments == [(8, 1), (9, 2), (10, 0)]
        assert decoded.tx_profiles[0].enable == [0, build.channels - 1]


def test_image_field_positions():
    build = REDUCED
    image = sample_image(build)
    words = encode_image(image)
    base = build.rx_base + 64
    assert build.rx_base == 256 + 128 * 16
    assert words[base + 0] == 49280 | 24 << 16
    assert words[base + 1] == 37 | 300 << 16
    assert words[base + 2] == 55 | 2 << 18
    assert words[base + 4] == (0x10000 - 300) | 10 << 16
    assert words[base + 5] == 0x10000 - 8192
    assert words[base + 6] == 372 * 256 + 17
    assert words[base + 9] == (0x100000000 - 5)
    assert words[base + 16] == (1 << 1 | 1 << 3 | 1 << 5 | 1 << 15)
    assert words[base + 20] == (0x10000 - 3) | 7 << 16
    assert words[16] == 0x0C0D0E0F
    assert words[48] == 0x5555
    assert words[64] == 65535 | hann_window()[1] << 16
    assert words[128] == ((0x10000 - 1875) | 0)


def wave_image(build):
    image = sample_image(build)
    image.rx_profiles[1].shift = 3
    image.tx_profiles.append(TxProfile(enable=[1], segments=[(8, 1)],
                                       wave=Wave(kind=PLANE, angle=-8192, t_w=-70000)))
    image.tx_profiles.append(TxProfile(enable=[2], segments=[(8, 2)],
                                       wave=Wave(kind=DIVERGING, source_um=(-12000, -25000),
                                                 t_w=0x7FFFFFFF)))
    image.tx_profiles.append(TxProfile(wave=Wave(kind=3, angle=8193, source_um=(1, 2), t_w=-1)))
    image.entries = [Entry(1, 1, 7, 1234, 2, FIRST), Entry(2, 1, 7, 1234, 2, MIDDLE),
                     Entry(1, 1, 7, 1234, 2, LAST), Entry(0, 0, 65535, 0xFFFFF, 1)]
    return image


def test_wave_and_compound_fields():
    build = REDUCED
    image = wave_image(build)
    words = encode_image(image)
    plane = 256 + 128 * 1
    diverging = 256 + 128 * 2
    reserved = 256 + 128 * 3
    assert [int(words[plane + 100 + i]) for i in range(6)] == [0, 1, 0xE000, 0, 0x100000000 - 70000, 0]
    assert int(words[diverging + 101]) == 2
    assert int(words[diverging + 103]) == (0x10000 - 12000) | (0x10000 - 25000) << 16
    assert int(words[diverging + 104]) == 0x7FFFFFFF
    assert [int(words[reserved + 101 + i]) for i in range(4)] == [3, 8193, 1 | 2 << 16, 0xFFFFFFFF]
    assert int(words[256 + 101]) == 0 and int(words[256 + 104]) == 0
    assert int(words[build.rx_base + 64 + 2]) == 55 | 2 << 18 | 3 << 20
    assert int(words[build.rx_base + 2]) >> 20 & 7 == 0
    assert Entry(1, 1, 7, 1234, 2, FIRST).words()[1] == 1234 | 2 << 20 | 1 << 23
    assert Entry(1, 1, 7, 1234, 2, LAST).words()[1] == 1234 | 2 << 20 | 3 << 23
    assert words[5] == crc32_words([w for entry in image.entries for w in entry.words()])

    decoded = decode_image(words, build, image.entries)
    assert decoded.rx_profiles[1].shift == 3 and decoded.rx_profiles[0].shift == 0
    for profile, expected in zip(decoded.tx_profiles, image.tx_profiles):
        assert profile.wave == expected.wave
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "list.hex")
        write_list_hex(path, image.entries)
        assert read_list_hex(path) == image.entries


def test_list_hex_round_trip():
    entries = [Entry(3, 4, 0xBEEF, 0x12345, 4), Entry(255, 255, 0, 1, 1)]
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "list.hex")
        write_list_hex(path, entries)
        with open(path) as handle:
            first = handle.readline().strip()
        assert first == "00412345beef0403"
        assert read_list_hex(path) == entries


# Geometry
def test_geometry_hand_computed():
    profile = RxProfile(speed=1500 * 32, fnumber=16, start=0, count=64)
    k = 42.5e6 / 1500.0
    positions = [(0, 0), (1000, 0)]
    beam = Beam((0, 0), 0, 256 * 3)
    delta = geometry.delay(profile, positions, beam, np.array([0, 100]), 2)
    assert abs(delta[0, 0] - 3.0) < 1e-12
    assert abs(delta[0, 1] - 103.0) < 1e-12
    expected = 50 + math.hypot(50, k * 1e-3) + 3
    assert abs(delta[1, 1] - expected) < 1e-9

    # Steered 90 degrees puts the focus on the array line
    steered = Beam((0, 0), 16384, 0)
    delta = geometry.delay(profile, positions, steered, np.array([100]), 2)
    assert abs(delta[1, 0] - (50 + abs(50 - k * 1e-3))) < 1e-9

    # Aperture one segment late: F# 1, element 1 mm off axis (28.33 samples)
    active, index = geometry.aperture(RxProfile(speed=1500 * 32, fnumber=16, start=0, count=400,
                                                aperture=[0, 1]),
                                      positions, Beam(), np.array([0, 16, 32, 128, 144, 400 - 1]), 2)
    assert active[0].all()
    assert list(active[1]) == [False, False, False, False, True, True]
    assert index[0, 0] == 0


def test_cordic_and_scale():
    for theta in (-8192, -1000, 0, 1, 4096, 8192):
        cos_b, sin_b = cordic(theta)
        angle = theta * 2 * math.pi / 65536
        assert abs(cos_b / 2 ** 30 - math.cos(angle)) < 2e-8
        assert abs(sin_b / 2 ** 30 - math.sin(angle)) < 2e-8
    for speed in (44800, 49280, 52800):
        assert speed_scale(speed) == math.floor(1360 * 2 ** 32 / speed)
    values = np.array([0, 1, 2, 3, 4, 15, 16, 17, (1 << 53) - 1, (1 << 53), 10 ** 16 + 7])
    assert [int(v) for v in isqrt(values)] == [math.isqrt(int(v)) for v in values]


def test_dgen_exact_points_against_float():
    build = FULL
    image = Image(build=build, positions_um=linear_positions(128, 200), window=hann_window())
    profile = RxProfile(speed=1400 * 32, fnumber=16, start=37, count=800,
                        beams=[Beam((100, 0), 8192, 90 * 256), Beam((0, 0), -8192, 90 * 256),
                               Beam((0, 0), 0, 0), Beam((-100, 0), 1000, 5)],
                        aperture=list(range(128)))
    generator = DelayGenerator(image, profile, 4, 128)
    delay, phase, weight, fine, active = generator.taps()
    depth = geometry.depths(profile)
    for beam in range(4):
        exact = geometry.delay(profile, image.positions_um, profile.beams[beam], depth, 128)
        points = generator.exact_points(beam)[:, :-1] / 256.0
        starts = generator.segment_starts()[:-1]
        reference = geometry.delay(profile, image.positions_um, profile.beams[beam], starts, 128)
        assert np.abs(points - reference).max() < 1 / 256
        error = np.abs(fine[:, beam, :] / 256.0 - exact)
        assert error[active[:, beam, :]].max() <= 1 / 16
        recombined = delay[:, beam, :] * 64 + phase[:, beam, :]
        assert (recombined == (fine[:, beam, :] + 2) >> 2).all()
        assert phase.max() <= 63 and phase.min() >= 0


# Transmit waves
def wave_errors(image, profile, wave):
    """Largest exact-point and active-tap errors against float64, in samples."""
    elements = len(image.positions_um)
    generator = DelayGenerator(image, profile, len(profile.beams), elements, wave=wave)
    _, _, _, fine, active = generator.taps()
    depth = geometry.depths(profile)
    starts = generator.segment_starts()
    worst_points = worst_taps = 0.0
    for beam, settings in enumerate(profile.beams):
        reference = geometry.delay(profile, image.positions_um, settings, starts, elements, wave)
        worst_points = max(worst_points,
                           np.abs(generator.exact_points(beam) / 256.0 - reference).max())
        exact = geometry.delay(profile, image.positions_um, settings, depth, elements, wave)
        error = np.abs(fine[:, beam, :] / 256.0 - exact)[active[:, beam, :]]
        worst_taps = max(worst_taps, error.max())
    return worst_points, worst_taps


def test_focused_wave_keeps_exact_points():
    image = Image(build=FULL, positions_um=linear_positions(128, 300), window=hann_window())
    profile = RxProfile(speed=1650 * 32, fnumber=16, start=5, count=900,
                        beams=[Beam((150, 0), 8192, -300), Beam((-4000, 20), -3000, 12)],
                        aperture=list(range(128)))
    k = speed_scale(profile.speed)
    x = np.array([p[0] for p in image.positions_um], dtype=object)
    z = np.array([p[1] for p in image.positions_um], dtype=object)
    for beam, settings in enumerate(profile.beams):
        cos_b, sin_b = cordic(settings.angle)
        plain = DelayGenerator(image, profile, 2, 128).exact_points(beam)
        focused = DelayGenerator(image, profile, 2, 128, wave=Wave(t_w=0)).exact_points(beam)
        shifted = DelayGenerator(image, profile, 2, 128, wave=Wave(t_w=-777)).exact_points(beam)
        assert (plain == focused).all()
        assert (shifted == plain - 777).all()

        # Rebuild the earlier exact point with Python integers
        for column, m in enumerate(DelayGenerator(image, profile, 2, 128).segment_starts()):
            m = int(m)
            fx = (k * settings.origin_um[0] + 2 * m * sin_b) >> 20
            fz = (k * settings.origin_um[1] + 2 * m * cos_b) >> 20
            for e in (0, 17, 64, 127):
                dx = fx - ((k * int(x[e])) >> 20)
                dz = fz - ((k * int(z[e])) >> 20)
                expected = 128 * m + ((math.isqrt(dx * dx + dz * dz) + 8) >> 4) + settings.t0
                assert plain[e, column] == expected


def test_plane_wave_linear_in_depth():
    k = speed_scale(1540 * 32)
    starts = np.arange(0, 4000, 16, dtype=np.int64)
    for angle, alpha, origin in ((0, 0, (0, 0)), (8192, -8192, (3000, 0)), (-8192, 8192, (-9000, 500)),
                                 (1200, -4000, (250, 0))):
        settings = Beam(origin, angle, 0)
        wave = Wave(kind=PLANE, angle=alpha)
        tau = transmit_term(k, settings, starts, wave)
        cos_d, _ = cordic(angle - alpha)
        drift = tau - tau[0] - ((starts - starts[0]) * cos_d) / 2 ** 19
        assert np.abs(drift).max() <= 1.0
        profile = RxProfile(speed=1540 * 32, beams=[settings])
        reference = geometry.transmit_tau(profile, settings, starts, wave)
        assert np.abs(np.diff(reference, 2)).max() < 1e-9
        assert np.abs(tau / 4096.0 - reference).max() < 1 / 2048
        assert abs(reference[1] - reference[0] - 8 * math.cos((angle - alpha) * math.pi / 32768)) < 1e-9

    # Whole taps against float64 at the steering corners
    for speed, pitch in ((1400, 100), (1650, 300)):
        image = Image(build=FULL, positions_um=linear_positions(128, pitch), window=hann_window())
        profile = RxProfile(speed=speed * 32, fnumber=16, start=37, count=1200,
                            beams=[Beam((0, 0), 8192, 40), Beam((pitch // 2, 0), -8192, 0),
                                   Beam((-3000, 0), 0, -100), Beam((5000, 0), 2000, 7)],
                            aperture=list(range(128)))
        for alpha in (-8192, 0, 3000, 8192):
            points, taps = wave_errors(image, profile, Wave(kind=PLANE, angle=alpha, t_w=-1234))
            assert points < 1 / 256, (speed, alpha, points)
            assert taps <= 1 / 16, (speed, alpha, taps)


def bound_source_z(profile):
    """Largest z_v that meets the virtual-source bound for every beam."""
    return min(beam.origin_um[1] for beam in profile.beams) - (-(-4 * profile.speed // 17))


def test_diverging_wave_at_the_bound():
    worst_points = worst_taps = 0.0
    for speed, pitch in ((1400, 100), (1540, 200), (1650, 300)):
        image = Image(build=FULL, positions_um=linear_positions(128, pitch), window=hann_window())
        for start in (0, 37):
            profile = RxProfile(speed=speed * 32, fnumber=16, start=start, count=1100,
                                beams=[Beam((0, 0), 8192, 0), Beam((pitch // 2, 0), -8192, 300),
                                       Beam((-4000, 0), 0, 0), Beam((6000, 0), -2500, -9)],
                                aperture=list(range(128)))
            z_v = bound_source_z(profile)
            for beam in profile.beams:
                assert 17 * (beam.origin_um[1] - z_v) >= 4 * profile.speed
            assert 17 * (0 - (z_v + 1)) < 4 * profile.speed
            for x_v in (0, -7000, 12000):
                wave = Wave(kind=DIVERGING, source_um=(x_v, z_v), t_w=300)
                points, taps = wave_errors(image, profile, wave)
                worst_points = max(worst_points, points)
                worst_taps = max(worst_taps, taps)
    print(f"diverging at the bound: exact points {worst_points:.5f}, active taps {worst_taps:.5f}")
    assert worst_points < 1 / 256
    assert worst_taps <= 1 / 16


def test_diverging_term_hand_computed():
    k = speed_scale(1500 * 32)
    settings = Beam((0, 0), 0, 0)
    wave = Wave(kind=DIVERGING, source_um=(0, -20000))
    tau = transmit_term(k, settings, np.array([0, 1000]), wave)
    assert tau[0] == 0
    assert abs(tau[1] / 4096.0 - 500.0) < 1 / 2048
    profile = RxProfile(speed=1500 * 32, beams=[settings])
    offset = Wave(kind=DIVERGING, source_um=(10000, -20000))
    reference = geometry.transmit_tau(profile, Beam((0, 0), 16384, 0), np.array([0, 200]), offset)
    source = 42.5e6 / 1500 * 1e-3 * np.array([10.0, -20.0])
    assert abs(reference[0]) < 1e-9
    assert abs(reference[1] - (math.hypot(100 - source[0], source[1]) - math.hypot(*source))) < 1e-9


def test_dgen_one_element_aperture():
    build = REDUCED
    image = Image(build=build, positions_um=linear_positions(16, 300), window=hann_window())
    origin = image.positions_um[5]
    profile = RxProfile(speed=1540 * 32, fnumber=16, start=0, count=64,
                        beams=[Beam(origin, 0, 0)] * 4, aperture=list(range(16)))
    _, _, weight, _, active = DelayGenerator(image, profile, 1, 16, slots=2).taps()
    assert active[:, 0, :32].sum(axis=0).tolist() == [1] * 32
    assert weight[5, 0, 0] == 65535
    assert (weight[:, 1, :] == 0).all()


def test_stimulus_periodic_and_hex_round_trip():
    stimulus = Stimulus(channels=4, length=128, period=64, phase=3.0, frequency=0.25,
                        amplitude=1000.0, targets=[(0, 1000)], element_map=[2, 0, 1, 3],
                        positions_um=linear_positions(4, 300), dc={1: 50},
                        full_scale=[(3, 5, 8191)])
    times = np.array([10.25, 40.5])
    assert np.allclose(stimulus.element_signal(0, times), stimulus.element_signal(0, times + 64))
    assert np.allclose(stimulus.channel_signal(2, times), stimulus.element_signal(0, times))
    samples = stimulus.samples()
    assert samples[5, 3] == 8191
    assert samples[:, 1].mean() > 40
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "stim.hex")
        write_stim_hex(path, samples)
        assert (read_stim_hex(path) == samples).all()

    # Echo arrival: transmit from the origin and back to the element
    k = 42.5e6 / 1540.0
    expected = k * (1e-3 + math.hypot(450e-6, 1e-3))
    assert abs(stimulus.arrivals()[0, 0] - expected) < 1e-9


def test_delay_and_sum_hand_computed():
    def signal(element, time):
        return (element + 1) * np.asarray(time, dtype=np.float64)

    weights = np.array([[65536, 32768], [0, 65536]])
    delays = np.array([[1.0, 2.0], [3.0, 4.0]])
    total = geometry.delay_and_sum(signal, weights, delays, 100)
    assert np.allclose(total, [101.0, 0.5 * 102 + 2 * 104])


# Fixed-point receive path
def synthetic_table():
    """Eight-tap table with a plain tap at q in row 0 and distinct values elsewhere."""
    table = np.zeros((64, 8), dtype=np.int64)
    table[0, 3] = 16384
    for phase in range(1, 64):
        table[phase] = [-100 - phase, 300, -900, 16384 - 256 * phase, 256 * phase, -800, 250, -90]
    return table


def test_fine_delay_hand_computed():
    table = synthetic_table()
    window = np.array([10, -20, 30, 100, 200, -40, 50, -60])
    # Phase 0 passes sample q (window position 3) through
    value, _ = fine_delay(table, window, np.array(0), np.array(65535))
    assert int(value) == (100 * 65535 + 32768) >> 16 == 100
    # Phase 5: exact sum, round at bit 14, weight, round at bit 16
    acc = int(np.dot(table[5], window))
    y = (acc + 8192) >> 14
    value, _ = fine_delay(table, window, np.array(5), np.array(40000))
    assert int(value) == (y * 40000 + 32768) >> 16
    # Negative values round toward minus infinity after the offset
    value, _ = fine_delay(table, -window, np.array(5), np.array(65535))
    assert int(value) == ((-acc + 8192) >> 14) * 65535 + 32768 >> 16
    value, _ = fine_delay(table, np.array([0, 0, 0, -1, 0, 0, 0, 0]), np.array(0), np.array(65535))
    assert int(value) == -1


def table_text(rows):
    lines = [".. list-table::", "   :header-rows: 1", "", "   * - ``ph``"]
    lines += [f"     - C{j}" for j in range(8)]
    for phase, row in rows:
        lines.append(f"   * - {phase}")
        lines += [f"     - {value}" for value in row]
    return "\n".join(lines) + "\n"


def test_coefficient_parser_mirrors_rows():
    table = synthetic_table()
    parsed = parse_coefficients(table_text([(phase, table[phase]) for phase in range(33)]))
    assert parsed.shape == (64, 8)
    assert (parsed[:33] == table[:33]).all()
    for phase in range(33, 64):
        assert parsed[phase].tolist() == table[64 - phase][::-1].tolist()

    # Listed mirror rows must agree with the mirror
    rows = [(phase, table[phase]) for phase in range(33)] + [(40, table[24][::-1])]
    assert parse_coefficients(table_text(rows))[40].tolist() == table[24][::-1].tolist()
    bad = [(phase, table[phase]) for phase in range(33)] + [(40, table[24])]
    for text in (table_text(bad), table_text([(phase, table[phase]) for phase in range(32)]),
                 table_text([(phase, table[phase]) for phase in range(33) if phase != 17]),
                 table_text([(phase, table[phase]) for phase in range(33)] + [(64, table[0])]),
                 table_text([(phase, table[phase]) for phase in range(33)] + [(3, table[3])])):
        try:
            parse_coefficients(text)
        except ValueError:
            continue
        raise AssertionError("a bad coefficient table was accepted")


def test_committed_coefficient_table():
    table = load_coefficients(REPO_ROOT)
    assert table.shape == (64, 8)
    assert table[0].tolist() == [0, 0, 0, 16384, 0, 0, 0, 0]
    assert table[32].tolist() == table[32][::-1].tolist()
    assert (table[1:].sum(axis=1) > 16384 - 256).all() and (table[1:].sum(axis=1) < 16384 + 256).all()


def test_interpolator_bias():
    table = synthetic_table()
    direct = 20 * math.log10(abs(table.sum(axis=1).mean() / 16384 - 1))
    assert abs(interpolator_bias(table, 0.0) - direct) < 1e-9
    ideal = np.zeros((64, 8))
    ideal[:, 3] = 16384
    assert abs(interpolator_bias(ideal, 0.25) - 20 * math.log10(abs(np.mean(
        np.exp(2j * math.pi * 0.25 * np.arange(64) / 64)) - 1))) < 1e-9


def test_coefficient_parser_rejects_incomplete_table():
    text = "* - 0\n  - 1\n  - 2\n  - 3\n  - 4\n  - 5\n  - 6\n  - 7\n  - 8\n"
    try:
        parse_coefficients(text)
    except ValueError:
        return
    raise AssertionError("incomplete table accepted")


def test_dc_removal_rule():
    samples = np.array([[100], [100], [100], [-50]])
    out = dc_remove(samples, True, 1, [0])
    estimate = 0
    expected = []
    for x in (100, 100, 100, -50):
        expected.append(max(-8192, min(8191, x - (estimate >> 16))))
        estimate = estimate + (((x << 16) - estimate) >> 1)
    assert out[:, 0].tolist() == expected
    assert dc_remove(np.array([[-8192]]), False, 0, [10])[0, 0] == -8192


def test_coarse_delay_rules():
    delays = np.array([[[5, 5, 9, 10, 0]]])
    q, good = effective_positions(delays, 1000, np.arange(5))
    assert q[0, 0].tolist() == [5, 5, 7, 9, 7]
    assert good[0, 0].tolist() == [True, True, False, False, False]
    # Ring limits: lo = L + m - 1020, hi = L + m - 5
    delays = np.array([[[-100, 2, 10]]])
    q, good = effective_positions(delays, 1022, np.arange(3))
    assert q[0, 0].tolist() == [2, 3, 5]
    assert good[0, 0].tolist() == [False, False, False]
    q, good = effective_positions(np.array([[[2, 3, 3]]]), 1022, np.arange(3))
    assert good[0, 0].tolist() == [True, True, False]
    # Ring distance N - (q - 3) is 1,023 at q = lo
    assert 1022 + 0 - (q[0, 0, 0] - 3) == 1023
    q, good = effective_positions(np.array([[[0, 1, 9]]]), 5, np.arange(3))
    assert q[0, 0].tolist() == [0, 1, 2] and good[0, 0].tolist() == [True, True, False]
    q, good = effective_positions(np.array([[[1]]]), 5, np.arange(1))
    assert q[0, 0].tolist() == [0] and not good[0, 0, 0]


def test_coarse_delay_falls():
    # One and two samples per depth are followed, three are not
    for request in ([40, 39, 38, 37, 36], [40, 38, 36, 34, 32], [40, 38, 37, 35, 33]):
        q, good = effective_positions(np.array([[request]]), 1000, np.arange(5))
        assert q[0, 0].tolist() == request and good.all(), request
    q, good = effective_positions(np.array([[[40, 37, 34, 31]]]), 1000, np.arange(4))
    assert q[0, 0].tolist() == [40, 38, 36, 34]
    assert good[0, 0].tolist() == [True, False, False, False]

    # Without the fall q holds at its highest value
    q, good = effective_positions(np.array([[[40, 39, 38, 37, 36]]]), 1000, np.arange(5), fall=0)
    assert q[0, 0].tolist() == [40] * 5 and good[0, 0].tolist() == [True] + [False] * 4

    # Below lo = L + m - 1020 the tap is held at lo, and it is good again once the delay is back
    request = [8, 7, 6, 5, 9, 10]
    q, good = effective_positions(np.array([[request]]), 1025, np.arange(6))
    assert q[0, 0].tolist() == [8, 7, 7, 8, 9, 10]
    assert good[0, 0].tolist() == [True, True, False, False, True, True]

    # Ring distance N - (q - 3) never exceeds 1,023 on the way down
    assert (1025 + np.arange(6) - (q[0, 0] - 3)).max() == 1023


def test_falling_tap_enters_aperture():
    # Taps: falls then enters, active from the start, never enters, enters without a fall
    delays = np.array([[[30, 29, 28, 27, 26, 27, 28]],
                       [[30, 29, 28, 27, 26, 27, 28]],
                       [[30, 29, 28, 27, 26, 27, 28]],
                       [[20, 20, 21, 22, 23, 24, 25]]])
    weights = np.array([[[0, 0, 0, 0, 5, 5, 5]],
                        [[5, 5, 5, 5, 5, 5, 5]],
                        [[0, 0, 0, 0, 0, 0, 0]],
                        [[0, 0, 0, 0, 5, 5, 5]]])
    depth = np.arange(7)
    assert falling_entries(delays, weights)[:, 0].tolist() == [True, False, False, False]
    assert not bad_active_taps(delays, weights, 1000, depth).any()

    # Without the fall the entering tap and the active one are not good
    old = bad_active_taps(delays, weights, 1000, depth, fall=0)
    assert old[0, 0].tolist() == [False] * 4 + [True] * 3
    assert old[1, 0].tolist() == [False] + [True] * 6
    assert not old[2:].any()

    # A fall on the entry depth itself does not count as before the entry
    assert not falling_entries(np.array([[[30, 30, 29, 29]]]), np.array([[[0, 0, 5, 5]]])).any()


def test_lane_drop_reading():
    checker = Checker.__new__(Checker)
    checker.case = load_case(os.path.join(CASES, "lane_drop.json"))
    zeroed = checker.lane_faults()
    assert zeroed == [(1, 1750, 1750)]

    # Lane 1 reads zero with the error bit in the vector of the lost sample only
    samples = np.arange(4096 * 16, dtype=np.int64).reshape(4096, 16) % 8000
    image = Image(build=REDUCED, element_map=list(range(16)), mask=list(range(16)))
    receive = ReceiveInput(samples=samples, lock_index=10, lock_afe=0, zeroed=zeroed,
                           firings=[Firing(1, 0, 1, image)])
    values = receive.elements(1749 + 10, 1751 + 10, 16)
    assert values[8].tolist() == [samples[1749, 8], 0, samples[1751, 8]]
    assert values[15, 1] == 0 and values[7, 1] == samples[1750, 7]
    assert receive.error(np.array([1749, 1750, 1751]) + 10).tolist() == [False, True, False]

    # Every vector of the first marker period after the lock carries the error bit
    assert receive.error(np.array([9, 10, 73, 74])).tolist() == [True, True, True, False]


def test_gain_interpolation():
    gain = [4096 + 256 * i for i in range(64)]
    assert gain_at(gain, np.array([0, 128, 256, 16383])).tolist() == [4096, 4224, 4352, 4096 + 256 * 63]
    falling = [8192 - 100 * i for i in range(64)]
    assert int(gain_at(falling, np.array(1))) == 8192 + ((-100 * 1) >> 8)


# IQ demodulator
def iq_profile(count, decimation=0, increment=0, half=None, start=0):
    return RxProfile(start=start, count=count, fmt=1, decimation=decimation, nco=increment,
                     fir=half if half is not None else [0] * 15 + [16384])


def test_nco_table_and_rounding():
    assert SINE[0] == 0 and SINE[1024] == 32767 and SINE[2048] == 0 and SINE[3072] == -32767
    assert SINE[512] == round(32767 * math.sin(math.pi / 4))
    cosine, minus_sine = nco(1 << 30, np.arange(4))
    assert cosine.tolist() == [32767, 0, -32767, 0]
    assert minus_sine.tolist() == [0, -32767, 0, 32767]
    # The phase is rounded to 12 bits, half up, and wraps
    cosine, minus_sine = nco(1, np.array([(1 << 19) - 1, 1 << 19]))
    assert cosine.tolist() == [32767, SINE[1025]] and minus_sine.tolist() == [0, SINE[4095]]
    cosine, _ = nco(0xFFFFFFFF, np.array([1]))
    assert cosine.tolist() == [32767]


def test_iq_hand_computed():
    rf = np.array([1000, -2000, 3000])
    i_values, q_values, clipped = demodulate(rf, iq_profile(3))
    mixed = [(1000 * 32767 + 16384) >> 15, (-2000 * 32767 + 16384) >> 15, (3000 * 32767 + 16384) >> 15]
    assert mixed == [1000, -2000, 3000]
    expected = [(16384 * (mixed[i] + (mixed[i - 1] if i else 0)) + 16384) >> 15 for i in range(3)]
    assert expected == [500, -500, 500]
    assert i_values.tolist() == expected and q_values.tolist() == [0, 0, 0] and clipped == 0
    assert interleave(i_values, q_values).tolist() == [500, 0, -500, 0, 500, 0]


def test_iq_window_and_counts():
    # An impulse at n0 meets taps 0 and 31 at samples with D i + 15 = n0 and D i - 16 = n0
    half = [20000] + [0] * 15
    assert fir_taps(half).tolist() == [20000] + [0] * 30 + [20000]
    rf = np.zeros(64, dtype=np.int64)
    rf[17] = 1000
    i_values, _, _ = demodulate(rf, iq_profile(64, decimation=1, half=half))
    assert np.nonzero(i_values)[0].tolist() == [1]
    i_values, _, _ = demodulate(rf, iq_profile(64, decimation=0, half=half))
    assert np.nonzero(i_values)[0].tolist() == [2, 33]
    for d, (first, second) in enumerate([(1000, 1001), (500, 501), (250, 251), (125, 126)]):
        assert output_count(iq_profile(1000, d)) == first
        assert output_count(iq_profile(1001, d)) == second
    assert output_count(RxProfile(count=1001, fmt=0, decimation=3)) == 1001


def test_iq_saturation_and_accuracy():
    rf = np.full(40, 32767)
    i_values, _, clipped = demodulate(rf, iq_profile(40, half=[16384] * 16))
    assert clipped > 0 and i_values.max() == 32767

    # A tone at f_s/4 keeps its amplitude, and the fixed point is close to the float64 reference
    half = design_fir(0.1)
    assert sum(half) == 32768
    depth = np.arange(100, 1100)
    rf = np.round(3000 * np.cos(2 * math.pi * 0.25 * depth + 0.3)
                  * np.exp(-0.5 * ((depth - 600) / 60.0) ** 2)).astype(np.int64)
    for d in range(4):
        profile = iq_profile(1000, d, 1 << 30, half, start=100)
        i_values, q_values, _ = demodulate(rf, profile)
        reference = demodulate_float(rf, profile)
        error = np.sum(np.abs(i_values + 1j * q_values - reference) ** 2) / np.sum(np.abs(reference) ** 2)
        assert 10 * math.log10(error) < -60
        assert abs(np.abs(reference).max() - 3000) < 30


# Checker against a run written by the model itself
def model_run(case, out_dir, lock_index=5000, lock_afe=128, first_start=7000, corrupt=None,
              swap_after=None, firings_total=None, restart_after=None):
    checker = Checker.__new__(Checker)
    checker.case = case
    checker.coefficients = load_coefficients(REPO_ROOT)
    checker.generators = {}
    samples = case.stimulus.samples()
    start = first_start
    firings = []
    total = firings_total or len(case.images[0].entries)
    position = 0
    for number in range(1, 1 + total):
        image_index = 1 if swap_after is not None and number > swap_after else 0
        if swap_after is not None and number == swap_after + 1:
            position = 0
        if restart_after is not None and number == restart_after + 1:
            position = 0
            start += 3000
        entries = case.images[image_index].entries
        entry = entries[position % len(entries)]
        position += 1
        firings.append((number, start, entry, image_index))
        start += entry.pri
    control = case.model.get("rx", {})
    receive = ReceiveInput(samples=samples, lock_index=lock_index, lock_afe=lock_afe,
                           track=bool(control.get("track", False)), shift=int(control.get("shift", 0)),
                           firings=[Firing(n, s, 1 - i, case.images[i]) for n, s, _, i in firings])
    lines = [f"LOCK {lock_index} {lock_afe}", f"COMMIT {case.tags[0]} 0 1"]
    descriptor = 0
    for number, start, entry, image_index in firings:
        if swap_after is not None and number == swap_after + 1:
            lines.append(f"COMMIT {case.tags[1]} 0 0")
        image = case.images[image_index]
        record = {"image": image_index, "entry": entry, "start": start}
        results = checker.expected(receive, record)
        profile = image.rx_profiles[entry.rx]
        for beam, result in enumerate(results):
            rf = result.data.copy()
            if corrupt == "sample" and descriptor == 1:
                rf[3] += 1
            padded = np.zeros(-(-len(rf) // 8) * 8, dtype=np.int64)
            padded[:len(rf)] = rf
            halves = padded & 0xFFFF
            data = halves[0::2] | halves[1::2] << 16
            flags = result.flags
            if corrupt == "flag" and descriptor == 0:
                flags |= 4
            bank = 1 - image_index
            if corrupt == "bank" and number == swap_after + 1:
                bank = 1
            w6 = entry.line | beam << 16 | bank << 18 | entry.rx << 20 | (profile.fmt & 1) << 28 \
                | profile.decimation << 30
            w7 = output_count(profile) | flags << 16 | 1 << 31
            words = [0x1000 * descriptor, 0, len(padded) * 2, 1, number, start, w6, w7]
            if corrupt == "frame" and descriptor == 2:
                words[5] += 1
            lines.append(f"LINE {descriptor} " + " ".join(f"{w:08x}" for w in words))
            lines.append("DATA " + " ".join(f"{int(w):08x}" for w in data))
            descriptor += 1
    dropped = 0
    if corrupt == "missing":
        lines = lines[:-2]
        descriptor -= 1
    if corrupt == "drop_swap":
        # Drop every line of the firings on both sides of the swap
        kept, number = [], 0
        for text in lines:
            if text.startswith("LINE"):
                firing = int(text.split()[6], 16)
                keep = firing not in (swap_after, swap_after + 1)
            if text.startswith("LINE") or text.startswith("DATA"):
                if keep:
                    if text.startswith("LINE"):
                        fields = text.split()
                        fields[1] = str(number)
                        number += 1
                        text = " ".join(fields)
                    kept.append(text)
                else:
                    dropped += text.startswith("LINE")
            else:
                kept.append(text)
        lines = kept
        descriptor = number
    lines.append(f"COUNTERS nobuf={dropped} overflow=0 bresp=0 halted=0 size=0 published={descriptor}")
    lines.append("END")
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "lines.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


def test_checker_on_model_run():
    case_path = os.path.join(CASES, "linear16.json")
    case = load_case(case_path)
    with tempfile.TemporaryDirectory() as folder:
        write_case(case, folder)
        model_run(case, folder)
        assert Checker(case_path, folder, REPO_ROOT).run() == 0
        for fault in ("sample", "flag", "frame", "missing"):
            model_run(case, folder, corrupt=fault)
            assert Checker(case_path, folder, REPO_ROOT).run() == 1, fault
        os.remove(os.path.join(folder, "lines.txt"))
        assert Checker(case_path, folder, REPO_ROOT).run() == 1


def test_checker_across_a_swap():
    case_path = os.path.join(CASES, "speed_change.json")
    case = load_case(case_path)
    with tempfile.TemporaryDirectory() as folder:
        model_run(case, folder, swap_after=3, firings_total=6)
        assert Checker(case_path, folder, REPO_ROOT).run() == 0
        model_run(case, folder, swap_after=3, firings_total=6, corrupt="bank")
        assert Checker(case_path, folder, REPO_ROOT).run() == 1

        # Lines dropped around the swap leave only the case's line-count rules failing
        model_run(case, folder, swap_after=3, firings_total=7, corrupt="drop_swap")
        checker = Checker(case_path, folder, REPO_ROOT)
        assert checker.run() == 1
        assert len(checker.errors) == 2, checker.errors
        assert "expects no drop" in checker.errors[0] and "the case needs" in checker.errors[1]


def test_checker_on_iq_runs():
    case_path = os.path.join(CASES, "iq_doppler_coherent.json")
    case = load_case(case_path)
    with tempfile.TemporaryDirectory() as folder:
        model_run(case, folder)
        checker = Checker(case_path, folder, REPO_ROOT)
        assert checker.run() == 0
        assert checker.iq_stats and all(stats[2] > 0 for stats in checker.iq_stats.values())
        model_run(case, folder, corrupt="sample")
        checker = Checker(case_path, folder, REPO_ROOT)
        assert checker.run() == 1
        assert any("data differ" in error for error in checker.errors), checker.errors

    # RF lines before the swap and IQ lines after it, each checked with its own bank's profile
    case_path = os.path.join(CASES, "iq_rf_swap.json")
    case = load_case(case_path)
    with tempfile.TemporaryDirectory() as folder:
        model_run(case, folder, swap_after=3, firings_total=6)
        assert Checker(case_path, folder, REPO_ROOT).run() == 0
        model_run(case, folder, swap_after=3, firings_total=6, corrupt="bank")
        assert Checker(case_path, folder, REPO_ROOT).run() == 1


def test_checker_across_a_restart():
    source = os.path.join(CASES, "beam_counts.json")
    with open(source) as handle:
        spec = json.load(handle)
    with tempfile.TemporaryDirectory() as folder:
        case_path = os.path.join(folder, "restart.json")
        spec["tb"]["stop_after_lines"] = 3
        with open(case_path, "w") as handle:
            json.dump(spec, handle)
        case = load_case(case_path)
        run_dir = os.path.join(folder, "run")
        model_run(case, run_dir, firings_total=6, restart_after=3)
        assert Checker(case_path, run_dir, REPO_ROOT).run() == 0

        # Without a STOP in the case the late firing is an error
        del spec["tb"]["stop_after_lines"]
        with open(case_path, "w") as handle:
            json.dump(spec, handle)
        assert Checker(case_path, run_dir, REPO_ROOT).run() == 1


def test_exact_positions_option():
    from .szb_budget import Budget
    spec = {"name": "exact_positions_selftest", "build": "reduced",
            "model": {"probe": {"elements": 16, "pitch_um": 177, "exact_positions": True, "probe_id": 1},
                      "images": [{"tag": 1, "rx_profiles": [{"speed": 1540, "start": 37, "count": 300,
                                                              "beams": [{"origin_um": [0, 0],
                                                                         "angle_deg": 10.0}]}],
                                  "list": [{"pri": "auto", "pri_round": 256, "repeat": 2}]}],
                      "stimulus": {"period": 512, "sigma_periods": 0.75, "targets": [[700, 4000]]},
                      "required": ["delay"]},
            "tb": {"lines": 2}}
    exact = [((e - 7.5) * 177, 0.0) for e in range(16)]
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "case.json")
        with open(path, "w") as handle:
            json.dump(spec, handle)
        case = load_case(path)

        # The image holds whole micrometres, the echoes come from the exact pitch
        image = case.images[0]
        assert image.positions_um[:16] == linear_positions(16, 177)
        assert decode_image(case.words[0], REDUCED).positions_um[:16] == image.positions_um[:16]
        assert case.positions_um[:16] == exact and case.stimulus.positions_um == exact
        write_case(case, folder)
        with open(os.path.join(folder, "afe_geometry.txt")) as handle:
            sent = [float(line.split()[2]) for line in handle if line.startswith("element ")]
        assert sent == [x for x, _ in exact]

        # The lines follow the image, the float64 reference the echoes, the delay target the image
        model_run(case, folder)
        checker = Checker(path, folder, REPO_ROOT)
        assert checker.run() == 0
        profile = image.rx_profiles[0]
        depth = geometry.depths(profile)
        record = {"image": 0, "entry": image.entries[0], "start": 7000}
        echoes = checker.exact_delay(record, profile, profile.beams[0], depth, echoes=True)
        programmed = checker.exact_delay(record, profile, profile.beams[0], depth)
        assert np.array_equal(echoes, geometry.delay(profile, exact, profile.beams[0], depth, 16))
        assert np.array_equal(programmed, geometry.delay(profile, image.positions_um, profile.beams[0],
                                                         depth, 16))
        assert 1e-4 < np.abs(echoes - programmed).max() < 0.5 * 42.5e6 / 1540 * 1e-6 + 1e-9
        assert Budget(path, load_coefficients(REPO_ROOT)).positions[:16] == exact

        # Without the option the echoes keep the image's positions, and explicit positions refuse it
        spec["model"]["probe"]["exact_positions"] = False
        with open(path, "w") as handle:
            json.dump(spec, handle)
        assert load_case(path).stimulus.positions_um == linear_positions(16, 177)
        spec["model"]["probe"].update(exact_positions=True, positions_um=[[0, 0]] * 16)
        with open(path, "w") as handle:
            json.dump(spec, handle)
        try:
            load_case(path)
        except ValueError as error:
            assert "positions_um" in str(error)
        else:
            raise AssertionError("exact_positions with positions_um must be refused")


def test_position_rounding_option():
    from decimal import ROUND_HALF_UP, Decimal
    from .szb_budget import Budget
    spec = {"name": "position_rounding_selftest", "build": "reduced",
            "model": {"probe": {"elements": 16, "pitch_um": 177, "position_rounding": "away", "probe_id": 1},
                      "images": [{"tag": 1, "rx_profiles": [{"speed": 1540, "start": 37, "count": 300,
                                                              "beams": [{"origin_um": [0, 0],
                                                                         "angle_deg": 10.0}]}],
                                  "list": [{"pri": "auto", "pri_round": 256, "repeat": 2}]}],
                      "stimulus": {"period": 512, "sigma_periods": 0.75, "targets": [[700, 4000]]},
                      "required": ["delay"]},
            "tb": {"lines": 2}}
    # Decimal rounds half up in magnitude, which is half away from zero
    away = [(int(Decimal((e - 7.5) * 177).quantize(Decimal(1), rounding=ROUND_HALF_UP)), 0) for e in range(16)]
    assert away[:2] == [(-1328, 0), (-1151, 0)] and away[7:9] == [(-89, 0), (89, 0)]
    assert away != linear_positions(16, 177)
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "case.json")
        with open(path, "w") as handle:
            json.dump(spec, handle)
        case = load_case(path)

        # The image holds the positions rounded away from zero
        image = case.images[0]
        assert image.positions_um[:16] == away
        assert decode_image(case.words[0], REDUCED).positions_um[:16] == away

        # The echoes, the float64 reference and the budget take the same positions
        assert case.positions_um[:16] == away and case.stimulus.positions_um == away
        write_case(case, folder)
        with open(os.path.join(folder, "afe_geometry.txt")) as handle:
            sent = [float(line.split()[2]) for line in handle if line.startswith("element ")]
        assert sent == [float(x) for x, _ in away]
        assert Budget(path, load_coefficients(REPO_ROOT)).positions[:16] == away
        model_run(case, folder)
        checker = Checker(path, folder, REPO_ROOT)
        assert checker.run() == 0
        profile = image.rx_profiles[0]
        depth = geometry.depths(profile)
        record = {"image": 0, "entry": image.entries[0], "start": 7000}
        echoes = checker.exact_delay(record, profile, profile.beams[0], depth, echoes=True)
        assert np.array_equal(echoes, geometry.delay(profile, away, profile.beams[0], depth, 16))

        # With exact_positions the image keeps the rule and the echoes the pitch
        spec["model"]["probe"]["exact_positions"] = True
        with open(path, "w") as handle:
            json.dump(spec, handle)
        case = load_case(path)
        assert case.images[0].positions_um[:16] == away
        assert case.stimulus.positions_um == [((e - 7.5) * 177, 0.0) for e in range(16)]

        # Ties go to even by default, and an unknown rule or explicit positions are refused
        del spec["model"]["probe"]["exact_positions"]
        spec["model"]["probe"]["position_rounding"] = "even"
        with open(path, "w") as handle:
            json.dump(spec, handle)
        assert load_case(path).stimulus.positions_um == linear_positions(16, 177)
        for probe in ({"position_rounding": "up"}, {"position_rounding": "away", "positions_um": away}):
            spec["model"]["probe"].update(probe)
            with open(path, "w") as handle:
                json.dump(spec, handle)
            try:
                load_case(path)
            except ValueError as error:
                assert "rounding" in str(error)
            else:
                raise AssertionError(f"probe {probe} must be refused")


def expected_lines(case, entry_index=0, start=7000):
    checker = Checker.__new__(Checker)
    checker.case = case
    checker.coefficients = load_coefficients(REPO_ROOT)
    checker.generators = {}
    image = case.images[0]
    receive = ReceiveInput(samples=case.stimulus.samples(), lock_index=5000, lock_afe=128,
                           firings=[Firing(1, start, 1, image)])
    entry = image.entries[entry_index]
    return checker.expected(receive, {"image": 0, "entry": entry, "start": start}), image.rx_profiles[entry.rx]


def test_case_sum_saturation_sets_flag():
    results, _ = expected_lines(load_case(os.path.join(CASES, "sum_saturation.json")))
    assert all(result.flags & 4 for result in results)


def test_case_iq_saturation_sets_flag():
    results, _ = expected_lines(load_case(os.path.join(CASES, "iq_saturation.json")))
    for result in results:
        assert result.iq_saturations > 0 and result.flags & 4
        assert result.beam_sum_saturations == 0 and result.rf_saturations == 0


def test_case_ring_limit_reaches_1023():
    results, profile = expected_lines(load_case(os.path.join(CASES, "ring_limit.json")))
    depth = np.arange(profile.start, profile.start + profile.count)
    image = load_case(os.path.join(CASES, "ring_limit.json")).images[0]
    _, _, weight, _, _ = DelayGenerator(image, profile, 2, 16, slots=2).taps()
    largest = 0
    for beam, result in enumerate(results):
        distance = profile.latency + depth[None, :] - (result.positions - 3)
        active = result.good & (weight[:, beam, :] != 0)
        largest = max(largest, int(distance[active].max()))
        assert distance.max() <= 1023
    assert largest == 1023
    assert all(result.flags == 0 for result in results)


def test_case_one_element_aperture():
    case = load_case(os.path.join(CASES, "one_element_depth0.json"))
    image = case.images[0]
    profile = image.rx_profiles[0]
    _, _, weight, _, _ = DelayGenerator(image, profile, 2, 16, slots=2).taps()
    for beam in range(2):
        assert ((weight[:, beam, :32] != 0).sum(axis=0) == 1).all()
        assert (weight[:, beam, 32:] != 0).sum(axis=0).max() > 1


def test_case_one_element_min_latency():
    case = load_case(os.path.join(CASES, "one_element_min_latency.json"))
    results, profile = expected_lines(case)
    assert profile.latency == 5 and case.images[1].rx_profiles[0].latency == 4
    assert case.expect_codes == [0, 10]
    # The window of depth 0 ends at sample N - 1 = 4, the newest the guard allows
    assert results[0].positions[5, 0] == profile.latency - 5
    assert results[0].good[5].all() and results[0].flags == 0
    assert np.abs(results[0].rf).max() > 100


def test_case_falling_delay_plane():
    case = load_case(os.path.join(CASES, "falling_delay_plane.json"))
    image = case.images[0]
    assert case.expect_codes == [0]
    waves = {image.tx_profiles[entry.tx].wave.kind for entry in image.entries}
    assert waves == {PLANE, DIVERGING}
    counts = {}
    for entry in image.entries:
        profile = image.rx_profiles[entry.rx]
        wave = image.tx_profiles[entry.tx].wave
        delay, _, weight, _, _ = DelayGenerator(image, profile, entry.beams, 16, slots=2, wave=wave).taps()
        depth = np.arange(profile.start, profile.start + profile.count)
        counts[entry.tx] = (int(falling_entries(delay, weight).sum()),
                            int(bad_active_taps(delay, weight, profile.latency, depth, fall=0).sum()),
                            int(bad_active_taps(delay, weight, profile.latency, depth).sum()))

    # Every wave has taps that fall and then enter, good under the rule and not good without the fall
    for falling, before, after in counts.values():
        assert falling > 0 and before > 0 and after == 0, counts

    # The model's lines carry no DELAY_RANGE
    for index, entry in enumerate(image.entries):
        results, _ = expected_lines(case, start=7000 + 768 * index, entry_index=index)
        assert all(not result.flags & 2 and result.delay_range_taps == 0 for result in results)


def test_sticky_and_falling_delay_checks():
    from types import SimpleNamespace
    checker = Checker.__new__(Checker)
    checker.case = load_case(os.path.join(CASES, "falling_delay_plane.json"))
    flagged = {3: [SimpleNamespace(flags=2)]}
    clean = {3: [SimpleNamespace(flags=0)]}
    for counters, results, errors in (({"sticky": 0}, clean, 0), ({"sticky": 1}, clean, 1),
                                      ({}, clean, 1), ({"sticky": 0}, flagged, 1)):
        checker.errors = []
        checker.check_sticky(counters, results)
        assert len(checker.errors) == errors, (counters, checker.errors)

    # Without forbid_flags a missing value is not checked, a flagged line still needs the bit
    checker.case = load_case(os.path.join(CASES, "linear16.json"))
    checker.errors = []
    checker.check_sticky({}, flagged)
    checker.check_sticky({"sticky": 1}, flagged)
    assert not checker.errors
    checker.check_sticky({"sticky": 0}, flagged)
    assert len(checker.errors) == 1

    # The falling-delay count passes on its own case and fails on a focused one
    checker = Checker.__new__(Checker)
    checker.generators = {}
    checker.case = load_case(os.path.join(CASES, "falling_delay_plane.json"))
    checker.errors = []
    checker.check_falling_delay()
    assert not checker.errors
    checker.case = load_case(os.path.join(CASES, "linear16.json"))
    checker.case.model["falling_delay"] = {"min_taps": 1}
    checker.generators = {}
    checker.errors = []
    checker.check_falling_delay()
    assert len(checker.errors) == 3, checker.errors


def test_ring_bounds_fixed_point():
    assert direction(0) == (0, 1 << 20)
    sine, cosine = direction(8192)
    assert abs(sine - 2 ** 19.5) <= 1 and abs(cosine - 2 ** 19.5) <= 1
    case = load_case(os.path.join(CASES, "ring_limit.json"))
    for image, code in zip(case.images, case.expect_codes):
        profile = image.rx_profiles[0]
        beams = max(entry.beams for entry in image.entries)
        assert ring_range_fails(image.positions_um, profile, beams, 16) == (code == 10)
    image = case.images[0]
    profile = image.rx_profiles[0]
    smallest, largest = latency_window(image.positions_um, profile, 2, 16)
    for latency, fails in ((smallest - 1, True), (smallest, False), (largest, False), (largest + 1, True)):
        assert ring_range_fails(image.positions_um, profile, 2, 16, latency) == fails


# Validator rules of groups and waves
def group_image(entries, count=256, build=REDUCED):
    image = Image(build=build, element_map=list(range(build.channels)), mask=list(range(build.channels)),
                  positions_um=linear_positions(build.channels, 300), window=hann_window())
    profile = RxProfile(speed=1540 * 32, fnumber=16, start=100, count=count, beams=[Beam()] * 4,
                        aperture=list(range(build.channels)))
    profile.latency = 40
    image.rx_profiles = [profile, RxProfile(**{**profile.__dict__, "beams": [Beam()] * 4})]
    image.tx_profiles = [TxProfile(enable=[0]), TxProfile(enable=[1])]
    image.entries = entries
    return image


def group_list(positions, rx=None, line=None, beams=None):
    entries = []
    for index, position in enumerate(positions):
        entries.append(Entry(tx=index % 2, rx=(rx or {}).get(index, 0), line=(line or {}).get(index, 5),
                             pri=4096, beams=(beams or {}).get(index, 1), position=position))
    return entries


def test_group_rules():
    from .szb_group_rules import group_faults
    S, F, M, L = 0, FIRST, MIDDLE, LAST
    good = [[S], [F, L], [S, F, M, M, L, S, F, L], [F] + [M] * 14 + [L]]
    for positions in good:
        assert group_faults(group_image(group_list(positions)), REDUCED) == [], positions
    bad = [[M, S], [L, F, L], [S, F, S, L], [F, F, L], [F, M], [S, F], [F] + [M] * 15 + [L],
           [S, M, F, L]]
    for positions in bad:
        assert group_faults(group_image(group_list(positions)), REDUCED), positions
    assert group_faults(group_image(group_list([F, M, L], rx={1: 1})), REDUCED)
    assert group_faults(group_image(group_list([F, M, L], line={2: 6})), REDUCED)
    assert group_faults(group_image(group_list([F, M, L], beams={2: 2})), REDUCED)
    assert group_faults(group_image(group_list([F, L]), count=4096), REDUCED) == []
    assert group_faults(group_image(group_list([F, L]), count=4097), REDUCED)
    assert group_faults(group_image(group_list([S]), count=4097), REDUCED) == []
    assert group_faults(group_image(group_list([F, L], line={0: 1, 1: 1}), count=4097, build=FULL),
                        FULL) == []


def test_wave_rules_and_codes():
    from .build_case import expected_code
    from .szb_group_rules import wave_faults
    build = REDUCED
    image = group_image(group_list([FIRST, LAST]))
    assert expected_code(image, build, 0) == 0
    image.rx_profiles[0].shift = 5
    assert expected_code(image, build, 0) == 5
    image.rx_profiles[0].shift = 4
    image.rx_profiles[1].shift = 7
    assert expected_code(image, build, 0) == 0

    # Angle, kind and the virtual-source bound
    image.tx_profiles[0].wave = Wave(kind=PLANE, angle=-8192)
    assert wave_faults(image, build) == []
    image.tx_profiles[0].wave = Wave(kind=PLANE, angle=8193)
    assert expected_code(image, build, 0) == 17
    image.tx_profiles[0].wave = Wave(kind=3)
    assert expected_code(image, build, 0) == 17
    image.tx_profiles[0].wave = Wave(kind=DIVERGING, source_um=(0, 0))
    assert wave_faults(image, build)
    bound = -(-4 * image.rx_profiles[0].speed // 17)
    image.tx_profiles[0].wave = Wave(kind=DIVERGING, source_um=(5000, -bound))
    assert wave_faults(image, build) == []
    image.tx_profiles[0].wave = Wave(kind=DIVERGING, source_um=(5000, -bound + 1))
    assert expected_code(image, build, 0) == 17

    # Only the beams below the count and only used profiles count
    image.rx_profiles[0].beams = [Beam(), Beam((0, -200), 0, 0)] + [Beam()] * 2
    image.tx_profiles[0].wave = Wave(kind=DIVERGING, source_um=(0, -bound))
    assert wave_faults(image, build) == []
    image.entries = group_list([FIRST, LAST], beams={0: 2, 1: 2})
    assert wave_faults(image, build)
    image.entries = [Entry(tx=1, rx=0, line=5, pri=4096, beams=2)]
    assert wave_faults(image, build) == []

    # BAD_GROUP only when every older check passes, and below BAD_WAVE
    image.entries = group_list([FIRST, MIDDLE])
    image.tx_profiles[0].wave = Wave(kind=3)
    assert expected_code(image, build, 0) == 16
    assert expected_code(image, build, 9) == 12


def test_duty_across_a_group_swap():
    from .szb_tx_model import Limits, duty_walk, validator_codes
    image = group_image(group_list([FIRST, LAST]))
    limits = Limits(burst_max=100, duty_max=0xFFFFFF)
    plain = duty_walk(image, limits, 50)
    grouped = duty_walk(image, limits, 50, group=True)
    assert grouped.swap - plain.swap == 30 * 100
    limits = Limits(burst_max=100, duty_max=plain.swap)
    assert 15 not in validator_codes(image, 16, limits, 50)
    assert 15 in validator_codes(image, 16, limits, 50, group=True)


def test_ring_bounds_with_waves():
    from .szb_group_rules import pair_ring_fails, wave_ring_values
    case = load_case(os.path.join(CASES, "ring_limit.json"))
    image = case.images[0]
    profile = image.rx_profiles[0]
    smallest, largest = latency_window(image.positions_um, profile, 2, 16)

    # Focused with t_w = 0 is the fixed-point evaluation
    for latency in (smallest - 1, smallest, largest, largest + 1):
        assert pair_ring_fails(image.positions_um, profile, 2, 16, Wave(), latency) == \
            ring_range_fails(image.positions_um, profile, 2, 16, latency)

    # The exact rule of a focused wave moves with t0 + t_w, and lies within the fixed-point window
    def exact_window(wave):
        values = wave_ring_values(image.positions_um, profile, 2, 16, wave, latency=0)
        low = max(newest for _, _, _, newest in values if newest is not None)
        high = min(1023 - oldest for _, _, oldest, _ in values)
        return low, high

    low, high = exact_window(Wave())
    assert smallest - 1.1 <= low <= smallest and largest <= high < largest + 1
    shifted_low, shifted_high = exact_window(Wave(t_w=512))
    assert abs(shifted_low - (low + 2)) < 1e-9 and abs(shifted_high - (high + 2)) < 1e-9

    # A plane wave at the beam angle has T = k o . n, constant in depth
    settings = profile.beams[0]
    plane = Wave(kind=PLANE, angle=settings.angle)
    values = wave_ring_values(image.positions_um, profile, 1, 16, plane, latency=0)
    focused = wave_ring_values(image.positions_um, profile, 1, 16, Wave(), latency=0)
    k = 1360.0 / profile.speed
    theta = settings.angle * math.pi / 32768
    constant = k * (settings.origin_um[0] * math.sin(theta) + settings.origin_um[1] * math.cos(theta))
    for (_, _, oldest, newest), (_, _, base_oldest, base_newest) in zip(values, focused):
        assert abs(oldest - (base_oldest - constant)) < 1e-6
        if newest is not None:
            assert abs(newest - (base_newest + constant)) < 1e-6

    # A steep plane wave lowers T at depth, so the oldest bound tightens
    tilted = Wave(kind=PLANE, angle=settings.angle + 8192 if settings.angle <= 0 else settings.angle - 8192)
    tilted_values = wave_ring_values(image.positions_um, profile, 1, 16, tilted, latency=0)
    alpha = tilted.angle * math.pi / 32768
    last = (profile.start + profile.count - 1) / 2
    term = (k * (settings.origin_um[0] * math.sin(alpha) + settings.origin_um[1] * math.cos(alpha))
            + last * math.cos(theta - alpha) - last)
    assert term < -0.29 * last + 1
    for (_, _, oldest, _), (_, _, base_oldest, _) in zip(tilted_values, focused):
        assert abs(oldest - (base_oldest - term)) < 1e-6


def test_transmit_additions_against_float():
    from .szb_group_rules import exact_pair_ring_fails, pair_ring_fails, transmit_offsets
    from .szb_ring_bounds import transmit_additions
    worst = 0.0
    for speed in (1400, 1540, 1650):
        profile = RxProfile(speed=speed * 32, fnumber=16, start=37, count=3000,
                            beams=[Beam((0, 0), 8192, 0), Beam((-6000, 0), -8192, 0), Beam((2500, 0), 1000, 0),
                                   Beam((9000, 0), -3000, 0)])
        bound = -(-4 * profile.speed // 17)
        waves = [Wave(kind=PLANE, angle=angle, t_w=t_w) for angle in (-8192, -2000, 0, 5000, 8192)
                 for t_w in (0, -3000, 777)]
        waves += [Wave(kind=DIVERGING, source_um=(x_v, -bound - extra), t_w=t_w)
                  for x_v in (-9000, 0, 4000) for extra in (0, 20000) for t_w in (0, 1234)]
        for settings in profile.beams:
            for wave in waves:
                older, newer = transmit_additions(profile, settings, wave)
                first, last = transmit_offsets(profile, settings, wave)
                exact_older = 256 * (-wave.t_w / 256 - last)
                exact_newer = 256 * (wave.t_w / 256 + first)
                assert 0 <= older - exact_older <= 16, (speed, settings, wave, older, exact_older)
                assert 0 <= newer - exact_newer <= 16, (speed, settings, wave, newer, exact_newer)
                worst = max(worst, abs(older - 8 - exact_older), abs(newer - 8 - exact_newer))
            assert transmit_additions(profile, settings, Wave(t_w=-99)) == (99, -99)
            assert transmit_additions(profile, settings, Wave(kind=3, angle=9000, t_w=5)) == (-5, 5)
    print(f"transmit additions less their margin: within {worst:.2f}/256 sample of float64")
    assert worst <= 8

    # The fixed-point pair bound never passes what the exact rule rejects
    case = load_case(os.path.join(CASES, "ring_limit.json"))
    image = case.images[0]
    profile = image.rx_profiles[0]
    for wave in (Wave(kind=PLANE, angle=3000, t_w=-500), Wave(kind=DIVERGING, source_um=(0, -20000))):
        verdicts = []
        for latency in range(0, 1100, 7):
            fixed = pair_ring_fails(image.positions_um, profile, 2, 16, wave, latency)
            exact = exact_pair_ring_fails(image.positions_um, profile, 2, 16, wave, latency)
            assert fixed or not exact, latency
            verdicts.append(fixed)
        assert not all(verdicts) and any(verdicts)


# Compounding
def test_compound_samples_rounding_and_saturation():
    from .szb_cmp_model import compound_samples
    lines = [np.array([1, -1, 3, 32767, -32768, 5]), np.array([0, 0, 0, 32767, -32768, -6])]
    data, clipped = compound_samples(lines, 1)
    # (1 + 1) >> 1, (-1 + 1) >> 1, (3 + 1) >> 1, 65534 + 1 >> 1, -65536 + 1 >> 1, (-1 + 1) >> 1
    assert data.tolist() == [1, 0, 2, 32767, -32768, 0]
    assert not clipped.any()
    data, clipped = compound_samples(lines, 0)
    assert data.tolist() == [1, -1, 3, 32767, -32768, -1]
    assert clipped.tolist() == [False, False, False, True, True, False]
    sixteen = [np.array([32767, -32768, -3, 20000])] * 16
    data, clipped = compound_samples(sixteen, 4)
    assert data.tolist() == [32767, -32768, -3, 20000]
    data, clipped = compound_samples(sixteen[:3], 2)
    assert data.tolist() == [24575, -24576, -2, 15000]
    assert not clipped.any()
    # Half up: -5 / 2 = -2.5 rounds to -2, 5 / 2 rounds to 3
    data, _ = compound_samples([np.array([-5, 5])], 1)
    assert data.tolist() == [-2, 3]
    # IQ: a pair with one clipped half counts once
    data, clipped = compound_samples([np.array([30000, 1, 2, 3]), np.array([30000, 40000 - 32768, 2, 3])], 0,
                                     iq=True)
    assert data.tolist() == [32767, 7233, 4, 6] and clipped.tolist() == [True, False]


def test_compounder_lines_and_counters():
    from .szb_cmp_model import FLAG_CMP_SAT, Compounder
    cmp = Compounder()
    ones = np.ones(4, dtype=np.int64)
    assert cmp.line(0, 0, 2, ones * 7, 1, tag="a").group_size == 1
    assert cmp.line(0, FIRST, 1, ones * 32000, 2, tag="b") is None
    assert cmp.line(1, FIRST, 1, ones * 5, 0, tag="b1") is None
    assert cmp.line(0, MIDDLE, 1, np.array([32000, -32768, 0, 0]), 4, tag="c") is None
    assert cmp.line(1, MIDDLE, 1, ones * 5, 0, tag="c1") is None
    out = cmp.line(0, LAST, 1, np.array([32767, -32768, -32768, 1]), 0, tag="d")
    assert out.group_size == 3 and out.tag == "d" and out.members == ["b", "c", "d"]
    # (96767 + 1) >> 1, (-33536 + 1) >> 1, (-768 + 1) >> 1, (32001 + 1) >> 1
    assert out.data.tolist() == [32767, -16768, -384, 16001] and out.saturated == 1
    assert out.flags == 2 | 4 | FLAG_CMP_SAT
    assert cmp.cmp_sat_count == 1
    assert cmp.open_beams == [1]
    assert cmp.cut("swap") == [1] and cmp.drop_compound == 1
    assert cmp.line(1, LAST, 1, ones, 0) is None and cmp.drop_compound == 2
    assert cmp.line(1, MIDDLE, 1, ones, 0) is None and cmp.drop_compound == 3
    assert cmp.line(1, FIRST, 0, ones, 0) is None
    assert cmp.line(1, FIRST, 0, ones, 0) is None and cmp.drop_compound == 4
    assert cmp.line(1, 0, 0, ones, 0).group_size == 1 and cmp.drop_compound == 5
    cmp.reset()
    assert cmp.drop_compound == 0 and cmp.cmp_sat_count == 0 and cmp.open_beams == []


def test_group_plan():
    from .szb_cmp_model import plan_groups
    S, F, M, L = 0, FIRST, MIDDLE, LAST
    played = [(1, S, 2), (2, F, 2), (3, M, 2), (4, L, 2), (5, F, 2), (6, M, 2),
              # swap after firing 6: entry 0 of the new list
              (7, F, 2), (8, L, 2), (9, S, 1), (10, F, 1)]
    plan = plan_groups(played)
    assert [unit.numbers for unit in plan.published] == [[1], [2, 3, 4], [7, 8], [9]]
    assert [unit.numbers for unit in plan.cut] == [[5, 6]]
    assert plan.drop_compound == 2 and plan.open.numbers == [10]
    plan = plan_groups(played, stopped=True)
    assert plan.drop_compound == 3 and plan.open is None
    plan = plan_groups([(3, M, 2), (4, L, 2), (5, S, 2)])
    assert plan.drop_compound == 4 and [unit.numbers for unit in plan.published] == [[5]]


def test_compound_delay_and_sum():
    def signal(element, time):
        return np.cos(0.1 * time) * (element + 1)

    weights = np.full((2, 3), 65536)
    delays = np.array([[0.0, 1.0, 2.0], [0.5, 1.5, 2.5]])
    single = geometry.delay_and_sum(signal, weights, delays, 10)
    members = [(weights, delays, 10), (weights, delays + 3.0, 20)]
    other = geometry.delay_and_sum(signal, weights, delays + 3.0, 20)
    assert np.allclose(geometry.compound_delay_and_sum(signal, members, 2), (single + other) / 4)


# Compound cases
def compound_case(plane_angle=6.0):
    return {
        "name": "compound_selftest", "build": "reduced",
        "model": {
            "probe": {"elements": 16, "pitch_um": 300, "probe_id": 1, "map": "lanes"},
            "images": [{
                "tag": 1, "group": True,
                "tx_profiles": [
                    {"segments": [[20, 1], [20, 2]]},
                    {"wave": {"kind": "plane", "angle_deg": -plane_angle}, "delays": "wave"},
                    {"wave": {"kind": "plane", "angle_deg": plane_angle}, "delays": "wave",
                     "segments": [[10, 0], [20, 1], [20, 2]]},
                    {"wave": {"kind": "diverging", "source_um": [0, -15000]}, "delays": "wave"}],
                "rx_profiles": [
                    {"speed": 1540, "start": 37, "count": 400, "shift": 2,
                     "beams": [{"origin_um": [0, 0]}, {"origin_um": [-600, 0]}]},
                    {"speed": 1540, "start": 37, "count": 400, "shift": 2,
                     "beams": [{"origin_um": [600, 0]}, {"origin_um": [1200, 0]}]},
                    {"speed": 1540, "start": 37, "count": 300}],
                "list": [{"compound": {"tx": [1, 2, 3], "rx": [0, 1], "beams": 2}},
                         {"tx": 0, "rx": 2, "line": 9, "repeat": 2}]}],
            "stimulus": {"period": 1024, "targets": [[0, 8000]]}},
        "tb": {"lines": 8}}


def test_compound_case_build():
    from .build_case import describe, wave_travel
    from .szb_group_rules import pair_ring_fails
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "case.json")
        with open(path, "w") as handle:
            json.dump(compound_case(), handle)
        case = load_case(path)
        image = case.images[0]
        assert [(e.tx, e.rx, e.line, e.position, e.beams) for e in image.entries] == [
            (1, 0, 0, FIRST, 2), (2, 0, 0, MIDDLE, 2), (3, 0, 0, LAST, 2),
            (1, 1, 1, FIRST, 2), (2, 1, 1, MIDDLE, 2), (3, 1, 1, LAST, 2),
            (0, 2, 9, 0, 1), (0, 2, 9, 0, 1)]
        assert image.rx_profiles[0].shift == 2 and image.rx_profiles[2].shift == 0
        assert all(describe(case))

        # Element delays launch each wave, and t_w puts it on the origin
        k = 42.5e6 / 1540.0
        for tx, lead in ((1, 0), (2, 10), (3, 0)):
            profile = image.tx_profiles[tx]
            travel = wave_travel(profile.wave, image.positions_um[:16], 1540 * 32)
            assert [profile.delays[e] for e in range(16)] == [int(round(10 * (t - travel.min())))
                                                             for t in travel]
            assert abs(profile.wave.t_w / 256 - ((8 + lead) / 10 - travel.min())) <= 1 / 512
        plane = image.tx_profiles[2].wave
        pitch = 300e-6 * math.sin(6 * math.pi / 180) * k
        assert abs(image.tx_profiles[2].delays[1] - image.tx_profiles[2].delays[0] - 10 * pitch) <= 1
        assert plane.kind == PLANE and plane.angle == round(6 / 360 * 65536)

        # Each pair meets its ring bounds with the latency the builder chose
        for tx in (1, 2, 3):
            for rx in (0, 1):
                assert not pair_ring_fails(image.positions_um, image.rx_profiles[rx], 2, 16,
                                           image.tx_profiles[tx].wave)

        # GROUP bit and the wave table of the AFE model
        plusargs = write_case(case, folder)
        assert "+group0=1" in plusargs
        with open(os.path.join(folder, "afe_geometry.txt")) as handle:
            waves = [line.split() for line in handle if line.startswith("wave ")]
        assert [int(fields[1]) for fields in waves] == [0, 1, 2, 3]
        assert [int(fields[2]) for fields in waves] == [0, 1, 1, 2]
        # The first pulse comes TxLatency after 10 T_k, plus the 10-cycle lead of profile 2
        focused = waves[0]
        assert [int(fields[7]) for fields in waves] == [8, 8, 18, 8]
        assert int(focused[8]) == 16 and all(focused[10::2][i] == "0" for i in range(16))
        for fields in waves[1:]:
            count = int(fields[8])
            offsets = [int(value) for value in fields[10::2]]
            assert len(offsets) == count and min(offsets) == 0 and max(offsets) < 20


def test_compound_case_refuses_lookalike_waves():
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "case.json")
        with open(path, "w") as handle:
            json.dump(compound_case(plane_angle=0.0), handle)
        try:
            load_case(path)
        except ValueError as error:
            assert "pulses like" in str(error)
        else:
            raise AssertionError("a plane wave at 0 degrees pulses like the focused profile")


def test_stimulus_follows_each_transmit_wave():
    from .szb_stimulus import WaveEntry
    k = 42.5e6 / 1540.0
    positions = [(300 * e - 2250, 0) for e in range(16)]
    stimulus = Stimulus(channels=16, length=4096, period=2048, frequency=0.25, amplitude=1000.0,
                        speed=1540.0, targets=[(1000, 10000)], element_map=list(range(16)),
                        positions_um=positions)
    plane = Wave(kind=PLANE, angle=1000, t_w=-300)
    diverging = Wave(kind=DIVERGING, source_um=(2000, -12000), t_w=50)
    stimulus.waves = [WaveEntry(1, plane, {0: 0}), WaveEntry(2, diverging, {0: 1})]
    alpha = 1000 * 2 * math.pi / 65536
    receive = math.hypot(1000e-6 - positions[3][0] * 1e-6, 10e-3)
    expected = k * (1e-3 * math.sin(alpha) + 10e-3 * math.cos(alpha)) - 300 / 256 + k * receive
    assert abs(stimulus.arrivals(plane)[3, 0] - expected) < 1e-9
    expected = k * (math.hypot(-1e-3, 22e-3) - math.hypot(2e-3, -12e-3)) + 50 / 256 + k * receive
    assert abs(stimulus.arrivals(diverging)[3, 0] - expected) < 1e-9
    assert abs(stimulus.arrivals(Wave(t_w=256))[3, 0] - stimulus.arrivals()[3, 0] - 1) < 1e-12

    # Three transmits with their own waves, the last one unidentified
    stimulus.origins = [(100.0, 104), (1100.0, 1104), (2100.0, 2104)]
    stimulus.fire_waves = [1, 2, -1]
    for index, ident in enumerate((1, 2, -1)):
        arrival = stimulus.wave_arrivals(ident)[3, 0]
        peak = 100.0 + 1000.0 * index + arrival
        value = stimulus.element_signal(3, np.array([peak]))[0]
        assert abs(value - 1000.0) < 1e-6, (ident, value)
    assert stimulus.element_signal(3, np.array([50.0]))[0] == 0.0


def test_cases_build():
    for name in sorted(os.listdir(CASES)):
        if name.endswith(".json"):
            case = load_case(os.path.join(CASES, name))
            assert case.words, name


def main():
    tests = [(name, value) for name, value in sorted(globals().items())
             if name.startswith("test_") and callable(value)]
    passed = failed = 0
    for name, function in tests:
        print(f"test_model: running {name}")
        try:
            function()
            passed += 1
        except Exception as error:
            failed += 1
            print(f"test_model: FAIL {name}: {type(error).__name__}: {error}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
