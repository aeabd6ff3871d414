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


def fired(folder, module):
    # each checker line is charged to the test running at the time, lines before the first test to the group
    log = folder / "test.log"
    if not log.exists():
        return {}
    running = re.compile(rf"running {re.escape(module)}\.(\w+) \(\d+/\d+\)")
    found = {}
    test = None
    for line in log.read_text(errors="replace").splitlines():
        match = running.search(line)
        if match:
            test = match.group(1)
        elif "Assertion failed" in line or "%Error" in line:
            found.setdefault(test, line.strip())
    return found


def listed():
    # each line: a test, then the reason it fails on the present RTL
    path = Path(__file__).with_name("known_issues.txt")
    if not path.exists():
        return set()
    return {line.split()[0] for line in path.read_text().splitlines() if line.strip() and not line.startswith("#")}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only")
    parser.add_argument("module")
    parser.add_argument("run_dir")
    parser.add_argument("groups", nargs="+")
    args = parser.parse_args()

    names = declared(args.module)
    module = Path(args.module).stem
    # a mutant run counts every failure, a listed test included
    known = set() if args.only else listed()
    passed = failed = known_failed = 0
    for group in args.groups:
        folder = Path(args.run_dir) / group
        seen = outcomes(folder)
        assertions = fired(folder, module)
        tests = expected(names, group, args.only)
        for test, assertion in assertions.items():
            if test not in tests:
                failed += 1
                print(f"{group}: {assertion}")
        for name in tests:
            assertion = assertions.get(name)
            problem = seen[name] if name in seen else f"did not run, see {folder / 'test.log'}"
            if problem is None and assertion is None:
                passed += 1
                if name in known:
                    print(f"known issue no longer fails: {name}")
                continue
            if name in known and name in seen:
                known_failed += 1
                print(f"known issue, still failing: {name}: {problem or assertion}")
            else:
                failed += 1
                print(f"failed: {name}: {problem or assertion}")
            if problem and assertion:
                print(f"{name}: {assertion}")
    if known_failed:
        print(f"{known_failed} listed known issues failed as expected and are not counted below")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
