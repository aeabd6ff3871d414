#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

PATH_COUNT = 10


def fail(message):
    sys.exit(f"report: {message}")


def read_text(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


def read_stat(path):
    modules = {}
    module = None
    group = None
    for line in read_text(path).splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            if header.group(1) == "design hierarchy":
                break
            module = {"cells": 0, "types": {}, "children": {}}
            modules[header.group(1)] = module
            continue
        # count, area and label, with the members of a group indented under it
        entry = re.match(r"^\s*(\d+)\s+\S+ (\s*)(\S+)$", line)
        if module is None or not entry:
            continue
        count, member, label = int(entry.group(1)), entry.group(2), entry.group(3)
        if not member:
            group = label
            if label == "cells":
                module["cells"] = count
        elif group == "cells":
            module["types"][label] = count
        elif group == "submodules":
            module["children"][label] = count
    if not modules:
        fail(f"no module statistics in {path}")
    return modules


def totals(modules, name, memo):
    if name not in memo:
        module = modules.get(name)
        if module is None:
            fail(f"no statistics for module {name}")
        cells = module["cells"]
        macros = sum(n for cell, n in module["types"].items() if cell.startswith("fake"))
        for child, count in module["children"].items():
            child_cells, child_macros = totals(modules, child, memo)
            cells += count * child_cells
            macros += count * child_macros
        memo[name] = (cells, macros)
    return memo[name]


def unit_of(child):
    # Modules are named after their instance path, and generate blocks (g_) lead to the
    # unit instance (u_). A unit below the size kept by the flow leaves only its submodules.
    module, _, path = child.partition("$")
    names = path.split(".")[1:]
    for index, name in enumerate(names):
        if not name.startswith("g_"):
            instance = ".".join(names[: index + 1])
            unit = module if index == len(names) - 1 else "hw_" + name.removeprefix("u_")
            return unit, instance
    return module, "-"


def print_cells(modules):
    children = {child for module in modules.values() for child in module["children"]}
    tops = [name for name in modules if name not in children]
    if len(tops) != 1:
        fail(f"expected one top module, found {tops}")
    top = tops[0]
    memo = {}

    units = {}
    for child, count in modules[top]["children"].items():
        cells, macros = totals(modules, child, memo)
        unit = units.setdefault(unit_of(child), [0, 0, []])
        unit[0] += count * cells
        unit[1] += count * macros
        unit[2].append(child)

    print(f"cells per unit ({top})")
    print(f"  {'unit':<16} {'instance':<14} {'cells':>9} {'macros':>7}  largest submodules")
    for (unit, instance), (cells, macros, children) in sorted(units.items()):
        named = largest(modules, children, memo)
        # a unit made of copies of one block is described by one copy's submodules
        subs = [name for child in children for name in modules[child]["children"]]
        kinds = {name.partition("$")[0] for name in subs}
        if len(subs) > 1 and len(kinds) == 1:
            inner = largest(modules, [subs[0]], memo)
            named = f"{len(subs)} x {kinds.pop()} {totals(modules, subs[0], memo)[0]}; in each: {inner}"
        print(f"  {unit:<16} {instance:<14} {cells:>9} {macros:>7}  {named or '-'}")
    own_macros = sum(n for cell, n in modules[top]["types"].items() if cell.startswith("fake"))
    print(f"  {top:<16} {'(top level)':<14} {modules[top]['cells']:>9} {own_macros:>7}")
    cells, macros = totals(modules, top, memo)
    print(f"  {'total':<16} {'':<14} {cells:>9} {macros:>7}")


def instance_name(module):
    # the instance path below its unit, generate scopes kept
    names = module.partition("$")[2].split(".")
    while len(names) > 1 and (names[0].startswith("g_") or names[0] == "hw_orc"):
        names = names[1:]
    return ".".join(names[1:]) or module


def largest(modules, parents, memo):
    sizes = {}
    for parent in parents:
        for child in modules[parent]["children"]:
            sizes[instance_name(child)] = totals(modules, child, memo)[0]
    ranked = sorted(sizes.items(), key=lambda item: -item[1])[:3]
    return ", ".join(f"{name} {cells}" for name, cells in ranked)


def unit_of_pin(pin):
    # leading generate scopes are dropped, a unit instance u_name stands for hw_name
    names = [name for name in re.split(r"[/.]", pin) if not name.startswith("g_")]
    if len(pin.split("/")) < 2:
        return "(port)"
    if len(names) < 3:
        return "(top level)"
    return "hw_" + names[0].removeprefix("u_")


def print_endpoints(path):
    worst = {}
    count = 0
    for line in read_text(path).splitlines():
        entry = re.match(r"^(\S+) \(.*\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$", line)
        if not entry:
            entry = re.match(r"^(\S+) \((?:output|input)\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$", line)
        if not entry:
            if re.match(r"^\S+ \(", line) and "Slack" not in line:
                fail(f"unparsed endpoint line: {line}")
            continue
        count += 1
        unit = unit_of_pin(entry.group(1))
        slack = float(entry.group(4))
        if unit not in worst or slack < worst[unit][0]:
            worst[unit] = (slack, entry.group(1))
    if not count:
        fail(f"no endpoints in {path}")
    print()
    print(f"worst setup slack per unit at the slow corner ({count} endpoints)")
    for unit, (slack, pin) in sorted(worst.items()):
        print(f"  {unit:<16} {slack:>9.1f}  {pin}")


def read_paths(text):
    paths = []
    for block in re.split(r"^Startpoint: ", text, flags=re.M)[1:]:
        start = block.split("\n", 1)[0].strip()
        end = re.search(r"^Endpoint: (.+)$", block, re.M)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", block, re.M)
        if not end or not slack:
            fail("timing path without endpoint or slack")
        pins = re.findall(r"^\s+(?:\d+\s+)?[-\d.]+\s+[-\d.]+ [\^v] (\S+) \(", block, re.M)
        units = []
        for pin in pins:
            # instance path, cell and pin, or a port
            names = pin.split("/")
            unit = "/".join(names[:-2]) or ("(top level)" if len(names) > 1 else "(port)")
            if not units or units[-1] != unit:
                units.append(unit)
        paths.append((float(slack.group(1)), start, end.group(1).strip(), len(pins), units))
    return paths


def print_timing(path):
    text = read_text(path)
    worst = re.search(r"^wns max (\S+)", text, re.M)
    total = re.search(r"^tns max (\S+)", text, re.M)
    margin = re.search(r"^worst slack max (\S+)", text, re.M)
    if not worst or not total or not margin:
        fail(f"no WNS, TNS or worst slack in {path}")
    paths = read_paths(text)
    if not paths:
        fail(f"no setup paths in {path}")

    # paths between the same two buses count once
    groups = {}
    for slack, start, end, pins, units in paths:
        key = tuple(re.sub(r"\[\d+\]|\$_\w+", "", name) for name in (start, end))
        if key not in groups:
            groups[key] = [slack, pins, units, 0]
        groups[key][3] += 1

    print()
    print(f"setup at the slow corner: WNS {worst.group(1)} ps, TNS {total.group(1)} ps, "
          f"worst slack {margin.group(1)} ps")
    print(f"  {'slack':>8}  {'pins':>4}  {'paths':>5}  path")
    for (start, end), (slack, pins, units, count) in list(groups.items())[:PATH_COUNT]:
        print(f"  {slack:>8.1f}  {pins:>4}  {count:>5}  {start}")
        print(f"  {'':>21}  -> {end}")
        print(f"  {'':>21}  through {' > '.join(units)}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("reports", type=Path, help="flow report folder of one run")
    args = parser.parse_args()

    print_cells(read_stat(args.reports / "synth_stat.txt"))
    print_timing(args.reports / "synth_timing.rpt")
    print_endpoints(args.reports / "synth_endpoints.rpt")


if __name__ == "__main__":
    main()
