#!/usr/bin/env python3
"""Copy a netlist with every standard cell replaced by the gates and primitives of its model."""

import argparse
import itertools
import re
import sys
from pathlib import Path

GATES = {"and", "or", "not", "buf", "nand", "nor", "xor", "xnor"}

MODULE_RE = re.compile(r"^\s*module\s+(\w+)\s*\(([^)]*)\)\s*;", re.M)
GATE_RE = re.compile(r"^(\w+)\s*\(([^()]*)\)\s*;$")
INSTANCE_RE = re.compile(r"^(\s*)(\w+)\s+(\\\S+|\w+)\s*\($")
PIN_RE = re.compile(r"\.(\w+)\(([^()]*)\)")
NOTIFIER = "\\gate_notifier "
RANDOM_STEPS = 20_000


class Cell:
    def __init__(self, name, ports):
        self.name = name
        self.ports = ports
        self.inputs = []
        self.outputs = []
        self.wires = []
        self.regs = []
        self.gates = []
        self.sequential = False


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def parse_cell(name, ports, body, primitives):
    # None when the model holds anything other than declarations, gates and primitives
    cell = Cell(name, [port.strip() for port in ports.split(",") if port.strip()])
    body = re.sub(r"\bspecify\b.*?\bendspecify\b", "", body, flags=re.S)
    for statement in body.split(";"):
        statement = " ".join(statement.split())
        if not statement:
            continue
        keyword = statement.split()[0]
        if keyword in ("input", "output", "wire", "reg"):
            names = [item.strip() for item in statement[len(keyword):].split(",")]
            if any(not re.fullmatch(r"\w+", item) for item in names):
                return None
            {"input": cell.inputs, "output": cell.outputs, "wire": cell.wires, "reg": cell.regs}[keyword].extend(names)
            continue
        match = GATE_RE.match(statement + ";")
        if match is None or match.group(1) not in GATES | primitives:
            return None
        terminals = [item.strip() for item in match.group(2).split(",")]
        cell.gates.append((match.group(1), terminals))
        cell.sequential |= match.group(1) in primitives
    if not cell.gates or len(cell.outputs) != 1:
        return None
    if sorted(cell.inputs + cell.outputs) != sorted(cell.ports):
        return None
    if cell.regs and (not cell.sequential or cell.regs != ["notifier"]):
        return None
    return cell


def read_cells(paths):
    cells = {}
    texts = [strip_comments(Path(path).read_text()) for path in paths]
    primitives = {name for text in texts for name in re.findall(r"\bprimitive\s+(\w+)", text)}
    for text in texts:
        text = re.sub(r"\bprimitive\b.*?\bendprimitive\b", "", text, flags=re.S)
        for match in MODULE_RE.finditer(text):
            end = text.index("endmodule", match.end())
            cell = parse_cell(match.group(1), match.group(2), text[match.end():end], primitives)
            if cell is not None:
                cells[cell.name] = cell
    return cells


def escaped(name):
    return "\\" + name + " "


def evaluate(kind, values):
    # four-state gate function, with z read as x
    if kind in ("and", "nand"):
        value = "0" if "0" in values else "1" if all(item == "1" for item in values) else "x"
    elif kind in ("or", "nor"):
        value = "1" if "1" in values else "0" if all(item == "0" for item in values) else "x"
    elif kind in ("xor", "xnor"):
        value = "x" if any(item not in "01" for item in values) else str(values.count("1") % 2)
    else:
        value = values[0] if values[0] in "01" else "x"
    if kind in ("nand", "nor", "xnor", "not"):
        value = {"0": "1", "1": "0"}.get(value, "x")
    return value


def output_of(cell, inputs):
    values = dict(zip(cell.inputs, inputs))
    values.update({"1'b0": "0", "1'b1": "1"})
    while cell.outputs[0] not in values:
        for kind, items in cell.gates:
            if items[0] not in values and all(item in values for item in items[1:]):
                values[items[0]] = evaluate(kind, [values[item] for item in items[1:]])
    return values[cell.outputs[0]]


def udp_name(cell):
    return f"gate_{cell.name}"


def udp(cell):
    # the cell's function over 0, 1 and x as one primitive; rows left out give x
    rows = []
    for inputs in itertools.product("01x", repeat=len(cell.inputs)):
        value = output_of(cell, inputs)
        if value != "x":
            rows.append(f"    {' '.join(inputs)} : {value};")
    ports = ", ".join(cell.outputs + cell.inputs)
    return (f"primitive {udp_name(cell)} ({ports});\n  output {cell.outputs[0]};\n"
            f"  input {', '.join(cell.inputs)};\n  table\n" + "\n".join(rows) + "\n  endtable\nendprimitive\n")


def single_gate(cell):
    return len(cell.gates) == 1 and cell.gates[0][1][0] == cell.outputs[0]


def driven(cell):
    return {items[0] for _, items in cell.gates}


def cone(cell):
    # gates and primitives that reach the output; the rest only feed timing checks
    needed = {cell.outputs[0]}
    size = 0
    while size != len(needed):
        size = len(needed)
        for _, items in cell.gates:
            if items[0] in needed:
                needed.update(items[1:])
    return [(kind, items) for kind, items in cell.gates if items[0] in needed]


def inline(cell, instance, pins, indent, state):
    terminals = {}
    for port in cell.inputs:
        terminals[port] = pins[port] if pins.get(port, "").strip() else "1'bz"
    output = cell.outputs[0]
    lines = []
    if pins.get(output, "").strip():
        terminals[output] = pins[output]
    else:
        terminals[output] = escaped(f"{instance}/{output}")
        lines.append(f"{indent}wire {terminals[output]};")
        state["dummy"] += 1
    if not cell.sequential:
        # one gate or one primitive per cell, so that no net is made inside it
        if single_gate(cell):
            kind, items = cell.gates[0]
        else:
            kind, items = udp_name(cell), cell.outputs + cell.inputs
            state["primitives"].add(cell.name)
        lines.append(f"{indent}{kind} ({', '.join(terminals.get(item, item) for item in items)});")
        return lines

    # the simulator ties a timing check's delayed signal to its reference, and the
    # notifier is never written, so every instance shares one
    gates = cone(cell)
    outputs = driven(cell)
    for wire in cell.wires:
        if wire not in outputs and wire.startswith("delayed_") and wire[len("delayed_"):] in cell.inputs:
            terminals[wire] = terminals[wire[len("delayed_"):]]
        else:
            terminals[wire] = escaped(f"{instance}/{wire}")
    if not state["notifier"]:
        lines.append(f"{indent}reg {NOTIFIER};")
        state["notifier"] = True
    terminals["notifier"] = NOTIFIER
    used = {item for _, items in gates for item in items}
    lines += [f"{indent}wire {terminals[wire]};" for wire in cell.wires if wire in used and wire in outputs]
    for kind, items in gates:
        lines.append(f"{indent}{kind} ({', '.join(terminals.get(item, item) for item in items)});")
    return lines


def rewrite(source, target, cells):
    counts = {}
    state = {"dummy": 0, "notifier": False, "primitives": set()}
    pending = None
    for line in source:
        if pending is not None:
            pending[3].append(line)
            if line.strip() == ");":
                indent, kind, instance, body = pending
                pins = dict(PIN_RE.findall(" ".join(body)))
                for out in inline(cells[kind], instance, pins, indent, state):
                    target.write(out + "\n")
                counts[kind] = counts.get(kind, 0) + 1
                pending = None
            continue
        stripped = line.strip()
        if stripped.startswith("module "):
            state["notifier"] = False
        if stripped.startswith("(*") and stripped.endswith("*)"):
            continue
        match = INSTANCE_RE.match(line.rstrip("\n"))
        if match is not None and match.group(2) in cells:
            instance = match.group(3)
            if instance.startswith("\\"):
                instance = instance[1:]
            pending = (match.group(1), match.group(2), instance, [])
            continue
        target.write(line)
    if pending is not None:
        raise SystemExit(f"netlist ends inside instance {pending[2]} of {pending[1]}")
    for name in sorted(state["primitives"]):
        target.write("\n" + udp(cells[name]))
    return counts, state["dummy"]


def write_check(cells, path):
    # every cell twice, as an instance of its model and inlined, on the same inputs
    widest = max(len(cell.inputs) for cell in cells.values())
    names = sorted(cells)
    instances = []
    for position, name in enumerate(names):
        cell = cells[name]
        pins = [f".{port}(cell_in[{index}])" for index, port in enumerate(cell.inputs)]
        pins.append(f".{cell.outputs[0]}(cell_out[{position}])")
        instances.append(f"  {name} u_{position} (\n    " + ",\n    ".join(pins) + "\n  );\n")
    header = "module cells_{kind} (\n  input wire [%d:0] cell_in,\n  output wire [%d:0] cell_out\n);\n" % (
        widest - 1, len(names) - 1)
    model = header.format(kind="model") + "".join(instances) + "endmodule\n"

    class Lines(list):
        def write(self, text):
            self.append(text)

    inlined = Lines()
    lines = (header.format(kind="inline") + "".join(instances) + "endmodule\n").splitlines(keepends=True)
    rewrite(lines, inlined, cells)
    bench = f"""`timescale 1ns / 1ps
module tb_cells;
  reg [{widest - 1}:0] stimulus;
  wire [{len(names) - 1}:0] model_out;
  wire [{len(names) - 1}:0] inline_out;
  integer code;
  integer digit;
  integer rest;
  integer errors;
  cells_model u_model (.cell_in(stimulus), .cell_out(model_out));
  cells_inline u_inline (.cell_in(stimulus), .cell_out(inline_out));
  task compare;
    begin
      #1;
      if (model_out !== inline_out) begin
        if (errors < 20) $display("differs at input %b: model %b inline %b", stimulus, model_out, inline_out);
        errors = errors + 1;
      end
    end
  endtask
  initial begin
    errors = 0;
    for (code = 0; code < {3 ** widest}; code = code + 1) begin
      rest = code;
      for (digit = 0; digit < {widest}; digit = digit + 1) begin
        stimulus[digit] = rest % 3 == 0 ? 1'b0 : rest % 3 == 1 ? 1'b1 : 1'bx;
        rest = rest / 3;
      end
      compare;
    end
    for (code = 0; code < {RANDOM_STEPS}; code = code + 1) begin
      for (digit = 0; digit < {widest}; digit = digit + 1) begin
        rest = $urandom % 5;
        stimulus[digit] = rest == 4 ? 1'bx : rest[0];
      end
      compare;
    end
    if (errors == 0) $display("PASS {len(names)} inlined cells match their models on {3 ** widest} inputs and {RANDOM_STEPS} random steps");
    else $display("FAIL %0d inputs differ", errors);
    $finish;
  end
endmodule
"""
    Path(path).write_text(model + "".join(inlined) + bench)
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--models", nargs="+", required=True, help="standard-cell model files")
    parser.add_argument("--netlist", help="netlist to read")
    parser.add_argument("--out", required=True, help="netlist or testbench to write")
    parser.add_argument("--check", action="store_true", help="write the cell testbench")
    args = parser.parse_args()

    cells = read_cells(args.models)
    if not cells:
        raise SystemExit("no cell found in the models")
    if args.check:
        names = write_check(cells, args.out)
        print(f"{len(names)} cells in the testbench")
        return 0

    if not args.netlist or not Path(args.netlist).is_file():
        raise SystemExit(f"no netlist at {args.netlist}")
    with open(args.netlist) as source, open(args.out, "w") as target:
        counts, dummy = rewrite(source, target, cells)
    print(f"{sum(counts.values())} instances of {len(counts)} cells inlined, "
          f"{dummy} unconnected outputs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
