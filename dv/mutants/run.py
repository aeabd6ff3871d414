#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("mutants.tsv")
FORMAL = ROOT / "dv" / "formal"

# test column prefix -> folder whose Makefile runs it, and its make variables; top-level faults
# run on the build without inflate unless their tests need the engines, and faults in the RAM
# wrappers' macro branch run on the macro build
SUITES = {
    "top": ("dv/tb", []),
    "top_main": ("dv/tb", ["MUTANT_VARIANT=main"]),
    "top_macro": ("dv/tb", ["MUTANT_VARIANT=macro"]),
    "unit_stg": ("dv/unit/stg", []),
    "unit_hdr": ("dv/unit/hdr", []),
    "unit_inf": ("dv/unit/inf", []),
}


def load(selected):
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line.startswith("M"):
            continue
        ident, unit, where, kind, old, new, test = line.split("\t")[:7]
        if selected and ident not in selected and unit not in selected:
            continue
        rows.append(dict(ident=ident, unit=unit, where=where, kind=kind, old=old, new=new, test=test))
    return rows


def copy(work):
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT / "rtl", work / "rtl")


def apply(row, work):
    copy(work)
    path_text, number = row["where"].rsplit(":", 1)
    path = work / path_text
    lines = path.read_text().split("\n")
    line = lines[int(number) - 1]
    if line.strip() != row["old"]:
        return False
    lines[int(number) - 1] = line.replace(row["old"], row["new"], 1)
    path.write_text("\n".join(lines))
    return True


def make(folder, target, work, test, log):
    suite, _, name = test.partition(":")
    path, variables = SUITES[suite]
    args = ["make", "-C", str(ROOT / path), target, f"RTL_DIR={work / 'rtl'}",
            f"BUILD_DIR={work / 'build'}", f"MUTANT_TEST={name}"] + variables
    with open(log, "a") as handle:
        return subprocess.run(args, stdout=handle, stderr=subprocess.STDOUT).returncode


def base(suite, build_dir):
    # an unchanged copy is built first, so that with an object cache each fault's build
    # compiles only the generated files that its line changes
    work = build_dir / f"base_{suite}"
    copy(work)
    log = work / "run.log"
    if make(SUITES, "mutant-build", work, f"{suite}:", log) != 0:
        print(f"unchanged copy for {suite} did not build, see {log}")


def equivalent(work, name, log):
    # miter or eqy run of the product against the mutated copy, PASS shows the fault never
    # reaches an output
    for suffix in ("sby", "eqy"):
        template = FORMAL / "mutants" / f"{name}.{suffix}"
        if template.exists():
            break
    else:
        return False
    config = work / template.name
    config.write_text(template.read_text().replace("@GOLD@", str(ROOT / "rtl"))
                      .replace("@GATE@", str(work / "rtl")))
    out = work / f"proof_{name}"
    args = [suffix, "-f", "-d", str(out), str(config)]
    with open(log, "a") as handle:
        subprocess.run(args, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if suffix == "eqy":
        return (out / "PASS").exists()
    status = out / "status"
    return status.exists() and status.read_text().split()[:1] == ["PASS"]


def caught(work, name, log):
    # property proof run on the mutated copy, a counterexample kills the mutant
    found = sorted(FORMAL.glob(f"*/{name}.sby"))
    if len(found) != 1:
        return None
    link = work / "dv"
    if not link.exists():
        link.symlink_to(ROOT / "dv")
    out = work / f"formal_{name}"
    args = ["sby", "-f", "-d", str(out), str(found[0]), "prove"]
    with open(log, "a") as handle:
        subprocess.run(args, cwd=work, stdout=handle, stderr=subprocess.STDOUT)
    status = out / "status"
    if not status.exists():
        return None
    return status.read_text().split()[:1] == ["FAIL"]


def run(row, build_dir, built):
    work = build_dir / row["ident"]
    if not apply(row, work):
        return row, "line gone"
    log = work / "run.log"
    suite, _, names = row["test"].partition(":")
    if suite == "proof":
        for name in names.split("+"):
            if not equivalent(work, name, log):
                return row, f"not proved equivalent by {name}"
        return row, f"equivalent by {names}"
    if suite == "formal":
        for name in names.split("+"):
            result = caught(work, name, log)
            if result is None:
                return row, f"no proof result from {name}"
            if result:
                return row, f"killed by {name}"
        return row, "survived"
    built[suite].result()
    if make(SUITES, "mutant-build", work, row["test"], log) != 0:
        return row, "no build"
    suite, _, names = row["test"].partition(":")
    for name in names.split("+"):
        if make(SUITES, "mutant-run", work, f"{suite}:{name}", log) != 0:
            # a test that refuses the build it was given has not seen the fault
            results = sorted((work / "build" / "results").glob(f"*{name}.log"))
            if any("INF_ENABLE = 1 build" in path.read_text() for path in results):
                return row, f"{name} needs a build with inflate"
            return row, f"killed by {name}"
    return row, "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "mutants"))
    # under make -j the builds take their slots from its jobserver, so more rows can run at once
    shared = "--jobserver-auth" in os.environ.get("MAKEFLAGS", "")
    cores = os.cpu_count() or 2
    parser.add_argument("--jobs", type=int, default=cores if shared else max(1, cores // 2))
    parser.add_argument("select", nargs="*")
    args = parser.parse_args()
    build_dir = pathlib.Path(args.build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)

    rows = load(set(args.select))
    if not rows:
        print("no mutant rows selected")
        return 1
    # every base build starts before any row, so a row that waits for its base never blocks it
    suites = {row["test"].partition(":")[0] for row in rows} & set(SUITES)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        built = {suite: pool.submit(base, suite, build_dir) for suite in sorted(suites)}
        results = list(pool.map(lambda row: run(row, build_dir, built), rows))

    # survivors listed here are known issues in the README and are reported apart
    listed = pathlib.Path(__file__).with_name("known_survivors.txt")
    known = set()
    if listed.exists():
        known = {line.split()[0] for line in listed.read_text().splitlines()
                 if line.strip() and not line.startswith("#")}

    killed = 0
    failed = 0
    expected = 0
    for row, outcome in results:
        print(f"{row['ident']} {row['unit']:4} {row['where']:32} {outcome}")
        if outcome.startswith("killed") or outcome.startswith("equivalent"):
            killed += 1
        elif outcome == "survived" and row["ident"] in known:
            expected += 1
        else:
            failed += 1
    if expected:
        print(f"{expected} listed known survivors not counted below")
    print(f"mutants: {killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
