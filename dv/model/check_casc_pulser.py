# Pulser check of one chip of a two-chip run

import argparse
import os
import sys
import traceback

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from .check_commit import CommitFormatError, parse_commits
from .check_pulser import PulserChecker, TraceFormatError, parse_trace, value_at
from .szb_check import RunFormatError, parse_run


def say(message):
    print(f"check_casc_pulser: {message}", flush=True)


def session_trace(trace, start, end):
    """The part of a trace from one time base start up to the next, as if the block started there.

    The outputs and the probe ID in force at the start are kept as the
    initial values, and the start is given as the release of reset.
    """
    initial = value_at(trace["changes"], start)
    changes = [(start, initial[0], initial[1])] if initial is not None else []
    changes += [item for item in trace["changes"] if start < item[0] < end]
    probes = [item for item in trace["probes"] if item[0] <= start][-1:]
    probes += [item for item in trace["probes"] if start < item[0] < end]
    return {"resets": [(start, 1)],
            "probes": probes,
            "changes": changes,
            "writes": [write for write in trace["writes"] if start <= write.cycle < end],
            "pending": [item for item in trace["pending"] if start <= item[0] < end],
            "forces": [item for item in trace["forces"] if start <= item[0] < end],
            "end": min(end, trace["end"])}


class CascPulserChecker(PulserChecker):
    """Each time base of one chip against the model, with the firings of the root's lines.

    The leaf publishes no line, and both chips play the same list in the same
    cycles, so the root's lines give the firings of both. A time base begins
    at each sync restart, which the chip's commits.txt gives as a RELEASE
    record, and the root's lines begin a session at each of them.
    """

    tool = "check_pulser"

    def __init__(self, case_path, run_dir, lines_dir, chip):
        super().__init__(case_path, run_dir)
        self.lines_dir = lines_dir
        self.chip = chip

    def run(self):
        lines_path = os.path.join(self.lines_dir, "lines.txt")
        trace_path = os.path.join(self.run_dir, "pulser.txt")
        commits_path = os.path.join(self.run_dir, "commits.txt")
        say(f"{self.chip}: case {self.case.name}, trace {trace_path}, firings from {lines_path}")
        if not self.have_files(lines_path, trace_path, commits_path):
            return self.finish()
        try:
            run = parse_run(lines_path)
            trace = parse_trace(trace_path, self.channels)
            releases, _, _ = parse_commits(commits_path)
        except (RunFormatError, TraceFormatError, CommitFormatError) as error:
            self.fail(str(error))
            return self.finish()
        if trace["end"] is None:
            self.fail("pulser.txt has no END record")
            return self.finish()
        if len(releases) != len(run.sessions):
            self.fail(f"{len(releases)} time base starts in commits.txt, {len(run.sessions)} sessions in "
                      f"the root's lines.txt")
            return self.finish()
        for index, session in enumerate(run.sessions):
            end = releases[index + 1] if index + 1 < len(releases) else trace["end"]
            say(f"{self.chip}: session {index}, time base from cycle {releases[index]} to {end}, "
                f"{len(session.lines)} lines")
            if not session.lines:
                self.fail(f"session {index}: no line gives the firings")
                continue
            self.check_session(session, session_trace(trace, releases[index], end), releases[index])
        return self.finish()


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check both chips' pulser traces of a two-chip run")
    parser.add_argument("run_dir")
    parser.add_argument("--chips", default="root,leaf")
    args = parser.parse_args(argv)
    root_dir = os.path.join(args.run_dir, "root")
    failed = 0
    for chip in args.chips.split(","):
        chip_dir = os.path.join(args.run_dir, chip)
        try:
            failed |= CascPulserChecker(os.path.join(chip_dir, "case.json"), chip_dir, root_dir, chip).run()
        except Exception as error:
            traceback.print_exc()
            print(f"check_pulser: ERROR checker crashed on the {chip}: {type(error).__name__}: {error}",
                  flush=True)
            failed = 1
    say("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
