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


def known_issues():
    # each line: variant.module.test, then the reason; listed in the README's known issues
    listed = Path(__file__).with_name("known_issues.txt")
    names = set()
    if listed.exists():
        for line in listed.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                names.add(line.split()[0])
    return names


def main():
    folder = Path(sys.argv[1])
    known = known_issues()
    passed = failed = expected = 0
    for name in sys.argv[2:]:
        problem = outcome(folder / f"{name}.xml")
        if problem is None:
            passed += 1
            if name in known:
                print(f"known issue no longer fails: {name}")
        elif name in known:
            expected += 1
            print(f"known issue, still failing: {name}: {problem}")
        else:
            failed += 1
            print(f"failed: {name}: {problem}")
    if expected:
        print(f"{expected} listed known issues failed as expected and are not counted below")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
