"""Error list, verdict and command line shared by the run checkers."""

import argparse
import os
import traceback

from .build_case import load_case
from .szb_check import Checker


class Verdict:
    """Collect the errors of one check and print its verdict under the checker's name."""

    tool = "check"

    def say(self, message):
        print(f"{self.tool}: {message}", flush=True)

    def fail(self, message):
        self.errors.append(message)
        self.say(f"ERROR {message}")

    def finish(self):
        if self.errors:
            self.say(f"FAIL ({len(self.errors)} errors)")
            return 1
        self.say("PASS")
        return 0


class RunVerdict(Verdict):
    """Verdict on one run folder, with the line checker's firing reconstruction at hand."""

    def __init__(self, case_path, run_dir):
        # Reuse the line checker's firing reconstruction, which needs no receive model
        self.lines = Checker.__new__(Checker)
        self.lines.case = load_case(case_path)
        self.lines.errors = []
        self.case = self.lines.case
        self.run_dir = run_dir
        self.errors = []

    def have_files(self, *paths):
        """Fail on the first missing file and tell whether all are there."""
        for path in paths:
            if not os.path.isfile(path):
                self.fail(f"{path} is missing")
                return False
        return True

    def reconstruction_errors(self, since=0):
        """Report the errors of the firing reconstruction from one position on."""
        for message in self.lines.errors[since:]:
            self.fail(f"firing reconstruction: {message}")


def read_records(path):
    """Yield the line number, fields and text of every line of a run log that is not blank."""
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            fields = raw.split()
            if fields:
                yield number, fields, raw


def run_checker(checker_class, description, argv=None):
    """Run one checker on a case and its run folder; a crash of the checker fails the check."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("case")
    parser.add_argument("run_dir")
    args = parser.parse_args(argv)
    try:
        return checker_class(args.case, args.run_dir).run()
    except Exception as error:
        traceback.print_exc()
        tool = checker_class.tool
        print(f"{tool}: ERROR checker crashed: {type(error).__name__}: {error}", flush=True)
        print(f"{tool}: FAIL", flush=True)
        return 1
