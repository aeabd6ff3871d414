#!/usr/bin/env python3
"""Summarize gate-level test results, with failures listed in dv/tb/known_issues.txt counted apart."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
import summary  # noqa: E402

# a listed test that did not run to its end still fails the summary, because only a failure
# the test reports is listed
NOT_RUN = ("no results file", "unreadable results file", "no test ran", "skipped")
CRASHED = "simulation ended prematurely"


def main():
    folder = Path(sys.argv[1])
    names = sys.argv[2:]
    known = summary.known_issues()
    passed = listed = failed = 0
    for name in names:
        problem = summary.outcome(folder / f"{name}.xml")
        if problem is None:
            passed += 1
            if name in known:
                print(f"known issue no longer fails: {name}")
        elif name in known and problem not in NOT_RUN and CRASHED not in problem:
            listed += 1
            print(f"known issue, still failing (listed in dv/tb/known_issues.txt): {name}: {problem}")
        else:
            failed += 1
            print(f"failed: {name}: {problem}")
    if listed:
        print(f"{listed} listed known issues failed as expected and are not counted below")
    print(f"{passed} passed, {failed} failed")
    return 0 if names and failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
