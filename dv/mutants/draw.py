#!/usr/bin/env python3
import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("mutants.tsv")

# fixed fault operators, tried in this order on a drawn line
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("(!", "("),
    ("~", ""),
]

CONTROL = re.compile(r"\bif \(|\bcase\b|valid|ready|state|busy|kill|err|last|eoj|full|empty|_cnt|count")
SKIP = re.compile(r"^\s*(//|input|output|wire|reg|localparam|parameter|module|`include|\.\w+\s*\(|for \()|\(!rst_n\)")


def candidates(unit):
    lines = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.v")):
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.search(text) or "<=" not in text and "=" not in text and "if (" not in text:
                continue
            if any(old in text for old, _ in OPERATORS):
                kind = "control" if CONTROL.search(text) else "data"
                lines.append((kind, f"{path.relative_to(ROOT)}:{number}", text))
    return lines


def shuf(items, count, seed):
    if not items or count == 0:
        return []
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    keyed = "\n".join(f"{index}" for index in range(len(items))) + "\n"
    random_file = pathlib.Path("/tmp") / f"mutant_seed_{seed}"
    random_file.write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={random_file}"],
                         input=keyed, capture_output=True, text=True, check=True).stdout
    return [items[int(line)] for line in out.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--test", required=True)
    args = parser.parse_args()

    pool = candidates(args.unit)
    control = [item for item in pool if item[0] == "control"]
    data = [item for item in pool if item[0] == "data"]
    half = (args.count + 1) // 2
    drawn = shuf(control, half, args.seed) + shuf(data, args.count - half, args.seed + 1)

    rows = TABLE.read_text().splitlines() if TABLE.exists() else []
    next_id = 1 + max([int(r.split("\t")[0][1:]) for r in rows if r.startswith("M")] or [0])
    for kind, where, text in drawn:
        old, new = next((o, n) for o, n in OPERATORS if o in text)
        start = text.index(old)
        old_text = text.strip()
        new_text = (text[:start] + new + text[start + len(old):]).strip()
        rows.append("\t".join([f"M{next_id:02d}", args.unit, where, kind, old_text, new_text, args.test]))
        next_id += 1
    TABLE.write_text("\n".join(rows) + "\n")
    print(f"drew {len(drawn)} lines from {len(pool)} candidates in {args.unit}")


if __name__ == "__main__":
    sys.exit(main())
