import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def problems(results):
    root = ElementTree.parse(results).getroot()
    found = {}
    for case in root.iter("testcase"):
        for tag in ("failure", "error", "skipped"):
            node = case.find(tag)
            if node is not None:
                found[case.get("name")] = (node.get("message") or tag).splitlines()[0][:160]
                break
        else:
            found[case.get("name")] = None
    return found


def listed(path):
    # a test name, then the reason it fails on the present RTL
    if path is None or not path.exists():
        return set()
    lines = [line.split() for line in path.read_text().splitlines() if line.strip() and not line.startswith("#")]
    return {words[0] for words in lines}


def main():
    results = Path(sys.argv[1])
    known = listed(Path(sys.argv[2]) if len(sys.argv) > 2 else None)
    if not results.exists():
        print(f"no results file {results}")
        return 1
    cases = problems(results)
    failed = 0
    for name, problem in cases.items():
        if problem is None:
            if name in known:
                print(f"known issue no longer fails: {name}")
        elif name in known:
            print(f"known issue, still failing: {name}: {problem}")
        else:
            failed += 1
            print(f"failed: {name}: {problem}")
    expected = sum(1 for name, problem in cases.items() if problem is not None and name in known)
    passed = sum(1 for problem in cases.values() if problem is None)
    if expected:
        print(f"{expected} listed known issues failed as expected and are not counted below")
    print(f"{passed} passed, {failed} failed")
    return 0 if cases and not failed else 1


if __name__ == "__main__":
    sys.exit(main())
