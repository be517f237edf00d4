# Pulser check of one chip of a two-chip run

import argparse
import os
import sys
import traceback

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from .check_casc import CascChecker, read_casc_log
from .check_commit import CommitFormatError, parse_commits
from .check_pulser import PulserChecker, TraceFormatError, parse_trace, value_at
from .szb_afe_log import AfeLogError, read_afe_log
from .szb_check import RunFormatError, parse_run
from .szb_tx_model import CTRL_RUN, REG_CTRL, SLOTS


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

    def __init__(self, case_path, run_dir, lines_dir, chip, skips=0):
        super().__init__(case_path, run_dir)
        self.lines_dir = lines_dir
        self.chip = chip
        self.skips = skips
        self.alone = []
        self.release = 0
        self.flag_calls = []
        self.own_faults = []

    def session_lines(self, index, root_resets):
        """The firing reconstruction of the two-chip line check, which follows sync restarts."""
        lines = CascChecker.__new__(CascChecker)
        lines.case = self.case
        lines.errors = []
        lines.session_index = index
        lines.root_resets = root_resets
        self.lines = lines

    def holdoff_changes(self, probes, writes, offset, delay):
        """HOLDOFF from each probe change until the first RUN that the root accepts after it.

        The commits that clear HOLDOFF on both chips must complete before that
        RUN, which the root refuses in holdoff or with the leaf not ready, and no
        firing starts in between, so the outputs are the same wherever the clear
        falls in that span.
        """
        changes = []
        for cycle, _ in probes:
            start = cycle - offset + delay
            changes.append((start, 1))
            runs = [write.cycle for write in writes if write.addr == REG_CTRL and write.data & CTRL_RUN
                    and not write.error and write.cycle > start]
            if runs:
                changes.append((min(runs), 0))
        return changes

    def check_flags(self, session, firings, records, fault_cycles, holdoff_cycle, runs=()):
        """Keep the call until every chip's faults are known.

        A root line carries TX_FAULT for a fault of either chip, because the root
        flags the lines in flight when the leaf reports one, so the flags are
        checked against the faults of both chips' traces.
        """
        self.flag_calls.append((session, firings, records, holdoff_cycle, runs))
        self.own_faults.extend(fault_cycles)

    def check_all_flags(self, peer_faults):
        for session, firings, records, holdoff_cycle, runs in self.flag_calls:
            faults = sorted(set(self.own_faults) | set(peer_faults))
            say(f"{self.chip}: transmit flags of the root's lines against the faults of both chips "
                f"at cycles {faults[:8]}")
            super().check_flags(session, firings, records, faults, holdoff_cycle, runs)
        return self.finish()

    def firings(self, session):
        """The root's firings, less those that the root played alone on this chip's refusal."""
        firings, records = super().firings(session)
        if not self.alone:
            return firings, records
        starts = sorted(self.release + SLOTS * firing.start_frame for firing in firings)
        gap = min((b - a for a, b in zip(starts, starts[1:])), default=1 << 40)
        dropped = set()
        for cycle in self.alone:
            near = min(firings, key=lambda firing: abs(self.release + SLOTS * firing.start_frame - cycle))
            if abs(self.release + SLOTS * near.start_frame - cycle) < gap // 2:
                dropped.add(near.number)
        if dropped:
            say(f"{self.chip}: firings {sorted(dropped)} played by the root alone, not expected here")
        return [firing for firing in firings if firing.number not in dropped], records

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
        # Transmits of the root with none on this chip, which the case allows up to its skips
        if self.chip != "root":
            try:
                root_fires = {cycle for cycle, _ in read_afe_log(os.path.join(self.lines_dir, "afe.txt")).fires}
                own_fires = {cycle for cycle, _ in read_afe_log(os.path.join(self.run_dir, "afe.txt")).fires}
            except (OSError, AfeLogError) as error:
                self.fail(f"afe.txt: {error}")
                return self.finish()
            self.alone = sorted(root_fires - own_fires)

            # The root's RUN starts both chips, and the leaf refuses its own
            try:
                root_trace = parse_trace(os.path.join(self.lines_dir, "pulser.txt"), self.channels)
            except (OSError, TraceFormatError) as error:
                self.fail(f"root pulser.txt: {error}")
                return self.finish()
            runs = [write for write in root_trace["writes"]
                    if write.addr == REG_CTRL and write.data & CTRL_RUN and not write.error]
            say(f"{self.chip}: the root's {len(runs)} accepted RUN writes taken as this chip's")
            trace["writes"] = sorted(trace["writes"] + runs, key=lambda write: write.cycle)
            say(f"{self.chip}: {len(self.alone)} transmits of the root alone, the case allows {self.skips}")
            if len(self.alone) > self.skips:
                self.fail(f"the root transmits alone at cycles {self.alone[:8]}, the case allows {self.skips}")
            if own_fires - root_fires:
                self.fail(f"transmits without the root at cycles {sorted(own_fires - root_fires)[:8]}")

        # Resets of the root, after which its banks start again from bank 0
        root_resets = 0
        casc_path = os.path.join(os.path.dirname(self.lines_dir), "casc.txt")
        if os.path.isfile(casc_path):
            _, records, _ = read_casc_log(casc_path)
            root_resets = sum(1 for fields in records if fields[:2] == ["RESET", "root"])
        for index, session in enumerate(run.sessions):
            self.session_lines(index, root_resets)
            self.release = releases[index]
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
    parser.add_argument("--skips", type=int, default=0, help="transmits that the root may play alone")
    args = parser.parse_args(argv)
    root_dir = os.path.join(args.run_dir, "root")
    failed = 0
    checkers = {}
    for chip in args.chips.split(","):
        chip_dir = os.path.join(args.run_dir, chip)
        try:
            checker = CascPulserChecker(os.path.join(chip_dir, "case.json"), chip_dir, root_dir, chip,
                                        args.skips)
            failed |= checker.run()
            checkers[chip] = checker
        except Exception as error:
            traceback.print_exc()
            print(f"check_pulser: ERROR checker crashed on the {chip}: {type(error).__name__}: {error}",
                  flush=True)
            failed = 1

    # Check the line flags once both chips' faults are known
    for chip, checker in checkers.items():
        peer_faults = [cycle for other, peer in checkers.items() if other != chip for cycle in peer.own_faults]
        try:
            failed |= checker.check_all_flags(peer_faults)
        except Exception as error:
            traceback.print_exc()
            print(f"check_pulser: ERROR flag check crashed on the {chip}: {type(error).__name__}: {error}",
                  flush=True)
            failed = 1
    say("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
