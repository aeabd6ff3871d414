import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

MODULE = "test_flt"


def listed():
    # each line: module.test, then the reason
    path = Path(__file__).with_name("known_issues.txt")
    names = set()
    for line in path.read_text().splitlines() if path.exists() else []:
        if line.strip() and not line.startswith("#"):
            names.add(line.split()[0])
    return names


def problem(folder, test):
    log = folder / "test.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    for line in text.splitlines():
        if "Assertion failed" in line:
            return line.strip()
    try:
        cases = list(ElementTree.parse(folder / "results.xml").getroot().iter("testcase"))
    except (OSError, ElementTree.ParseError):
        return "no readable results file"
    cases = [case for case in cases if case.get("name") == test]
    if not cases:
        return "test did not run"
    for tag in ("failure", "error", "skipped"):
        node = cases[0].find(tag)
        if node is not None:
            return ((node.get("message") or tag).strip().splitlines() or [tag])[0][:240]
    return None


def report_line(folder):
    log = folder / "test.log"
    lines = log.read_text(errors="replace").splitlines() if log.exists() else []
    notes = [line.split("cocotb.hw_flt", 1)[1].strip() for line in lines if "cocotb.hw_flt " in line]
    return notes[-1] if notes else ""


def main():
    args = sys.argv[1:]
    strict = args[0] == "--strict"
    args = args[1:] if strict else args
    run_dir = Path(args[0])
    known = set() if strict else listed()
    passed = failed = expected = 0
    for test in args[1:]:
        folder = run_dir / test
        name = f"{MODULE}.{test}"
        fault = problem(folder, test)
        if fault is None:
            passed += 1
            print(f"PASS {test}: {report_line(folder)}")
            if name in known:
                print(f"known issue no longer fails: {name}")
        elif name in known:
            expected += 1
            print(f"known issue, still failing: {name}: {fault}")
        else:
            failed += 1
            print(f"FAIL {test}: {fault} (log {folder / 'test.log'})")
    if expected:
        print(f"{expected} listed known issues failed as expected and are not counted below")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
