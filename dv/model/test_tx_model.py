# Transmit model self-tests

import os
import sys

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from .check_pulser import PulserChecker, write_effect
from .szb_image import REDUCED, Image, TxProfile
from .szb_tx_model import (CAUSE_BURST, CAUSE_CODE, CAUSE_DUTY, CAUSE_HV, CAUSE_WATCHDOG,
                           CLEAR_KEY, KICK_KEY, REG_TX_CLEAR, REG_TX_CTRL, REG_TX_KICK, Firing,
                           Limits, SafetyModel, Write, build_requests, played_segments,
                           pulse_cycles, restart_frames, transmit_end, waveform_length)

CHANNELS = 16
START = 300
BASE = 10 * START + 8


def image(mapping=None):
    return Image(build=REDUCED, element_map=list(mapping or range(CHANNELS)))


def profile(segments, enable=None, delays=None, hv=0):
    result = TxProfile()
    result.segments = list(segments)
    result.enable = list(range(CHANNELS)) if enable is None else list(enable)
    if delays is not None:
        result.delays = list(delays) + [0] * (128 - len(delays))
    result.hv_level = hv
    return result


def play(transmit, limits=None, writes=None, bank=None, end=None, firings=None):
    firings = firings or [Firing(1, START, bank or image(), transmit)]
    requests = build_requests(firings, CHANNELS)
    writes = [Write(10, REG_TX_CTRL, 1)] + list(writes or [])
    model = SafetyModel(CHANNELS, limits or Limits())
    return model.run(requests, writes, [], [firing.announce for firing in firings],
                     end or BASE + 20000)


def output(outcome, cycle):
    current = None
    for at, hv, codes in outcome.changes:
        if at > cycle:
            break
        current = (hv, codes)
    return current


# Waveform rules
def test_segments():
    transmit = profile([(20, 1), (3, 0), (9, 2), (0, 1), (50, 1)])
    assert played_segments(transmit) == [(20, 1), (8, 0), (9, 2)]
    assert waveform_length(transmit) == 37
    assert pulse_cycles(transmit) == 29
    assert waveform_length(profile([(8, 1)] * 64 + [(8, 2)])) == 512
    assert waveform_length(profile([(0, 1), (20, 1)])) == 0
    print("segments: played durations, short segments and the end marker")


def test_playback():
    delays = [0, 1, 16383] + [5 * e for e in range(3, CHANNELS)]
    mapping = [(e * 5) % CHANNELS for e in range(CHANNELS)]
    transmit = profile([(10, 1), (8, 0), (12, 2)], enable=[0, 1, 2, 7], delays=delays, hv=2)
    outcome = play(transmit, bank=image(mapping), end=BASE + 17000)
    for element, delay in zip((0, 1, 2, 7), (0, 1, 16383, 35)):
        channel = mapping[element]
        start = BASE + delay
        assert output(outcome, start - 1)[1][channel] == 0
        assert output(outcome, start)[1][channel] == 1
        assert output(outcome, start + 9)[1][channel] == 1
        assert output(outcome, start + 10)[1][channel] == 0
        assert output(outcome, start + 18)[1][channel] == 2
        assert output(outcome, start + 29)[1][channel] == 2
        assert output(outcome, start + 30)[1][channel] == 0
    silent = set(range(CHANNELS)) - {mapping[e] for e in (0, 1, 2, 7)}
    assert all(code == 0 for at, _, codes in outcome.changes for c, code in enumerate(codes) if c in silent)
    assert transmit_end(image(mapping), transmit, CHANNELS) == 16383 + 30
    assert output(outcome, 10 * START + 2)[0] == 0
    assert output(outcome, 10 * START + 3)[0] == 2
    assert output(outcome, BASE + 16383 + 30)[0] == 2
    assert output(outcome, BASE + 16383 + 31)[0] == 0
    assert not outcome.faults
    print("playback: delays 0, 1 and 16,383, element map, levels and HV window")


def hv_cycles(outcome):
    """Cycles in which hv_sel_o is nonzero, and its levels there."""
    cycles, levels, current, since = [], set(), 0, None
    for at, hv, _ in outcome.changes + [(outcome.changes[-1][0] + 1, 0, ())]:
        if current and since is not None:
            cycles.extend(range(since, at))
            levels.add(current)
        current, since = hv, at
    return cycles, levels


def test_hv_window_edges():
    # Active channels: from 10 T_k + 3 up to and including 10 T_k + TxLatency + E_k
    delays = [4 * e for e in range(CHANNELS)]
    transmit = profile([(16, 1), (8, 0), (8, 2)], enable=[0, 3, 9], delays=delays, hv=3)
    end = transmit_end(image(), transmit, CHANNELS)
    assert end == 36 + 32
    cycles, levels = hv_cycles(play(transmit))
    assert cycles == list(range(10 * START + 3, BASE + end + 1)) and levels == {3}

    # A waveform that ends in clamp still holds the level to its last cycle
    transmit = profile([(16, 1), (24, 0)], enable=[5], delays=delays, hv=1)
    cycles, _ = hv_cycles(play(transmit))
    assert cycles[0] == 10 * START + 3 and cycles[-1] == BASE + 20 + 40

    # No active channel: 10 T_k + 3 to 10 T_k + 8 with no pulse, with no enable or an empty waveform
    for silent in (profile([(16, 1)], enable=[], hv=2), profile([(0, 1), (16, 1)], hv=2)):
        outcome = play(silent)
        cycles, levels = hv_cycles(outcome)
        assert cycles == list(range(10 * START + 3, 10 * START + 9)) and levels == {2}
        assert all(not any(codes) for _, _, codes in outcome.changes)

    # The window of the earlier rule, one cycle early, fails the comparison at both edges
    transmit = profile([(16, 1), (8, 2)], enable=[2], delays=delays, hv=2)
    firings = [Firing(1, START, image(), transmit)]
    requests = build_requests(firings, CHANNELS)
    assert requests.hv_runs == [(10 * START + 3, BASE + 8 + 24 + 1, 2)]
    outcome = play(transmit)
    requests.hv_runs = [(start - 1, end - 1, level) for start, end, level in requests.hv_runs]
    earlier = SafetyModel(CHANNELS, Limits()).run(requests, [Write(10, REG_TX_CTRL, 1)], [],
                                                  [firing.announce for firing in firings], BASE + 1000)
    checker = PulserChecker.__new__(PulserChecker)
    checker.channels = CHANNELS
    mismatches, _ = checker.compare(outcome.changes, earlier.changes, 0, 0, BASE + 1000)
    assert [cycle for cycle, _, _ in mismatches] == [10 * START + 2, BASE + 8 + 24], mismatches
    mismatches, _ = checker.compare(outcome.changes, outcome.changes, 0, 0, BASE + 1000)
    assert not mismatches
    print("HV window: 10 T_k + 3 to 10 T_k + TxLatency + E_k, and 10 T_k + 3 to 10 T_k + 8 with no "
          "active channel; the earlier window fails the comparison")


def test_gate_closed_without_enable():
    transmit = profile([(20, 1)])
    firings = [Firing(1, START, image(), transmit)]
    requests = build_requests(firings, CHANNELS)
    outcome = SafetyModel(CHANNELS, Limits()).run(requests, [], [], [], BASE + 100)
    assert all(not hv and not any(codes) for _, hv, codes in outcome.changes)
    print("gate: no output without TX_CTRL.ENABLE")


def test_burst():
    transmit = profile([(20, 1), (20, 2)], delays=[0, 5] + [40] * (CHANNELS - 2))
    outcome = play(transmit, Limits(burst_max=30))
    fault = outcome.faults[0]
    assert fault.cycle == BASE + 30 and fault.causes == CAUSE_BURST and fault.channels == [0]
    assert output(outcome, BASE + 29)[1][:2] == (2, 2)
    assert output(outcome, BASE + 30) == (0, (0,) * CHANNELS)
    assert output(outcome, BASE + 200) == (0, (0,) * CHANNELS)
    assert outcome.latched and outcome.causes == CAUSE_BURST
    print("burst: every output clamps in the violating cycle and stays clamped")


def test_duty():
    limits = Limits(duty_block_log2=10, duty_blocks=2, duty_max=60)
    transmit = profile([(40, 1)], enable=[0])
    firings = [Firing(1, 320, image(), transmit), Firing(2, 520, image(), transmit)]
    outcome = play(transmit, limits, firings=firings, end=7000)

    # The first burst fills block 3 with 40 pulse cycles, so H is 40 in block 5
    first, second = 10 * 320 + 8, 10 * 520 + 8
    assert first >> 10 == 3 and (first + 39) >> 10 == 3 and second >> 10 == 5
    fault = outcome.faults[0]
    assert fault.causes == CAUSE_DUTY and fault.cycle == second + 20
    assert output(outcome, second + 19)[1][0] == 1 and output(outcome, second + 20)[1][0] == 0

    # The same bursts with the block after the history pass
    limits = Limits(duty_block_log2=10, duty_blocks=1, duty_max=60)
    assert not play(transmit, limits, firings=firings, end=7000).faults
    print(f"duty: the block bound trips after {fault.cycle - second} cycles of the second burst")


def test_watchdog_and_clear():
    limits = Limits(watchdog_timeout=1000)
    transmit = profile([(1500, 1)], enable=[3])
    writes = [Write(cycle, REG_TX_KICK, KICK_KEY) for cycle in range(500, BASE - 500, 800)]
    writes += [Write(BASE - 500, REG_TX_KICK, KICK_KEY),
              Write(BASE + 700, REG_TX_CLEAR, CLEAR_KEY),
              Write(BASE + 710, REG_TX_KICK, 0x1234),
              Write(BASE + 800, REG_TX_KICK, KICK_KEY),
              Write(BASE + 900, REG_TX_CLEAR, CLEAR_KEY),
              Write(BASE + 950, REG_TX_CTRL, 0)]
    outcome = play(transmit, limits, writes)

    # The last kick holds from BASE - 500 = E - 1, so the count of BASE + 500 is 1000
    fault = outcome.faults[0]
    assert fault.causes == CAUSE_WATCHDOG and fault.cycle == BASE + 501
    assert output(outcome, BASE + 500)[1][3] == 1
    assert output(outcome, BASE + 501)[1][3] == 0
    assert outcome.write_errors[-6:] == [0, 1, 1, 0, 0, 0]
    assert outcome.clears == [BASE + 899]
    assert output(outcome, BASE + 900)[1][3] == 0
    assert output(outcome, BASE + 901)[1][3] == 1
    assert output(outcome, BASE + 951)[1][3] == 0
    print("watchdog: trips at the timeout, clear refused while it persists, accepted after a kick")


def test_watchdog_kick_distance():
    # A kick logged at testbench cycle P ends its access in E = P - 1: the count
    # is 0 in E - 1 and reaches T in E - 1 + T, so WATCHDOG fails in E + T
    offset = 10
    for timeout in (1, 2, 37, 2048):
        limits = Limits(watchdog_timeout=timeout)
        for logged, transmit in ((BASE + offset + 100, profile([(2200, 1)], enable=[5])),
                                 (BASE + offset + 2400, profile([(20, 1)], enable=[5]))):
            kicks = [Write(write_effect(at, offset), REG_TX_KICK, KICK_KEY)
                     for at in range(logged % timeout or timeout, logged + 1, timeout)]
            outcome = play(transmit, limits, kicks)
            end = logged - 1 - offset
            faults = [fault for fault in outcome.faults if fault.cycle >= end]
            assert faults and faults[0].causes == CAUSE_WATCHDOG, (timeout, logged, outcome.faults)
            assert faults[0].cycle == end + timeout, (timeout, logged, faults[0].cycle, end)
            assert len(outcome.faults) == 1, (timeout, logged, outcome.faults)
            if end + timeout < BASE + 2200 and end + timeout >= BASE:
                assert output(outcome, end + timeout - 1)[1][5] == 1
                assert output(outcome, end + timeout)[1][5] == 0
    print("watchdog: a kick logged at cycle P trips WATCHDOG in P - 1 + watchdog_timeout, "
          "in a burst and in a quiet stretch")


def test_hv_and_code():
    outcome = play(profile([(20, 1)], hv=3), Limits(hv_max=2))
    assert outcome.faults[0].causes == CAUSE_HV and outcome.faults[0].cycle == 10 * START + 3
    assert all(not any(codes) and not hv for _, hv, codes in outcome.changes)
    outcome = play(profile([(20, 1), (20, 3)], enable=[2]))
    assert outcome.faults[0].causes == CAUSE_CODE and outcome.faults[0].cycle == BASE + 20
    assert output(outcome, BASE + 20)[1][2] == 0
    print("HV above its limit and code 11 fault with every output at clamp")


def test_checker_compare():
    transmit = profile([(20, 1), (20, 2)], delays=[3 * e for e in range(CHANNELS)])
    outcome = play(transmit)
    checker = PulserChecker.__new__(PulserChecker)
    checker.channels = CHANNELS
    offset = 12
    observed = [(cycle + offset, hv, codes) for cycle, hv, codes in outcome.changes]
    mismatches, total = checker.compare(outcome.changes, observed, offset, 0, BASE + 1000)
    assert not mismatches and total == len(outcome.changes)

    # A pulse one cycle late on one channel is caught
    late = list(observed)
    index = next(i for i, item in enumerate(late) if item[0] == BASE + 3 + offset)
    cycle, hv, codes = late[index]
    late[index] = (cycle + 1, hv, codes)
    mismatches, _ = checker.compare(outcome.changes, late, offset, 0, BASE + 1000)
    assert mismatches and mismatches[0][0] == BASE + 3

    # A clamp that comes late is measured as late
    latency, driving = checker.clamp_latency(observed, offset, BASE + 10)
    assert driving == 1 and latency == 75
    latency, driving = checker.clamp_latency(observed, offset, BASE + 86)
    assert latency == -1 and driving == 1
    print("checker: an exact trace passes, a moved edge fails, clamp latency is measured")


def test_restart_frames():
    # Blocks of 2**16 cycles and one history block: W = 131,072 cycles, 13,108 frames rounded up
    limits = Limits(duty_block_log2=0x10, duty_blocks=1)
    assert restart_frames(1000, 10_000, limits) == (14108, 14108)
    assert restart_frames(1000, 200_000, limits) == (14108, 20000)
    assert restart_frames(1000, 200_001, limits) == (14108, 20001)

    # The block length is clipped to 16 cycles, and no history block leaves W = 16
    limits = Limits(duty_block_log2=2, duty_blocks=0)
    assert restart_frames(50, 495, limits) == (52, 52)
    assert restart_frames(50, 521, limits) == (52, 53)
    print("RUN rule: the first boundary waits for the duty window after the stop, or the RUN")


class _Entry:
    def __init__(self, pri):
        self.pri = pri


def test_checker_restart():
    from .check_pulser import PulserChecker as Checker
    checker = Checker.__new__(Checker)
    checker.errors = []
    checker.settings = {"runs_after_stop": 1}
    checker.limits = Limits(duty_block_log2=0x10, duty_blocks=1)
    offset = 7
    # Firing 2 ends the run, and its next boundary at frame 1256 - 128 + 256 stops the sequencer
    records = {1: {"start": 1000, "entry": _Entry(256)}, 2: {"start": 1256, "entry": _Entry(256)}}
    run = Write(20_000 + offset + 1, 0x008, 1)
    for frame, errors in ((1384 + 13108, 0), (1384 + 13107, 1), (1384 + 13109, 1)):
        checker.errors = []
        records[3] = {"start": frame + 128, "entry": _Entry(256)}
        checker.check_restarts(records, [run], offset)
        assert len(checker.errors) == errors, (frame, checker.errors)

    # A RUN long after the stop starts at the first frame start after the write
    checker.errors = []
    late = Write(500_001 + offset + 1, 0x008, 1)
    records[3] = {"start": 50_001 + 128, "entry": _Entry(256)}
    checker.check_restarts(records, [late], offset)
    assert not checker.errors
    records[3] = {"start": 50_002 + 128, "entry": _Entry(256)}
    checker.check_restarts(records, [late], offset)
    assert len(checker.errors) == 1

    # A case that expects a RUN after a stop fails when none is checked
    checker.errors = []
    checker.check_restarts(records, [], offset)
    assert len(checker.errors) == 1
    print("checker: an early or late first boundary after RUN fails, and so does a missing RUN")


# Whole checker on a run written from the model
def write_run(folder, case, firings, offset, flags=0, move=0):
    from .build_case import load_case
    built = load_case(case)
    image = built.images[0]
    with open(os.path.join(folder, "lines.txt"), "w") as handle:
        handle.write("LOCK 4 0\nCOMMIT 1 0 1\n")
        for number, start in enumerate(firings, 1):
            entry = image.entries[(number - 1) % len(image.entries)]
            count = image.rx_profiles[entry.rx].count
            words = [0, 0, count * 2, 0, number, start, entry.line | 1 << 18 | entry.rx << 20,
                     count | (flags if number == len(firings) else 0) << 16 | 1 << 31]
            handle.write(f"LINE {number - 1} " + " ".join(f"{word:08x}" for word in words) + "\n")
            handle.write("DATA" + " 00000000" * (count // 2) + "\n")
        handle.write("END\n")
    transmit = [Firing(number, start, image, image.tx_profiles[image.entries[(number - 1)
                                                                  % len(image.entries)].tx])
                for number, start in enumerate(firings, 1)]
    requests = build_requests(transmit, CHANNELS)
    writes = [Write(100, REG_TX_CTRL, 1)]
    outcome = SafetyModel(CHANNELS, Limits()).run(requests, writes, [],
                                                  [firing.announce for firing in transmit],
                                                  firings[-1] * 10 + 5000)
    with open(os.path.join(folder, "pulser.txt"), "w") as handle:
        handle.write(f"P 0 0 {0:08x}\nRESET 8 1\nW {100 + offset} 00060 00000001 0\n")
        for index, (cycle, hv, codes) in enumerate(outcome.changes[1:]):
            vector = sum(code << (2 * channel) for channel, code in enumerate(codes))
            shift = move if index == 3 else 0
            handle.write(f"P {cycle + offset + shift} {hv:x} {vector:08x}\n")
        handle.write(f"END {firings[-1] * 10 + 5000 + offset}\n")


def test_checker_end_to_end(tmp_path=None):
    import json
    import tempfile
    folder = str(tmp_path) if tmp_path else tempfile.mkdtemp()
    case = os.path.join(folder, "case.json")
    spec = {"name": "synthetic", "build": "reduced",
            "model": {"probe": {"elements": 16, "probe_id": 1, "map": "lanes"},
                      "images": [{"tag": 1, "rx_profiles": [{"count": 64}],
                                  "tx_profiles": [{"delays": {"offset": 2, "step": 3},
                                                   "segments": [[20, 1], [8, 0], [20, 2]],
                                                   "hv": 1}],
                                  "list": [{"pri": 1024}]}]},
            "tb": {"tx_enable": 1}}
    with open(case, "w") as handle:
        json.dump(spec, handle)
    firings = [500, 1524, 2548]
    write_run(folder, case, firings, 11)
    assert PulserChecker(case, folder).run() == 0
    write_run(folder, case, firings, 11, move=1)
    assert PulserChecker(case, folder).run() == 1
    write_run(folder, case, firings, 11, flags=1 << 3)
    assert PulserChecker(case, folder).run() == 1
    write_run(folder, case, firings, 40)
    assert PulserChecker(case, folder).run() == 1
    print("checker: a model run passes, a moved edge, a stray TX_FAULT flag and a bad offset fail")


def test_live_duty_code(tmp_path=None):
    import json
    import tempfile
    from .szb_tx_model import Outcome
    folder = str(tmp_path) if tmp_path else tempfile.mkdtemp()
    case = os.path.join(folder, "case.json")
    bank = {"rx_profiles": [{"count": 64}],
            "tx_profiles": [{"segments": [[100, 1], [100, 2]], "hv": 1}],
            "list": [{"pri": 1024}]}
    spec = {"name": "live", "build": "reduced",
            "model": {"probe": {"elements": 16, "probe_id": 1, "map": "lanes"},
                      "images": [dict(bank, tag=1), dict(bank, tag=2, expect_code=15, duty_used="live")]},
            "tb": {"safe_burst_max": "3e8", "safe_duty_block_log2": "c", "safe_duty_blocks": "4",
                   "safe_duty_max": "1770"}}
    with open(case, "w") as handle:
        json.dump(spec, handle)

    # The swap bound is 5,200 with no estimate, so DUTY from an estimate of 801 on
    def verdict(estimates, result):
        checker = PulserChecker(case, folder)
        outcome = Outcome(estimates=dict(enumerate(estimates)))
        checker.check_live_codes([(1, {"tag": 2, "result": result}, 0, len(estimates) - 1)], outcome)
        return len(checker.errors)

    assert verdict([801, 950, 1200], 15) == 0
    assert verdict([801, 950, 1200], 0) == 1
    assert verdict([800, 950, 1200], 15) == 1
    assert verdict([0, 100, 800], 0) == 1
    print("checker: a live code from the model passes, a wrong code, an undecided span and a wrong case fail")


if __name__ == "__main__":
    for name, function in sorted(globals().items()):
        if name.startswith("test_") and callable(function):
            function()
    print("test_tx_model: PASS")
