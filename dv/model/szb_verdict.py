"""Error list, verdict and command line shared by the run checkers."""

import argparse
import traceback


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
