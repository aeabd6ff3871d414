#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def design_dirs(partition):
    reports = sorted((partition / "reports" / "asap7").glob("*/base"))
    if len(reports) != 1:
        raise ReportError(f"expected one design under {partition}/reports/asap7, found {len(reports)}")
    design = reports[0].parent.name
    return design, reports[0], partition / "logs" / "asap7" / design / "base"


def read_sections(path):
    sections = {}
    name = None
    for line in read_text(path).splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            name = header.group(1)
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    return sections


def worst_slack(lines, title):
    # report_checks -format end: per path group a title, two header lines, a ruled line and
    # one row per endpoint
    slacks = []
    in_rows = False
    for line in lines:
        text = line.strip()
        if not text:
            in_rows = False
            continue
        if re.fullmatch(r"-+", text):
            in_rows = True
            continue
        if not in_rows:
            if re.fullmatch(r"(max_delay/setup|min_delay/hold) group \S+", text):
                continue
            if re.fullmatch(r"Required\s+Actual", text) or re.fullmatch(r"Endpoint\s+Delay\s+Delay\s+Slack", text):
                continue
            if text == "No paths found.":
                continue
            raise ReportError(f"{title}: unparsed line '{text}'")
        row = re.fullmatch(r"\S+( \(\S+\))?\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)", text)
        if not row:
            raise ReportError(f"{title}: unparsed line '{text}'")
        slacks.append(float(row.group(4)))
    if not slacks:
        raise ReportError(f"{title}: no timed path")
    return min(slacks)


def route_violations(log_dir):
    text = read_text(log_dir / "5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)", text)
    if not counts:
        raise ReportError(f"{log_dir}/5_2_route.log: no violation count")
    return int(counts[-1])


def final_metrics(log_dir):
    path = log_dir / "6_report.json"
    metrics = json.loads(read_text(path))
    wanted = {
        "cells": "finish__design__instance__count__stdcell",
        "macros": "finish__design__instance__count__macros",
        "area": "finish__design__instance__area",
        "die": "finish__design__die__area",
    }
    values = {}
    for key, name in wanted.items():
        if name not in metrics:
            raise ReportError(f"{path}: no {name}")
        values[key] = metrics[name]
    return values


def elapsed_minutes(log_dir):
    # every step log ends with "Elapsed time: [h:]min:sec"
    total = 0.0
    for path in sorted(log_dir.glob("*.log")):
        for value in re.findall(r"^Elapsed time: ([\d:.]+)\[h:\]min:sec", path.read_text(), re.M):
            seconds = 0.0
            for part in value.split(":"):
                seconds = seconds * 60.0 + float(part)
            total += seconds
    if not total:
        raise ReportError(f"{log_dir}: no step run time")
    return total / 60.0


def read_partition(partition):
    design, report_dir, log_dir = design_dirs(partition)
    sections = read_sections(report_dir / "pnr_slack.rpt")
    result = {"partition": partition.name, "module": design}
    for corner in CORNERS:
        for check in CHECKS:
            title = f"{check} {corner}"
            if title not in sections:
                raise ReportError(f"{partition.name}: no section '{title}'")
            result[title] = worst_slack(sections[title], f"{partition.name} {title}")
    routing = [line for line in sections.get("routing", []) if line.strip()]
    unrouted = re.fullmatch(r"unrouted nets (\d+)", routing[0].strip()) if routing else None
    if not unrouted or len(routing) != 1:
        raise ReportError(f"{partition.name}: no unrouted-net count")
    result["unrouted"] = int(unrouted.group(1))
    result["drc"] = route_violations(log_dir)
    result.update(final_metrics(log_dir))
    result["minutes"] = elapsed_minutes(log_dir)
    return result


def main():
    parser = argparse.ArgumentParser(description="table of laid-out partitions")
    parser.add_argument("partitions", nargs="+", type=Path)
    args = parser.parse_args()

    header = ("partition", "module", "cells", "macros", "cell um2", "die um2", "WC setup", "WC hold",
              "BC setup", "BC hold", "DRC", "unrouted", "minutes")
    rows = []
    failures = []
    for partition in args.partitions:
        try:
            result = read_partition(partition)
        except (ReportError, json.JSONDecodeError) as error:
            failures.append(str(error))
            continue
        rows.append((result["partition"], result["module"], str(result["cells"]), str(result["macros"]),
                     f"{result['area']:.0f}", f"{result['die']:.0f}", *(f"{result[f'{c} {k}']:.1f}" for k in CORNERS for c in CHECKS),
                     str(result["drc"]), str(result["unrouted"]), f"{result['minutes']:.0f}"))
        for corner in CORNERS:
            for check in CHECKS:
                if result[f"{check} {corner}"] < 0:
                    failures.append(f"{partition.name}: negative {check} slack at {corner}")
        if result["drc"]:
            failures.append(f"{partition.name}: {result['drc']} routing violations")
        if result["unrouted"]:
            failures.append(f"{partition.name}: {result['unrouted']} unrouted nets")

    widths = [max(len(row[i]) for row in [header, *rows]) for i in range(len(header))]
    for row in [header, *rows]:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    for failure in failures:
        print(f"pnr: {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
