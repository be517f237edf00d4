# Two-chip line checks against runs written by the model

import json
import os
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))

from dv.model.build_case import write_case  # noqa: E402
from dv.model.casc_case import split_case  # noqa: E402
from dv.model.check_casc import CascChecker, check_lockstep  # noqa: E402
from dv.model.szb_casc_model import FLAG_CASCADE_ERROR, FLAG_CASCADED, cascade_lines  # noqa: E402
from dv.model.szb_iqd_model import output_count  # noqa: E402
from dv.model.szb_rx_model import Firing, ReceiveInput, finish_lines  # noqa: E402

REPO_ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASE = os.path.join(REPO_ROOT, "dv", "tests", "cases", "casc_linear32.json")
LOCK_INDEX = 5000
LOCK_AFE = {"root": 128, "leaf": 131}
FIRST_START = 7000


def line_records(descriptor, number, start, entry, profile, beam, data, flags):
    padded = np.zeros(-(-len(data) // 8) * 8, dtype=np.int64)
    padded[:len(data)] = data
    halves = padded & 0xFFFF
    words_data = halves[0::2] | halves[1::2] << 16
    w6 = entry.line | beam << 16 | 1 << 18 | entry.rx << 20
    w7 = output_count(profile) | flags << 16 | 1 << 31
    words = [0x1000 * descriptor, 0, len(padded) * 2, 1, number, start, w6, w7]
    return [f"LINE {descriptor} " + " ".join(f"{w:08x}" for w in words),
            "DATA " + " ".join(f"{int(w):08x}" for w in words_data)]


def time_echoes(checker, plan):
    """Echoes of each firing from the AFE sample that carries its start frame, on both chips."""
    for case, chip in ((checker.case, "root"), (checker.leaf_case, "leaf")):
        origins = [(LOCK_AFE[chip] + start - LOCK_INDEX, LOCK_AFE[chip] + start - LOCK_INDEX + 4)
                   for _, start, _ in plan]
        case.stimulus.origins = origins


def plan_firings(case, firings=2):
    entries = case.images[0].entries
    plan = []
    start = FIRST_START
    for number in range(1, firings + 1):
        entry = entries[(number - 1) % len(entries)]
        plan.append((number, start, entry))
        start += entry.pri
    return plan


def write_run(out_dir, corrupt=None):
    """Both chips' logs as a pair that follows the specification would write them."""
    with open(CASE) as handle:
        spec = json.load(handle)
    cases, _, _ = split_case(spec, out_dir)
    for chip, (case, _) in cases.items():
        write_case(case, os.path.join(out_dir, chip))
    checker = CascChecker(os.path.join(out_dir, "root", "case.json"), os.path.join(out_dir, "root"),
                          os.path.join(out_dir, "leaf", "case.json"), os.path.join(out_dir, "leaf"), {})
    root, leaf = checker.case, checker.leaf_case
    plan = plan_firings(root)
    time_echoes(checker, plan)
    receive = ReceiveInput(samples=root.stimulus.samples(), lock_index=LOCK_INDEX, lock_afe=LOCK_AFE["root"],
                           firings=[Firing(n, s, 1, root.images[0]) for n, s, _ in plan])
    checker.leaf_sessions = [type("Session", (), {"lock_index": LOCK_INDEX, "lock_afe": LOCK_AFE["leaf"]})]
    checker.leaf_samples = leaf.stimulus.samples()
    checker.session_index = 0
    lines = [f"LOCK {LOCK_INDEX} {LOCK_AFE['root']}", f"COMMIT {root.tags[0]} 0 1"]
    descriptor = 0
    for number, start, entry in plan:
        profile = root.images[0].rx_profiles[entry.rx]
        results = checker.expected(receive, {"image": 0, "entry": entry, "start": start})
        root_tree, leaf_tree, _, beams = checker.trees[(0, start)]
        if corrupt == "root_alone":
            results = finish_lines(root_tree, profile, beams)
        if corrupt in ("missed", "missed_uncounted") and number == 2:
            missed = np.zeros(root_tree.sums.shape, dtype=bool)
            missed[1, 150:160] = True
            results = cascade_lines(root_tree, leaf_tree, profile, beams, missed)
        for beam, result in enumerate(results):
            data = result.data.copy()
            flags = result.flags
            if corrupt == "sample" and descriptor == 1:
                data[7] += 1
            if corrupt == "uncascaded":
                flags &= ~FLAG_CASCADED
            lines += line_records(descriptor, number, start, entry, profile, beam, data, flags)
            descriptor += 1
    lines += [f"COUNTERS nobuf=0 overflow=0 bresp=0 halted=0 size=0 published={descriptor}", "END"]
    with open(os.path.join(out_dir, "root", "lines.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(out_dir, "leaf", "lines.txt"), "w") as handle:
        handle.write(f"LOCK {LOCK_INDEX} {LOCK_AFE['leaf']}\nCOMMIT {leaf.tags[0]} 0 1\n"
                     "COUNTERS nobuf=0 overflow=0 bresp=0 halted=0 size=0 published=0\nEND\n")


def check(corrupt=None, policy=None):
    with tempfile.TemporaryDirectory() as out_dir:
        write_run(out_dir, corrupt)
        checker = CascChecker(os.path.join(out_dir, "root", "case.json"), os.path.join(out_dir, "root"),
                              os.path.join(out_dir, "leaf", "case.json"), os.path.join(out_dir, "leaf"),
                              policy or {})
        time_echoes(checker, plan_firings(checker.case))
        return checker.run(), checker


def test_ideal_run_passes():
    verdict, checker = check()
    assert verdict == 0, checker.errors
    assert checker.misses_seen == 0


def test_wrong_sample_fails():
    assert check("sample")[0] == 1


def test_root_sum_alone_fails():
    assert check("root_alone")[0] == 1


def test_missing_cascaded_flag_fails():
    verdict, checker = check("uncascaded")
    assert verdict == 1
    assert any("CASCADED" in error for error in checker.errors)


def test_missed_samples_counted_where_allowed():
    verdict, checker = check("missed", {"misses": "allowed"})
    assert verdict == 0, checker.errors
    assert checker.misses_seen == 10 and checker.flagged_lines == 1


def test_missed_samples_fail_where_none_allowed():
    verdict, checker = check("missed")
    assert verdict == 1
    assert any("CASCADE_ERROR" in error for error in checker.errors)


def test_lockstep_needs_equal_transmit_cycles():
    with tempfile.TemporaryDirectory() as out_dir:
        for chip, fires in (("root", [1000, 9000]), ("leaf", [1000, 9001])):
            os.makedirs(os.path.join(out_dir, chip))
            with open(os.path.join(out_dir, chip, "afe.txt"), "w") as handle:
                handle.write("BASE 10\n" + "".join(f"FIRE {cycle} {cycle // 10}\n" for cycle in fires) + "END\n")
        errors = []
        check_lockstep(os.path.join(out_dir, "root"), os.path.join(out_dir, "leaf"), errors.append)
        assert len(errors) == 2


def test_flag_pattern_needs_whole_firings_after_the_faults():
    from types import SimpleNamespace
    from dv.model.check_casc import check_flag_pattern
    error, cascaded = FLAG_CASCADE_ERROR | FLAG_CASCADED, FLAG_CASCADED
    policy = {"flagged_firings": 2, "miss_bound": True}

    def run(flags_by_firing, misses):
        checker = SimpleNamespace(line_flags=[(0, firing, beam, flags, 384)
                                              for firing, beams in flags_by_firing.items()
                                              for beam, flags in enumerate(beams)])
        errors = []
        check_flag_pattern(checker, policy, misses, errors.append)
        return errors

    assert not run({1: [cascaded] * 2, 2: [error] * 2, 3: [error] * 2, 4: [cascaded] * 2}, 10)
    # A fault firing with one clean beam, and no firing after the last fault
    assert run({1: [cascaded] * 2, 2: [error, cascaded], 3: [error] * 2, 4: [cascaded] * 2}, 10)
    assert run({1: [cascaded] * 2, 2: [error] * 2, 3: [error] * 2}, 10)
    # A third flagged firing, and more misses than the flagged lines hold
    assert run({1: [error] * 2, 2: [error] * 2, 3: [error] * 2, 4: [cascaded] * 2}, 10)
    assert run({1: [cascaded] * 2, 2: [error] * 2, 3: [error] * 2, 4: [cascaded] * 2}, 4 * 384 + 1)
