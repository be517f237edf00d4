# Reference model self-tests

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
from .build_case import load_case, write_case
from .szb_check import Checker
from .szb_dgen_model import DelayGenerator, cordic, isqrt, speed_scale
from .szb_image import (FULL, REDUCED, Beam, Entry, Image, RxProfile, TxProfile, crc32_words,
                        decode_image, encode_image, hann_window, linear_positions, read_list_hex,
                        write_list_hex)
from .szb_rx_model import (Firing, ReceiveInput, dc_remove, effective_positions, fine_delay,
                           gain_at, interpolator_bias, load_coefficients, parse_coefficients)
from .szb_stimulus import Stimulus, read_stim_hex, write_stim_hex

REPO_ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(REPO_ROOT, "dv", "tests", "cases")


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
        recombined = delay[:, beam, :] * 16 + phase[:, beam, :]
        assert (recombined == (fine[:, beam, :] + 8) >> 4).all()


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
def test_fine_delay_hand_computed():
    table = load_coefficients(REPO_ROOT)
    window = np.array([100, 200, 300, 400])
    # Phase 0 passes sample q through
    value, _ = fine_delay(table, window, np.array(0), np.array(65535))
    assert int(value) == (200 * 65535 + 32768) >> 16 == 200
    # Phase 8 with the listed row: -1802, 9774, 9774, -1802
    assert [int(v) for v in table[8]] == [-1802, 9774, 9774, -1802]
    acc = -1802 * 100 + 9774 * 200 + 9774 * 300 - 1802 * 400
    y = (acc + 8192) >> 14
    assert y == 243
    value, _ = fine_delay(table, window, np.array(8), np.array(40000))
    assert int(value) == (243 * 40000 + 32768) >> 16 == 148
    # Negative values round toward minus infinity after the offset
    value, _ = fine_delay(table, -window, np.array(8), np.array(65535))
    assert int(value) == ((-243) * 65535 + 32768) >> 16 == -243
    value, _ = fine_delay(table, np.array([0, -1, 0, 0]), np.array(1), np.array(65535))
    assert int(value) == -1


def test_interpolator_bias():
    table = load_coefficients(REPO_ROOT)
    ideal = np.zeros((16, 4))
    ideal[:, 1] = 16384
    direct = 20 * math.log10(abs(table.sum(axis=1).mean() / 16384 - 1))
    assert abs(interpolator_bias(table, 0.0) - direct) < 1e-9
    assert interpolator_bias(table, 0.25) < interpolator_bias(table, 0.3)
    assert abs(interpolator_bias(ideal, 0.25) - 20 * math.log10(abs(np.mean(
        np.exp(2j * math.pi * 0.25 * np.arange(16) / 16)) - 1))) < 1e-9


def test_coefficient_parser_rejects_incomplete_table():
    text = "* - 0\n  - 1\n  - 2\n  - 3\n  - 4\n"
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
    assert q[0, 0].tolist() == [5, 5, 7, 9, 9]
    assert good[0, 0].tolist() == [True, True, False, False, False]
    # Ring limits: lo = L + m - 1022, hi = L + m - 3
    delays = np.array([[[-100, 0, 10]]])
    q, good = effective_positions(delays, 1022, np.arange(3))
    assert q[0, 0].tolist() == [0, 1, 3]
    assert good[0, 0].tolist() == [False, False, False]
    q, good = effective_positions(np.array([[[0, 1]]]), 1022, np.arange(2))
    assert good[0, 0].tolist() == [True, True]


def test_lane_drop_reading():
    checker = Checker.__new__(Checker)
    checker.case = load_case(os.path.join(CASES, "lane_drop.json"))
    zeroed, shifted = checker.lane_faults()
    assert shifted == [(1, 1750, 1790)] and zeroed == [(1, 1791, 1791)]

    # Samples of lane 1 run one ahead, then read zero with the error bit
    samples = np.arange(4096 * 16, dtype=np.int64).reshape(4096, 16) % 8000
    image = Image(build=REDUCED, element_map=list(range(16)), mask=list(range(16)))
    receive = ReceiveInput(samples=samples, lock_index=10, lock_afe=0, zeroed=zeroed, shifted=shifted,
                           firings=[Firing(1, 0, 1, image)])
    values = receive.elements(1749 + 10, 1792 + 10 + 64, 16)
    assert values[8, 0] == samples[1749, 8] and values[8, 1] == samples[1751, 8]
    assert values[0, 1] == samples[1750, 0]
    assert values[8, 1790 - 1749] == samples[1791, 8] and values[8, 1791 - 1749] == 0
    assert values[8, 1792 - 1749] == samples[1792, 8]
    assert receive.error(np.array([1790, 1791, 1792]) + 10).tolist() == [False, True, False]


def test_gain_interpolation():
    gain = [4096 + 256 * i for i in range(64)]
    assert gain_at(gain, np.array([0, 128, 256, 16383])).tolist() == [4096, 4224, 4352, 4096 + 256 * 63]
    falling = [8192 - 100 * i for i in range(64)]
    assert int(gain_at(falling, np.array(1))) == 8192 + ((-100 * 1) >> 8)


# Checker against a run written by the model itself
def model_run(case, out_dir, lock_index=5000, lock_afe=128, first_start=7000, corrupt=None,
              swap_after=None, firings_total=None):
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
            rf = result.rf.copy()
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
            w6 = entry.line | beam << 16 | bank << 18 | entry.rx << 20
            w7 = profile.count | flags << 16 | 1 << 31
            words = [0x1000 * descriptor, 0, len(padded) * 2, 0, number, start, w6, w7]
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


def test_case_ring_limit_reaches_1023():
    results, profile = expected_lines(load_case(os.path.join(CASES, "ring_limit.json")))
    depth = np.arange(profile.start, profile.start + profile.count)
    largest = max(int((profile.latency + depth[None, :] - (result.positions - 1)).max())
                  for result in results)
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
