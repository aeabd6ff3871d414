#!/usr/bin/env python3
import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
LIMIT = 90.0
UNIT_ORDER = ["hw_job", "hw_chk", "hw_inf", "hw_stg", "hw_hdr", "hw_dec", "hw_flt", "lib", "top"]
POINT = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def data_files(lists):
    files = []
    for listing in lists:
        path = Path(listing)
        if not path.is_file():
            fail(f"missing list of coverage files {listing}")
        names = [line.strip() for line in path.read_text().splitlines() if line.strip()]
        if not names:
            fail(f"empty list of coverage files {listing}")
        for name in names:
            if not Path(name).is_file():
                fail(f"missing coverage file {name} (its test did not run or did not finish)")
            files.append(name)
    return files


def read_points(path):
    points = []
    for number, line in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        match = POINT.match(line)
        if not match:
            fail(f"unparsed line {number} of {path}: {line[:120]}")
        keys = {}
        for field in match.group(1).split("\x01")[1:]:
            key, _, value = field.partition("\x02")
            keys[key] = value
        for key in ("f", "l", "t", "o"):
            if key not in keys:
                fail(f"point without '{key}' in line {number} of {path}")
        keys["count"] = int(match.group(2))
        points.append(keys)
    return points


def source_path(name):
    path = Path(name)
    if not path.is_absolute():
        path = ROOT / path
    text = str(path.resolve())
    # unit builds and planted-fault copies read their own rtl folder, named here from rtl/ on
    marker = text.rfind("/rtl/")
    if marker >= 0:
        return "rtl/" + text[marker + len("/rtl/"):]
    try:
        return str(path.resolve().relative_to(ROOT))
    except ValueError:
        return text


def unit_of(path):
    parts = path.split("/")
    if parts[0] != "rtl":
        return None
    if len(parts) == 2:
        return "top"
    if parts[1] == "lib":
        return "lib"
    return "hw_" + parts[1]


def span_lines(point):
    lines = []
    for part in point.get("S", point["l"]).split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    rules = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split(None, 1)
        if len(fields) < 2:
            fail(f"exclusion without a reason, line {number} of {path}")
        where, reason = fields
        pattern, _, lines = where.partition(":")
        first, _, last = lines.partition("-")
        try:
            span = (int(first), int(last or first)) if lines else None
        except ValueError:
            fail(f"unparsed exclusion, line {number} of {path}")
        rules.append({"pattern": pattern, "span": span, "reason": reason.strip(), "line": number, "used": 0})
    return rules


def excluded(rules, path, line):
    for rule in rules:
        if fnmatch.fnmatch(path, rule["pattern"]):
            if rule["span"] is None or rule["span"][0] <= line <= rule["span"][1]:
                rule["used"] += 1
                return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description="merge Verilator coverage and report it per unit")
    parser.add_argument("--out", required=True, help="folder for the merged data and annotated sources")
    parser.add_argument("--exclusions", default=str(ROOT / "dv/coverage/exclusions.txt"))
    parser.add_argument("lists", nargs="+", help="files that list the coverage.dat files of each suite")
    args = parser.parse_args()

    files = data_files(args.lists)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    for command in (
        ["verilator_coverage", "--write", str(merged)] + files,
        ["verilator_coverage", "--write-info", str(out / "merged.info"), str(merged)],
        ["verilator_coverage", "--annotate", str(out / "annotate"), "--annotate-min", "1", str(merged)],
    ):
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            fail(f"{command[0]} {command[1]} failed: {result.stderr.strip()[:400]}")
    print(f"coverage: merged {len(files)} files into {merged}")

    rules = read_exclusions(args.exclusions)
    line_counts = defaultdict(lambda: defaultdict(int))
    branch_counts = defaultdict(int)
    covers = defaultdict(int)
    for point in read_points(merged):
        path = source_path(point["f"])
        if point["t"] == "user":
            covers[(point.get("page", "").split("/")[-1], point["o"])] += point["count"]
            continue
        if unit_of(path) is None:
            continue
        if point["t"] == "line":
            for line in span_lines(point):
                line_counts[path][line] = max(line_counts[path][line], point["count"])
        # every arm of an if, case or ?: is a branch; a plain block is only a line
        if point["t"] == "branch" or (point["t"] == "line" and point["o"] != "block"):
            key = (path, int(point["l"]), point.get("n", ""), point["o"])
            branch_counts[key] += point["count"]

    lines_total = defaultdict(int)
    lines_hit = defaultdict(int)
    branches_total = defaultdict(int)
    branches_hit = defaultdict(int)
    missed = []
    for path, counts in line_counts.items():
        unit = unit_of(path)
        for line, count in counts.items():
            if excluded(rules, path, line):
                continue
            lines_total[unit] += 1
            lines_hit[unit] += count > 0
            if count == 0:
                missed.append(f"{path}:{line} line")
    for (path, line, _, kind), count in branch_counts.items():
        unit = unit_of(path)
        if excluded(rules, path, line):
            continue
        branches_total[unit] += 1
        branches_hit[unit] += count > 0
        if count == 0:
            missed.append(f"{path}:{line} {kind}")

    sources = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl").rglob("*.v"))
    silent = []
    for path in sources:
        if path not in line_counts:
            rule = next((r for r in rules if r["span"] is None and fnmatch.fnmatch(path, r["pattern"])), None)
            if rule:
                rule["used"] += 1
            else:
                silent.append(path)

    status = 0
    units = [u for u in UNIT_ORDER if u in lines_total] + sorted(u for u in lines_total if u not in UNIT_ORDER)
    print(f"{'unit':<8} {'lines':>15} {'':>7} {'branches':>15} {'':>7}")
    for unit in units + ["total"]:
        if unit == "total" and "top" not in lines_total:
            print(f"{'top':<8} {'no statement or branch to count':>39}")
        if unit == "total":
            lh, lt = sum(lines_hit.values()), sum(lines_total.values())
            bh, bt = sum(branches_hit.values()), sum(branches_total.values())
        else:
            lh, lt, bh, bt = lines_hit[unit], lines_total[unit], branches_hit[unit], branches_total[unit]
        low = percent(lh, lt) < LIMIT or (bt and percent(bh, bt) < LIMIT)
        status |= bool(low)
        branch_text = f"{percent(bh, bt):6.1f}%" if bt else "   none"
        print(f"{unit:<8} {lh:>7}/{lt:<7} {percent(lh, lt):6.1f}% {bh:>7}/{bt:<7} {branch_text}" + ("  below 90%" if low else ""))
    for unit in UNIT_ORDER:
        if unit not in lines_total and unit != "top":
            print(f"coverage: no coverage points for {unit}")
            status = 1
    for path in silent:
        print(f"coverage: {path} has no coverage points (not built, or no statement to count)")

    # the test plan's cover points live in the *_cover checkers; the covers of the protocol
    # checkers are printed too, and one never hit is listed but does not fail the target
    print("cover points:")
    for (module, name), count in sorted(covers.items()):
        planned = module.split("__")[0].endswith("_cover")
        note = ("  never hit" if planned else "  never hit (checker cover)") if count == 0 else ""
        print(f"  {module}.{name} {count}{note}")
        if count == 0 and planned:
            status = 1
    if not any(module.split("__")[0].endswith("_cover") for module, _ in covers):
        print("coverage: no cover points in the data")
        status = 1

    for rule in rules:
        if not rule["used"]:
            print(f"coverage: exclusion on line {rule['line']} matches nothing: {rule['pattern']}")
            status = 1
    (out / "missed.txt").write_text("".join(line + "\n" for line in sorted(missed)))
    print(f"coverage: {len(missed)} missed lines and branches listed in {out / 'missed.txt'}, "
          f"annotated sources in {out / 'annotate'}")
    if status:
        print("coverage: FAILED")
    return status


if __name__ == "__main__":
    sys.exit(main())
