import argparse
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def declared(module):
    return re.findall(r"^async def (test_\w+)\(", Path(module).read_text(), re.MULTILINE)


def expected(names, group, only):
    if only:
        return [only]
    mine = [name for name in names if name.startswith(f"test_{group}_")]
    return mine or names


def outcomes(folder):
    path = folder / "results.xml"
    if not path.exists():
        return {}
    try:
        root = ElementTree.parse(path).getroot()
    except ElementTree.ParseError:
        return {}
    seen = {}
    for case in root.iter("testcase"):
        problem = None
        for tag in ("failure", "error", "skipped"):
            node = case.find(tag)
            if node is not None:
                problem = (node.get("message") or tag).strip().splitlines()
                problem = problem[0][:300] if problem else tag
        seen[case.get("name")] = problem
    return seen


def fired(folder):
    log = folder / "test.log"
    if not log.exists():
        return None
    for line in log.read_text(errors="replace").splitlines():
        if "Assertion failed" in line or "%Error" in line:
            return line.strip()
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only")
    parser.add_argument("module")
    parser.add_argument("run_dir")
    parser.add_argument("groups", nargs="+")
    args = parser.parse_args()

    names = declared(args.module)
    passed = failed = 0
    for group in args.groups:
        folder = Path(args.run_dir) / group
        seen = outcomes(folder)
        assertion = fired(folder)
        group_failed = 0
        for name in expected(names, group, args.only):
            if name not in seen:
                problem = "did not run, see " + str(folder / "test.log")
            else:
                problem = seen[name]
            if problem is None:
                passed += 1
            else:
                failed += 1
                group_failed += 1
                print(f"failed: {name}: {problem}")
        if assertion:
            print(f"{group}: {assertion}")
            if not group_failed:
                failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
