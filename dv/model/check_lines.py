# Top-level line check

import argparse
import os
import sys
import traceback

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
    __package__ = "dv.model"

from .szb_check import Checker

REPO_ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check the published lines of a run against the model")
    parser.add_argument("case")
    parser.add_argument("run_dir")
    args = parser.parse_args(argv)
    try:
        return Checker(args.case, args.run_dir, REPO_ROOT).run()
    except Exception as error:
        # Report a crash of the checker as a failure of the check
        traceback.print_exc()
        print(f"check_lines: ERROR checker crashed: {type(error).__name__}: {error}")
        print("check_lines: FAIL")
        return 1


if __name__ == "__main__":
    sys.exit(main())
