#!/usr/bin/env python3
"""Print the source files of a Verilator file list, with nested -F lists read relative to their own folder."""

import argparse
import sys
from pathlib import Path


def expand(path, skip, found):
    path = Path(path).resolve()
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("+incdir+"):
            continue
        if line.startswith("-F ") or line.startswith("-f "):
            nested = (path.parent / line[3:].strip()).resolve()
            if nested not in skip:
                expand(nested, skip, found)
        elif line.startswith("-") or line.startswith("+"):
            raise SystemExit(f"{path}: cannot read '{line}'")
        else:
            found.append(path.parent / line)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("file_list")
    parser.add_argument("--skip", nargs="*", default=[], help="nested lists to leave out")
    args = parser.parse_args()
    skip = {Path(item).resolve() for item in args.skip}
    for item in skip:
        if not item.is_file():
            raise SystemExit(f"no file list {item}")
    found = []
    expand(args.file_list, skip, found)
    missing = [str(item) for item in found if not item.is_file()]
    if missing:
        raise SystemExit(f"missing sources: {' '.join(missing)}")
    print(" ".join(str(item) for item in found))
    return 0


if __name__ == "__main__":
    sys.exit(main())
