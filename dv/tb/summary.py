import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def assertion(log):
    if log.exists():
        for line in log.read_text(errors="replace").splitlines():
            if "Assertion failed" in line:
                return line.strip()
    return None


def outcome(path):
    fired = assertion(path.with_suffix(".log"))
    if fired:
        return fired
    if not path.exists():
        return "no results file"
    try:
        root = ElementTree.parse(path).getroot()
    except ElementTree.ParseError:
        return "unreadable results file"
    cases = list(root.iter("testcase"))
    if not cases:
        return "no test ran"
    for case in cases:
        for tag in ("failure", "error"):
            node = case.find(tag)
            if node is not None:
                return (node.get("message") or tag).splitlines()[0][:160]
        if case.find("skipped") is not None:
            return "skipped"
    return None


def main():
    folder = Path(sys.argv[1])
    passed = failed = 0
    for name in sys.argv[2:]:
        problem = outcome(folder / f"{name}.xml")
        if problem is None:
            passed += 1
        else:
            failed += 1
            print(f"failed: {name}: {problem}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
