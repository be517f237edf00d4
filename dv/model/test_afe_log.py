# AFE log and echo generator self-tests

import os
import sys
import tempfile

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from .szb_afe_log import AGREEMENT_LSB, afe_samples, read_afe_log, sample_value
from .szb_image import DIVERGING, PLANE, Wave
from .szb_stimulus import Stimulus, WaveEntry, write_geometry

BASE = 9
FIRES = [(1009, 104), (6009, 604)]
# Block cycle 0 at cycle 10 and AFE sample 0 at index 4, so the first pulses
# 8 cycles after 10 T_k give T_k = 99 and 599, at AFE samples 95 and 595
READY = 10
INDEX = (4, 0)
FRAMES = [99, 599]
REFERENCES = [(95.0, 104), (595.0, 604)]


def stimulus():
    return Stimulus(channels=16, length=1024, period=256, frequency=0.25, amplitude=1500.0,
                    targets=[(0, 3000), (600, 5000, 0.5)], element_map=list(range(16)),
                    positions_um=[(300 * e - 2250, 0) for e in range(16)], dc={3: 400},
                    full_scale=[(5, 700, 8191)])


def write_log(path, source, last=1000, change=None, end=True, waves=None, frames=None):
    """A log as the AFE model writes it, from the Python generator itself."""
    lines = [f"BASE {BASE}", f"READY {READY}", f"INDEX {INDEX[0]} {INDEX[1]}"]
    lines += [f"FIRE {cycle} {first}" for cycle, first in FIRES]
    for (cycle, _), ident in zip(FIRES, waves or []):
        if ident is not None:
            lines.append(f"WAVE {cycle} {ident}")
    for (cycle, _), frame, (reference, _) in zip(FIRES, frames or FRAMES, REFERENCES):
        lines.append(f"REF {cycle} {frame} {int(reference) + frame - FRAMES[FIRES.index((cycle, _))]}")
    columns = [source.quantized(channel, np.arange(last)) for channel in range(16)]
    for sample in range(last):
        for lane in range(2):
            words = [int(columns[8 * lane + word][sample]) & 0xFFFF for word in range(8)]
            if change is not None and change[:2] == (lane, sample):
                words[change[2]] = (words[change[2]] + change[3]) & 0xFFFF
            lines.append(f"G {lane} {sample} " + " ".join(f"{word:04x}" for word in words))
    if end:
        lines.append("END")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


class Case:
    class Build:
        channels = 16

    def __init__(self):
        self.build = Case.Build()
        self.stimulus = stimulus()


def test_words_are_14_bit_samples():
    words = np.array([0x0001, 0xFFFE, 0x3FFF, 0x2000, 0x8001, 0x1FFF])
    assert list(sample_value(words)) == [1, -2, -1, -8192, 1, 8191]


def test_transmits_own_their_samples():
    source = stimulus()
    source.origins = list(REFERENCES)
    times = np.arange(1000)
    values = source.quantized(0, times)
    assert (values[:104] == 0).all()
    assert (source.quantized(3, times[:104]) == 400).all()
    assert source.quantized(5, [700])[0] == 8191
    assert np.abs(values[104:604]).max() > 1000
    origin = source.firing_origin(np.array([103.0, 104.0, 603.9, 604.0]))
    assert np.isnan(origin[0]) and origin[1] == 95.0 and origin[2] == 95.0 and origin[3] == 595.0


def test_echo_reaches_the_index_of_its_delay():
    # A target on the axis of an element at x = 0 peaks at T_k + t0 + 2 k R on the indices
    source = Stimulus(channels=1, length=2048, period=2048, frequency=0.25, amplitude=1000.0,
                      targets=[(0, 5000)], element_map=[0], positions_um=[(0, 0)], t0=3.0)
    source.origins = [(REFERENCES[0][0], REFERENCES[0][1])]
    round_trip = 2 * 5000e-6 * 42.5e6 / 1540.0
    peak_index = FRAMES[0] + 3.0 + round_trip
    times = np.linspace(300, 500, 20001)
    values = source.element_signal(0, times)
    envelope_peak = times[np.argmax(np.abs(values))] + INDEX[0] - INDEX[1]
    assert abs(envelope_peak - peak_index) < 0.5 / source.frequency / 2


def test_phase_delays_the_echoes_of_a_run():
    # The echoes of each transmit come the phase later, as the geometry file tells the AFE model
    early = stimulus()
    late = stimulus()
    late.phase = 4.9
    early.origins = late.origins = list(REFERENCES)
    times = np.arange(110.0, 590.0, 0.25)
    assert np.allclose(late.element_signal(2, times + 4.9), early.element_signal(2, times))
    assert np.abs(late.element_signal(2, times) - early.element_signal(2, times)).max() > 100
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "afe_geometry.txt")
        write_geometry(path, late)
        with open(path) as handle:
            phases = [line.split()[1:] for line in handle if line.startswith("phase ")]
    assert phases == [["4.9"]]


def test_a_transmit_timed_otherwise_fails():
    with tempfile.TemporaryDirectory() as folder:
        source = stimulus()
        source.origins = list(REFERENCES)
        write_log(os.path.join(folder, "afe.txt"), source, frames=[FRAMES[0], FRAMES[1] + 1])
        errors = []
        afe_samples(Case(), folder, errors.append)
        assert any("timed differently" in error for error in errors), errors


def test_generators_agree_and_a_change_fails():
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "afe.txt")
        source = stimulus()
        source.origins = list(REFERENCES)
        write_log(path, source)
        log = read_afe_log(path)
        assert log.base == BASE and log.fires == FIRES and log.ended
        assert log.fire_states == [(READY, INDEX[0] - INDEX[1])] * 2
        errors = []
        samples = afe_samples(Case(), folder, errors.append)
        assert errors == [] and samples.shape == (1000, 16)
        assert (samples[:, 0] == source.quantized(0, np.arange(1000))).all()

        # A step of one LSB is within the bound, two are not
        write_log(path, source, change=(1, 500, 2, AGREEMENT_LSB))
        errors = []
        afe_samples(Case(), folder, errors.append)
        assert errors == []
        write_log(path, source, change=(1, 500, 2, AGREEMENT_LSB + 1))
        errors = []
        afe_samples(Case(), folder, errors.append)
        assert len(errors) == 1 and "channel 10 sample 500" in errors[0]

        # A log cut short fails
        write_log(path, source, end=False)
        errors = []
        afe_samples(Case(), folder, errors.append)
        assert any("END" in error for error in errors)


def wave_stimulus():
    source = stimulus()
    source.waves = [WaveEntry(3, Wave(kind=PLANE, angle=-2000, t_w=700), {0: 0, 1: 9}),
                    WaveEntry(260, Wave(kind=DIVERGING, source_um=(0, -9000), t_w=100), {5: 0})]
    return source


def test_transmits_take_their_logged_waves():
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "afe.txt")
        source = wave_stimulus()
        source.origins = list(REFERENCES)
        source.fire_waves = [260, 3]
        write_log(path, source, waves=[260, 3])
        assert read_afe_log(path).waves == [(FIRES[0][0], 260), (FIRES[1][0], 3)]
        case = Case()
        case.stimulus = wave_stimulus()
        errors = []
        samples = afe_samples(case, folder, errors.append)
        assert errors == [] and case.stimulus.fire_waves == [260, 3]
        assert (samples[:, 4] == source.quantized(4, np.arange(1000))).all()

        # The same samples read with the waves swapped differ
        case = Case()
        case.stimulus = wave_stimulus()
        write_log(path, source, waves=[3, 260])
        errors = []
        afe_samples(case, folder, errors.append)
        assert errors and "differ" in errors[0]

        # A transmit with no WAVE record, or matching no profile, fails
        for waves, text in (([260, None], "without a WAVE record"), ([260, -1], "match no transmit")):
            case = Case()
            case.stimulus = wave_stimulus()
            write_log(path, source, waves=waves)
            errors = []
            afe_samples(case, folder, errors.append)
            assert any(text in error for error in errors), (waves, errors)


def test_geometry_wave_lines():
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "afe_geometry.txt")
        write_geometry(path, wave_stimulus())
        with open(path) as handle:
            waves = [line.split() for line in handle if line.startswith("wave ")]
    assert waves[0][:3] == ["wave", "3", "1"] and waves[0][7:] == ["8", "2", "0", "0", "1", "9"]
    assert abs(float(waves[0][3]) + 2000 * 2 * np.pi / 65536) < 1e-12
    assert float(waves[0][6]) == 700 / 256
    assert waves[1][1:3] == ["260", "2"] and float(waves[1][5]) == -9000.0
    assert waves[1][7:] == ["8", "1", "5", "0"]


def test_geometry_file_lists_parameters_before_elements():
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, "afe_geometry.txt")
        write_geometry(path, stimulus())
        with open(path) as handle:
            keys = [line.split()[0] for line in handle]
    assert keys.index("target") < keys.index("element")
    assert keys.count("target") == 2 and keys.count("element") == 16
    assert keys[:9] == ["period", "frequency", "sigma", "amplitude", "speed", "origin", "t0", "launch",
                        "phase"]


if __name__ == "__main__":
    for name, test in list(globals().items()):
        if name.startswith("test_"):
            print(f"test_afe_log: {name}")
            test()
    print("test_afe_log: PASS")
