#!/usr/bin/env python3
"""Decide whether an x on a netlist net is pessimism of the cell models or a real dependence."""

import argparse
import itertools
import re
import sys
from pathlib import Path

import inline_cells

INSTANCE_RE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", re.M | re.S)
ASSIGN_RE = re.compile(r"^\s*assign\s+(.*?)\s*=\s*(.*?);", re.M)
CONSTANTS = {"1'h0": "0", "1'b0": "0", "1'h1": "1", "1'b1": "1"}


def plain(name):
    name = name.strip()
    if name.startswith("\\"):
        name = name[1:]
    return name.replace(" ", "")


def read_module(path, module, cells):
    text = Path(path).read_text()
    header = re.search(r"^module\s+\\?" + re.escape(module) + r"\s*\(", text, re.M)
    if header is None:
        raise SystemExit(f"no module {module} in {path}")
    body = text[header.start():text.index("endmodule", header.start())]
    driver = {}
    flops = {}
    for match in INSTANCE_RE.finditer(body):
        cell = cells.get(match.group(1))
        if cell is None:
            continue
        pins = {port: plain(net) for port, net in inline_cells.PIN_RE.findall(match.group(3))}
        driver[pins[cell.outputs[0]]] = (cell, plain(match.group(2)), pins)
        if cell.sequential and "D" in pins:
            flops[plain(match.group(2))] = pins["D"]
    alias = {plain(left): plain(right) for left, right in ASSIGN_RE.findall(body)}
    return driver, alias, flops


def read_vcd(path, scope):
    # value changes of every bit in one scope, as {name: [(time, value), ...]}
    codes = {}
    stack = []
    changes = {}
    with open(path) as vcd:
        for line in vcd:
            if line.startswith("$scope"):
                stack.append(line.split()[2])
            elif line.startswith("$upscope"):
                stack.pop()
            elif line.startswith("$var") and ".".join(stack) == scope:
                fields = line.split()
                name = plain(fields[4])
                if fields[5] != "$end":
                    high, low = (int(item) for item in fields[5].strip("[]").split(":"))
                    step = -1 if high >= low else 1
                    bits = [f"{name}[{bit}]" for bit in range(high, low + step, step)]
                else:
                    bits = [name]
                codes.setdefault(fields[3], []).append(bits)
            elif line.startswith("$enddefinitions"):
                break
        time = 0
        for line in vcd:
            if line[0] == "#":
                time = int(line[1:])
            elif line[0] in "01xzXZ" and line[1:].strip() in codes:
                for bits in codes[line[1:].strip()]:
                    changes.setdefault(bits[0], []).append((time, line[0].lower()))
            elif line[0] == "b":
                value, code = line[1:].split()
                for bits in codes.get(code, []):
                    value = value.lower()
                    value = value.rjust(len(bits), value[0] if value[0] in "xz" else "0")
                    for bit, digit in zip(bits, value):
                        changes.setdefault(bit, []).append((time, digit))
    return changes


def value_at(changes, name, time):
    value = None
    for when, digit in changes.get(name, []):
        if when > time:
            break
        value = digit
    if value is None:
        raise SystemExit(f"no value of {name} in the dump")
    return "x" if value == "z" else value


class Cone:
    def __init__(self, driver, alias, changes, time, target):
        self.driver = driver
        self.alias = alias
        self.order = []
        self.leaves = {}
        seen = set()
        stack = [(self.net(target), False)]
        while stack:
            net, expanded = stack.pop()
            if net in CONSTANTS:
                continue
            entry = driver.get(net)
            if expanded:
                self.order.append(net)
                continue
            if net in seen:
                continue
            seen.add(net)
            if entry is None or entry[0].sequential:
                self.leaves[net] = value_at(changes, net, time)
                continue
            stack.append((net, True))
            cell, _, pins = entry
            stack.extend((self.net(pins[port]), False) for port in cell.inputs)

    def net(self, name):
        while name in self.alias:
            name = self.alias[name]
        return name

    def evaluate(self, leaves):
        values = dict(CONSTANTS)
        values.update(leaves)
        for net in self.order:
            cell, _, pins = self.driver[net]
            values[net] = inline_cells.output_of(cell, [values[self.net(pins[port])] for port in cell.inputs])
        return values


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--models", nargs="+", required=True, help="standard-cell model files")
    parser.add_argument("--netlist", required=True, help="netlist as synthesized, before inlining")
    parser.add_argument("--module", required=True, help="module of the netlist that drives the nets")
    parser.add_argument("--vcd", required=True, help="value dump of a run of the inlined netlist")
    parser.add_argument("--scope", required=True, help="instance of the module in the dump (hw_orc.u_flt.u_pack)")
    parser.add_argument("--time", type=int, required=True, help="time of the values, in the units of the dump")
    parser.add_argument("--limit", type=int, default=20, help="most x leaves to enumerate")
    parser.add_argument("nets", nargs="+", help="nets, or flop instances for their data inputs")
    args = parser.parse_args()

    cells = inline_cells.read_cells(args.models)
    driver, alias, flops = read_module(args.netlist, args.module, cells)
    changes = read_vcd(args.vcd, args.scope)
    status = 0
    for target in args.nets:
        # a flop instance stands for its data input
        target = flops.get(plain(target), plain(target))
        cone = Cone(driver, alias, changes, args.time, target)
        unknown = sorted(net for net, value in cone.leaves.items() if value not in "01")
        three = cone.evaluate(cone.leaves)
        if len(unknown) > args.limit:
            print(f"UNDECIDED {target}: {len(unknown)} x leaves, more than {args.limit}")
            status = 1
            continue
        seen = {net: set() for net in cone.order}
        for bits in itertools.product("01", repeat=len(unknown)):
            values = cone.evaluate({**cone.leaves, **dict(zip(unknown, bits))})
            for net in cone.order:
                seen[net].add(values[net])
        net = cone.net(target)
        outcome = sorted(seen.get(net, {three[net]}))
        verdict = "PESSIMISM" if three[net] == "x" and len(outcome) == 1 else "DEPENDS" if len(outcome) > 1 else "KNOWN"
        print(f"{verdict} {target} at {args.time}: simulated {three[net]}, {' and '.join(outcome)} over all "
              f"{2 ** len(unknown)} values of the x leaves {', '.join(unknown) or 'none'} ({len(cone.order)} cells)")
        # the cells where the x stops being real: output x, fixed over the leaves, every x input varying
        for net in cone.order:
            cell, instance, pins = driver[net]
            inputs = [cone.net(pins[port]) for port in cell.inputs]
            fixed = three[net] == "x" and len(seen[net]) == 1
            varying = all(three[item] != "x" or len(seen.get(item, {"0", "1"})) > 1 for item in inputs)
            if fixed and varying:
                pins_text = ", ".join(f"{port}={item}:{three[item]}" for port, item in zip(cell.inputs, inputs))
                print(f"  first fixed cell {instance} ({cell.name}) drives {net}, always {min(seen[net])}; {pins_text}")
    return status


if __name__ == "__main__":
    sys.exit(main())
