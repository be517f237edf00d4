# Compound line checks against runs written by the model

import os
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))

from dv.model.build_case import load_case, write_case  # noqa: E402
from dv.model.check_commit import CommitChecker  # noqa: E402
from dv.model.szb_check import Checker  # noqa: E402
from dv.model.szb_cmp_model import compound_samples  # noqa: E402
from dv.model.szb_image import FIRST, LAST, MIDDLE, SINGLE  # noqa: E402
from dv.model.szb_iqd_model import output_count  # noqa: E402
from dv.model.szb_rx_model import Firing, ReceiveInput, load_coefficients  # noqa: E402

REPO_ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(REPO_ROOT, "dv", "tests", "cases")
RELEASE = 100
SLOTS = 10
SETUP = 128


def plan_firings(case, total, swap_at=None, stop_at=None, gap=3000, first_start=7000):
    """Firing number, start frame, image and entry, with a swap or a stop and RUN before a firing."""
    firings = []
    start = first_start
    image_index, position = 0, 0
    for number in range(1, total + 1):
        if swap_at is not None and number == swap_at:
            image_index, position = 1, 0
        if stop_at is not None and number == stop_at:
            position = 0
            start += gap
        entries = case.images[image_index].entries
        entry = entries[position % len(entries)]
        firings.append((number, start, image_index, entry))
        position += 1
        start += entry.pri
    return firings


def ideal_run(case, out_dir, firings, stopped_open=True, corrupt=None, lock_index=5000, lock_afe=128,
              pass_before=0.5):
    """Write lines.txt and commits.txt as a design that follows the specification would."""
    checker = Checker.__new__(Checker)
    checker.case = case
    checker.coefficients = load_coefficients(REPO_ROOT)
    checker.generators = {}
    control = case.model.get("rx", {})
    receive = ReceiveInput(samples=case.stimulus.samples(), lock_index=lock_index, lock_afe=lock_afe,
                           track=bool(control.get("track", False)), shift=int(control.get("shift", 0)),
                           firings=[Firing(n, s, 1 - i, case.images[i]) for n, s, i, _ in firings])
    lines = [f"LOCK {lock_index} {lock_afe}", f"COMMIT {case.tags[0]} 0 1"]
    commits = [f"RELEASE {RELEASE}"]
    descriptor = 0
    drops = 0
    saturated = 0
    open_group = []
    previous = None
    for number, start, image_index, entry in firings:
        image = case.images[image_index]
        profile = image.rx_profiles[entry.rx]
        broken = previous is not None and (previous[2] != image_index or previous[1] + previous[3].pri != start)
        if previous is not None and previous[2] != image_index:
            lines.append(f"COMMIT {case.tags[1]} 0 0")
            boundary = RELEASE + SLOTS * (start - SETUP)
            commits += [f"ISSUE {case.tags[1]} {boundary - 30000}",
                        f"PENDING {case.tags[1]} {boundary - int(pass_before * SLOTS * entry.pri)} "
                        f"{boundary - int(pass_before * SLOTS * entry.pri) + 20}",
                        f"SWAP {case.tags[1]} {boundary + 5} {boundary + 30} 0",
                        f"RESULT {case.tags[1]} 0 {boundary + 40} 0"]
        if open_group and (broken or entry.position in (SINGLE, FIRST)):
            drops += entry.beams if not broken else open_group[0][3].beams
            open_group = []
        results = checker.expected(receive, {"image": image_index, "entry": entry, "start": start})
        previous = (number, start, image_index, entry)
        if entry.position == FIRST:
            open_group = [(number, start, image_index, entry, results)]
            continue
        if entry.position == MIDDLE:
            open_group.append((number, start, image_index, entry, results))
            continue
        group = open_group + [(number, start, image_index, entry, results)]
        open_group = []
        if corrupt == "publish_middle" and entry.position == LAST:
            group = group[-1:]
        for beam in range(entry.beams):
            shift = profile.shift if entry.position == LAST else 0
            data, clipped = compound_samples([member[4][beam].data for member in group], shift,
                                             profile.fmt == 1)
            flags = 0
            for member in group:
                flags |= member[4][beam].flags
            if clipped.any():
                flags |= 1 << 5
                saturated += int(clipped.sum())
            size = len(group) if entry.position == LAST else 1
            if corrupt == "sample" and descriptor == 1:
                data = data.copy()
                data[5] += 1
            if corrupt == "size" and descriptor == 0:
                size += 1
            padded = np.zeros(-(-len(data) // 8) * 8, dtype=np.int64)
            padded[:len(data)] = data
            halves = padded & 0xFFFF
            words_data = halves[0::2] | halves[1::2] << 16
            bank = 1 - image_index
            w6 = entry.line | beam << 16 | bank << 18 | entry.rx << 20 | (profile.fmt & 1) << 28 \
                | profile.decimation << 30
            w7 = output_count(profile) | flags << 16 | 1 << 31
            words = [0x1000 * descriptor, 0, len(padded) * 2, size, number, start, w6, w7]
            lines.append(f"LINE {descriptor} " + " ".join(f"{w:08x}" for w in words))
            lines.append("DATA " + " ".join(f"{int(w):08x}" for w in words_data))
            reported = drops - (1 if corrupt == "late_count" and drops else 0)
            lines.append(f"DROPS {descriptor} {reported} {1000 * descriptor}")
            descriptor += 1
    if open_group and stopped_open:
        drops += open_group[0][3].beams
    if corrupt == "count":
        drops += 1
    lines.append(f"COUNTERS nobuf=0 overflow=0 bresp=0 halted=0 size=0 published={descriptor} "
                 f"compound={drops} cmp_sat={saturated} firing={firings[-1][0]}")
    lines.append("END")
    commits.append("END 0")
    os.makedirs(out_dir, exist_ok=True)
    write_case(case, out_dir)
    with open(os.path.join(out_dir, "lines.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(out_dir, "commits.txt"), "w") as handle:
        handle.write("\n".join(commits) + "\n")


def verdict(case_path, folder):
    checker = Checker(case_path, folder, REPO_ROOT)
    return checker.run(), checker.errors


def test_compound_lines_and_counts():
    case_path = os.path.join(CASES, "cmp_stop_run.json")
    case = load_case(case_path)
    with tempfile.TemporaryDirectory() as folder:
        # The firings end inside the sixth group, which the final STOP cuts
        firings = plan_firings(case, 22)
        ideal_run(case, folder, firings)
        code, errors = verdict(case_path, folder)
        assert "needs a group cut" in " ".join(errors) and len(errors) == 1, errors
        for fault, text in (("sample", "values differ"), ("size", "word 3"),
                            ("publish_middle", "word 3"), ("count", "DROP_COMPOUND")):
            ideal_run(case, folder, firings, corrupt=fault)
            code, errors = verdict(case_path, folder)
            assert code == 1 and any(text in error for error in errors), (fault, errors)


def test_compound_cut_by_a_restart():
    case_path = os.path.join(CASES, "cmp_stop_run.json")
    case = load_case(case_path)
    with tempfile.TemporaryDirectory() as folder:
        # The stop after firing 6 cuts the group opened at firing 5, and the next one is whole
        firings = plan_firings(case, 24, stop_at=7)
        ideal_run(case, folder, firings)
        code, errors = verdict(case_path, folder)
        assert code == 0, errors

        # A count that comes only after the next group is late
        ideal_run(case, folder, firings, corrupt="late_count")
        code, errors = verdict(case_path, folder)
        assert code == 1 and any("cuts up to that firing" in error for error in errors), errors


def test_compound_swap_modes():
    # A swap at a boundary inside a group cuts it, which the first-boundary case needs
    case_path = os.path.join(CASES, "cmp_commit_cut.json")
    case = load_case(case_path)
    with tempfile.TemporaryDirectory() as folder:
        firings = plan_firings(case, 24, swap_at=7)
        ideal_run(case, folder, firings)
        assert verdict(case_path, folder)[0] == 0
        checker = CommitChecker(case_path, folder)
        assert checker.run() == 0, checker.errors
        assert checker.figures[0]["cut"]

        # The same swap in GROUP mode is wrong, since a group was open
        case_path = os.path.join(CASES, "cmp_commit_group.json")
        checker = CommitChecker(case_path, folder)
        assert checker.run() == 1
        assert any("with a group open" in error for error in checker.errors), checker.errors

        # A GROUP swap at the group-free boundary after the pass passes
        firings = plan_firings(case, 24, swap_at=9)
        ideal_run(case, folder, firings, pass_before=2.5)
        checker = CommitChecker(case_path, folder)
        assert checker.run() == 0, checker.errors


def test_compound_saturation_and_singles_after_a_swap():
    # Clipped compound samples, and single lines of another list after a cut
    for name, total, swap_at in (("cmp_interleave", 26, None), ("cmp_swap_to_singles", 14, 7)):
        case_path = os.path.join(CASES, f"{name}.json")
        case = load_case(case_path)
        with tempfile.TemporaryDirectory() as folder:
            ideal_run(case, folder, plan_firings(case, total, swap_at=swap_at))
            code, errors = verdict(case_path, folder)
            assert code == 0, (name, errors)


def test_count_at_a_swap_to_singles():
    # The cut of a swap to a list of singles must be counted by the first line after it
    case_path = os.path.join(CASES, "cmp_swap_to_singles.json")
    case = load_case(case_path)
    with tempfile.TemporaryDirectory() as folder:
        firings = plan_firings(case, 14, swap_at=7)
        ideal_run(case, folder, firings)
        checker = CommitChecker(case_path, folder)
        assert checker.run() == 0, checker.errors
        assert checker.figures[0]["cut"] and checker.figures[0]["drops"] == 2
        ideal_run(case, folder, firings, corrupt="late_count")
        checker = CommitChecker(case_path, folder)
        assert checker.run() == 1
        assert any("after the swap" in error for error in checker.errors), checker.errors


def main():
    for name, function in sorted(globals().items()):
        if name.startswith("test_") and callable(function):
            function()
            print(f"test_compound_checks: {name} passed")


if __name__ == "__main__":
    main()
