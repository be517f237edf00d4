# Hand-back checks against runs written by the model

import os
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))

from dv.model.build_case import load_case  # noqa: E402
from dv.model.test_compound_checks import CASES, ideal_run, plan_firings, verdict  # noqa: E402

CASE = os.path.join(CASES, "drop_size_handback_mixed.json")
HANDED = (3, 10, 17)


def hand_back(folder, handed=HANDED, fault=None):
    """Turn some published lines of an ideal run into buffers handed back, as the specification words them."""
    path = os.path.join(folder, "lines.txt")
    with open(path) as handle:
        records = [line.split() for line in handle if line.strip()]
    kept = []
    dropped = 0
    skip_data = False
    for fields in records:
        if skip_data:
            skip_data = False
            if fields[0] == "DATA":
                continue
        if fields[0] == "LINE" and int(fields[1]) in handed:
            words = [int(value, 16) for value in fields[2:10]]
            words[2] = 0
            words[3] = 0
            if fault == "count" and dropped == 0:
                words[7] += 1
            if fault == "word3" and dropped == 0:
                words[3] = 1
            kept.append(["HANDBACK", fields[1]] + [f"{word:08x}" for word in words])
            if fault == "twice" and dropped == 0:
                kept.append(fields)
                skip_data = False
            else:
                skip_data = True
            dropped += 1
            continue
        if fields[0] == "DROPS":
            continue
        if fields[0] == "COUNTERS":
            counters = dict(item.split("=") for item in fields[1:])
            published = int(counters["published"]) - len(handed)
            size = len(handed)
            if fault == "twice":
                published += 1
            if fault == "size_count":
                size += 1
            if fault == "nobuf":
                size -= 1
                counters["nobuf"] = "1"
            counters["published"] = str(published)
            counters["size"] = str(size)
            fields = ["COUNTERS"] + [f"{key}={value}" for key, value in counters.items()]
        kept.append(fields)
    with open(path, "w") as handle:
        handle.write("\n".join(" ".join(fields) for fields in kept) + "\n")


def test_handbacks_pass_and_faults():
    case = load_case(CASE)
    with tempfile.TemporaryDirectory() as folder:
        # Enough firings for the case's line target after three hand-backs
        firings = plan_firings(case, 27)
        ideal_run(case, folder, firings)
        hand_back(folder)
        code, errors = verdict(CASE, folder)
        assert code == 0, errors

        # A count that differs, a hand-back that also published, DROP_SIZE off by one, and a nobuf drop
        for fault, text in (("count", "count"), ("word3", "word 3"), ("twice", "also published"),
                            ("size_count", "DROP_SIZE"), ("nobuf", "size drops only")):
            ideal_run(case, folder, firings)
            hand_back(folder, fault=fault)
            code, errors = verdict(CASE, folder)
            assert code == 1 and any(text in error for error in errors), (fault, errors)


def test_missing_line_without_handback():
    case = load_case(CASE)
    with tempfile.TemporaryDirectory() as folder:
        # A line that is neither published nor handed back fails even when a counter covers it
        firings = plan_firings(case, 27)
        ideal_run(case, folder, firings)
        hand_back(folder, fault="nobuf")
        path = os.path.join(folder, "lines.txt")
        with open(path) as handle:
            records = handle.read().splitlines()
        first = next(index for index, line in enumerate(records) if line.startswith("HANDBACK"))
        del records[first]
        with open(path, "w") as handle:
            handle.write("\n".join(records) + "\n")
        code, errors = verdict(CASE, folder)
        assert code == 1 and any("neither published nor handed back" in error for error in errors), errors
