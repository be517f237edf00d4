# Commit timing check

import os
import sys

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from .szb_check import RunFormatError, parse_run
from .szb_image import FIRST, MIDDLE
from .szb_verdict import RunVerdict, read_records, run_checker

SLOTS = 10
SETUP_FRAMES = 128
RESET_SETTLE = 16
FRAME_MASK = 0xFFFFFFFF


class CommitFormatError(Exception):
    pass


def say(message):
    print(f"check_commit: {message}", flush=True)


def parse_commits(path):
    """Records of commits.txt: releases of reset and the commits written while running."""
    releases = []
    commits = []
    ended = False
    for number, fields, raw in read_records(path):
        try:
            kind = fields[0]
            values = [int(value) for value in fields[1:]]
            if kind == "RELEASE":
                releases.append(values[0])
            elif kind == "ISSUE":
                commits.append({"tag": values[0], "issued": values[1], "release": len(releases) - 1})
            elif kind in ("PENDING", "SWAP", "RESULT"):
                open_commits = [commit for commit in commits
                                if commit["tag"] == values[0] and "result" not in commit]
                if not open_commits:
                    raise CommitFormatError(f"line {number}: {kind} of tag {values[0]} with no ISSUE")
                commit = open_commits[0]
                if kind == "PENDING":
                    commit["pending"] = (values[1], values[2])
                elif kind == "SWAP":
                    commit["swap"] = (values[1], values[2])
                    commit["bank"] = values[3]
                else:
                    commit["result"] = values[1]
                    commit["posted"] = values[2]
                    commit["result_bank"] = values[3]
            elif kind == "END":
                ended = True
            else:
                raise CommitFormatError(f"line {number}: unknown record {kind}")
        except (ValueError, IndexError) as error:
            raise CommitFormatError(f"line {number}: {error}: {raw.strip()}") from error
    return releases, commits, ended


class CommitChecker(RunVerdict):
    tool = "check_commit"

    def __init__(self, case_path, run_dir):
        super().__init__(case_path, run_dir)
        self.figures = []

    def session_records(self, session):
        bank_image = self.lines.banks(session)
        before = len(self.lines.errors)
        records = self.lines.firings(session, bank_image)
        self.reconstruction_errors(before)
        return records

    @staticmethod
    def mixed_lines(records):
        """Lines whose bank differs from the other lines of their firing."""
        mixed = 0
        for record in records.values():
            banks = [line.bank for line in record["lines"] + record.get("handbacks", [])]
            if banks:
                common = max(set(banks), key=banks.count)
                mixed += sum(1 for bank in banks if bank != common)
        return mixed

    def measure(self, commit, release, records, after):
        """Figure of one passed commit, and the first firing from its bank."""
        tag = commit["tag"]
        if "swap" not in commit or "pending" not in commit:
            self.fail(f"tag {tag}: passed, but the pass or the swap was not seen at STATUS")
            return None
        new_bank = commit["bank"]
        # A buffer handed back names its line's firing and bank as a published line does
        published = [number for number, record in records.items()
                     if number > after and record.get("bank") == new_bank
                     and (record["lines"] or record.get("handbacks"))]
        if not published:
            self.fail(f"tag {tag}: no published line from bank {new_bank} after the swap")
            return None

        # A dropped line leaves its firing inferred from the list, and the
        # list cannot tell which of the inferred firings before the first
        # published new-bank line swapped. Take the one whose boundary holds
        # the swap seen at STATUS, or else the published one.
        swap_low, swap_high = commit["swap"]

        def boundary(number):
            """Boundary of a firing, and its overlap with the swap window."""
            base = release + SLOTS * (records[number]["start"] - SETUP_FRAMES)
            return base, max(0, swap_low - base), min(RESET_SETTLE, swap_high - 1 - base)

        first = min(published)
        candidates = [first]
        while (candidates[0] - 1 > after and candidates[0] - 1 in records
               and records[candidates[0] - 1].get("inferred")
               and records[candidates[0] - 1].get("bank") == new_bank):
            candidates.insert(0, candidates[0] - 1)
        for number in candidates:
            _, settle_low, settle_high = boundary(number)
            if settle_low <= settle_high:
                first = number
                break
        if first != min(published):
            say(f"tag {tag}: firing {first} published no line, its bank is the list's")
        previous = records.get(first - 1)
        if previous is None or "entry" not in previous:
            self.fail(f"tag {tag}: firing {first - 1} before the swap is unknown")
            return None

        # Boundary of the first new firing, with the unknown reset synchronizer
        base, settle_low, settle_high = boundary(first)
        if settle_low > settle_high:
            self.fail(f"tag {tag}: bank seen swapped between cycles {swap_low} and {swap_high}, but "
                      f"firing {first}, the first from bank {new_bank}, has its boundary at cycles "
                      f"{base} to {base + RESET_SETTLE}")
            return None
        boundary_low, boundary_high = base + settle_low, base + settle_high

        # PRI of the firing in progress and the boundary before the swap
        pri_frames = (records[first]["start"] - previous["start"]) & FRAME_MASK
        listed = previous["entry"].pri
        pri = SLOTS * pri_frames
        skipped = 0
        if pri_frames != listed:
            skipped = max(1, pri_frames // listed - 1)
            self.fail(f"tag {tag}: firing {first} starts {pri_frames} frames after firing {first - 1}, "
                      f"whose PRI is {listed}")
        if (first - 1) not in records or previous.get("inferred"):
            say(f"tag {tag}: firing {first - 1} published no line, its start frame is the list's")

        # The pass lies after pass_low and at or before pass_high
        pass_low, pass_high = commit["pending"]
        if pass_low + 1 >= boundary_high - pri:
            first_boundary = "yes"
        elif pass_high < boundary_low - pri:
            first_boundary = "no"
        else:
            first_boundary = "unknown"
        pass_to_swap = swap_high - pass_high

        # Group open at the swap, and in GROUP mode every boundary passed over
        def group_open(number):
            record = records.get(number - 1)
            return record is not None and "entry" in record and record["entry"].position in (FIRST, MIDDLE)

        cut = group_open(first)
        passed_over = []
        group_mode = self.group_mode(tag)
        if group_mode:
            number = first - 1
            while number > after and number in records and boundary(number)[0] > pass_high:
                passed_over.insert(0, number)
                number -= 1
            if cut:
                self.fail(f"tag {tag}: GROUP commit swapped at the boundary of firing {first} with a "
                          f"group open")
            free = [number for number in passed_over if not group_open(number)]
            if free:
                self.fail(f"tag {tag}: GROUP commit passed over the group-free boundary of firing "
                          f"{free[0]} and swapped at that of firing {first}")
            if len(passed_over) > 15:
                self.fail(f"tag {tag}: GROUP commit swapped {len(passed_over) + 1} boundaries after the pass")
        return {"tag": tag, "pass_to_swap": pass_to_swap, "first_boundary": first_boundary,
                "pri": pri, "skipped": skipped, "firing": first, "cut": cut,
                "waited": len(passed_over), "group": group_mode,
                "resolution": (pass_high - pass_low) + (swap_high - swap_low)}

    def load_commits(self, path):
        return parse_commits(path)

    def group_mode(self, tag):
        """GROUP bit of the commit of an image, found by its tag."""
        return any(self.case.groups[index] for index, image_tag in enumerate(self.case.tags) if image_tag == tag)

    def drops_at_swaps(self, session, records, passed):
        """DROP_COMPOUND read after the first line at or after each swap holds the cut of that swap."""
        if not session.drops or not passed:
            return
        walk = self.lines.compound_walk(records, False)
        events = walk["cuts"] + walk["discards"]
        firing_of = {line.descriptor: line.firing for line in session.lines}
        for figure in passed:
            due = sum(beams for number, beams, _ in events if number <= figure["firing"])
            reads = [(firing_of[descriptor], value) for descriptor, value, _ in session.drops
                     if firing_of.get(descriptor, -1) >= figure["firing"]]
            if not reads:
                self.fail(f"tag {figure['tag']}: no DROP_COMPOUND read after a line of the swap firing "
                          f"{figure['firing']} or later")
                continue
            firing, value = reads[0]
            figure["drops"] = value
            say(f"tag {figure['tag']}: DROP_COMPOUND {value} after the first line from firing {firing}, "
                f"{due} due by the swap")
            if value < due:
                self.fail(f"tag {figure['tag']}: DROP_COMPOUND {value} after the swap, the cuts up to the "
                          f"swap give {due}")

    def run(self):
        commits_path = os.path.join(self.run_dir, "commits.txt")
        lines_path = os.path.join(self.run_dir, "lines.txt")
        say(f"case {self.case.name}, reading {commits_path}")
        if not self.have_files(commits_path, lines_path):
            return self.finish()
        try:
            releases, commits, ended = self.load_commits(commits_path)
            run = parse_run(lines_path)
        except (CommitFormatError, RunFormatError) as error:
            self.fail(str(error))
            return self.finish()
        if not ended:
            self.fail("commits.txt has no END record")
            return self.finish()
        if not commits:
            say("no commit written while running")
            return self.finish()

        # Each session of lines.txt follows one release of reset, in order
        by_release = {}
        for commit in commits:
            by_release.setdefault(commit["release"], []).append(commit)
        for release_index, group in sorted(by_release.items()):
            if release_index >= len(run.sessions) or release_index < 0:
                self.fail(f"commits after release {release_index} have no session in lines.txt")
                continue
            session = run.sessions[release_index]
            records = self.session_records(session)
            release = releases[release_index]
            after = 0
            passed = []
            for commit in group:
                tag = commit["tag"]
                if "result" not in commit:
                    if release_index + 1 < len(releases):
                        say(f"tag {tag}: cut by the reset at the next release, cycle {releases[release_index + 1]}")
                    else:
                        self.fail(f"tag {tag}: no result posted")
                    continue
                if commit["result"] != 0:
                    print(f"commit: case={self.case.name} tag={tag} code={commit['result']} rejected "
                          f"swapped={'yes' if 'swap' in commit else 'no'}", flush=True)
                    if "swap" in commit:
                        self.fail(f"tag {tag}: rejected with code {commit['result']}, but the bank swapped")
                    continue
                figure = self.measure(commit, release, records, after)
                if figure is None:
                    continue
                after = figure["firing"]
                passed.append(figure)

            # Compound drops counted by the first line after each swap
            self.drops_at_swaps(session, records, passed)

            # Lines of one firing that disagree, and old-bank lines after each swap
            mixed_in_firings = self.mixed_lines(records)
            for index, figure in enumerate(passed):
                until = passed[index + 1]["firing"] if index + 1 < len(passed) else None
                new_bank = records[figure["firing"]]["bank"]
                figure["mixed"] = sum(1 for number, record in records.items()
                                      if number >= figure["firing"] and (until is None or number < until)
                                      for line in record["lines"] if line.bank != new_bank)
                figure["mixed"] += mixed_in_firings if index == 0 else 0
                print(f"commit: case={self.case.name} tag={figure['tag']} "
                      f"pass_to_swap={figure['pass_to_swap']} first_boundary={figure['first_boundary']} "
                      f"pri={figure['pri']} mixed_lines={figure['mixed']} skipped={figure['skipped']} "
                      f"swap_firing={figure['firing']} resolution={figure['resolution']} "
                      f"mode={'group' if figure['group'] else 'first'} group_cut={'yes' if figure['cut'] else 'no'} "
                      f"boundaries_waited={figure['waited']}", flush=True)
                if figure["group"]:
                    pass
                elif figure["first_boundary"] != "yes":
                    self.fail(f"tag {figure['tag']}: the swap was not shown to come at the first boundary "
                              f"after the pass ({figure['first_boundary']})")
                if figure["mixed"]:
                    self.fail(f"tag {figure['tag']}: {figure['mixed']} mixed-bank lines")
                if figure["skipped"]:
                    self.fail(f"tag {figure['tag']}: {figure['skipped']} skipped firings")
                self.figures.append(figure)
        # A case that is meant to cut a group or to wait for one must do so
        wanted = self.case.model.get("commit", {})
        if self.figures and wanted.get("cut") == "required" and not any(f["cut"] for f in self.figures):
            self.fail("the case needs a commit that cuts an open group, no swap came with a group open")
        if self.figures and wanted.get("waited") == "required" and not any(f["waited"] for f in self.figures):
            self.fail("the case needs a GROUP commit that passes mid-group, every swap came at the first "
                      "boundary")
        if wanted.get("passes") and len(self.figures) < wanted["passes"]:
            self.fail(f"{len(self.figures)} commits passed and swapped while running, the case needs "
                      f"{wanted['passes']}")
        if self.figures:
            worst = max(self.figures, key=lambda figure: figure["pass_to_swap"] / figure["pri"])
            print(f"commit: case={self.case.name} worst pass_to_swap={worst['pass_to_swap']} "
                  f"pri={worst['pri']} ({100.0 * worst['pass_to_swap'] / worst['pri']:.1f}% of the PRI)",
                  flush=True)
        return self.finish()


def main(argv=None):
    return run_checker(CommitChecker, "Check when each commit written while running takes effect", argv)


if __name__ == "__main__":
    sys.exit(main())
