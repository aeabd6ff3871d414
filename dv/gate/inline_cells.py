#!/usr/bin/env python3
"""Copy a netlist with every standard cell replaced by the gates and primitives of its model."""

import argparse
import itertools
import random
import re
import sys
from pathlib import Path

GATES = {"and", "or", "not", "buf", "nand", "nor", "xor", "xnor"}

MODULE_RE = re.compile(r"^\s*module\s+(\w+)\s*\(([^)]*)\)\s*;", re.M)
GATE_RE = re.compile(r"^(\w+)\s*\(([^()]*)\)\s*;$")
INSTANCE_RE = re.compile(r"^(\s*)(\w+)\s+(\\\S+|\w+)\s*\($")
PIN_RE = re.compile(r"\.(\w+)\(([^()]*)\)")
MEMORY_RE = re.compile(r"^\s*reg\s+\[(\d+):0\]\s+(\w+)\s*\[0:(\d+)\]\s*;", re.M)
OUTPUT_REG_RE = re.compile(r"\boutput\s+reg\s+\[(\d+):0\]\s+(\w+)")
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
        self.held = set()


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
    feeds = {item for kind, items in cell.gates if kind in primitives for item in items[1:]}
    cell.held = {items[0] for kind, items in cell.gates if kind in primitives and items[0] not in feeds}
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


def read_primitives(paths):
    found = {}
    for path in paths:
        text = strip_comments(Path(path).read_text())
        for match in re.finditer(r"\bprimitive\s+(\w+).*?\bendprimitive\b", text, flags=re.S):
            found.setdefault(match.group(1), match.group(0))
    return found


def known_name(kind, bit):
    return f"gate_{kind}_{bit}"


def known_primitive(text, bit):
    # The model's primitive that starts at a given value. A data change while the clock is
    # still undriven at time 0 would otherwise set it to x, so such a change holds the state.
    header = re.match(r"primitive\s+(\w+)\s*\(([^)]*)\)\s*;", text)
    ports = [item.strip() for item in header.group(2).split(",")]
    state = re.search(r"\breg\s+(\w+)\s*;", text)
    inputs = re.search(r"\binput\s+([^;]*);", text)
    if state is None or inputs is None or "clk" not in ports or "d" not in ports:
        raise SystemExit(f"primitive {header.group(1)} has no state, clock or data to start from")
    row = " ".join({"clk": "x", "d": "*", "v": "?", "xcr": "?"}.get(port, "0") for port in ports[1:])
    text = text.replace(header.group(1), known_name(header.group(1), bit), 1)
    text = text.replace(inputs.group(0), f"{inputs.group(0)}\n  initial {state.group(1)} = 1'b{bit};", 1)
    text = re.sub(r"\btable\b", f"table\n    {row} : ? : -;", text, count=1)
    return text + "\n"


def known_macro(text, name):
    # the macro model with its memory and read register loaded from INIT_SEED at time 0
    stores = [(int(width) + 1, reg, int(last) + 1) for width, reg, last in MEMORY_RE.findall(text)]
    outputs = [(int(width) + 1, reg) for width, reg in OUTPUT_REG_RE.findall(text)]
    if not stores or not outputs:
        raise SystemExit(f"macro model {name} has no memory or output register")

    def draw(width):
        return "{" + ", ".join(["$random(init_seed)"] * (-(-width // 32))) + "}"

    lines = ["", "  parameter INIT_SEED = 1;", "  integer init_seed;", "  integer init_word;", "",
             "  initial begin", "    init_seed = INIT_SEED;"]
    for width, reg, depth in stores:
        lines += [f"    for (init_word = 0; init_word < {depth}; init_word = init_word + 1) begin",
                  f"      {reg}[init_word] = {draw(width)};", "    end"]
    lines += [f"    {reg} = {draw(width)};" for width, reg in outputs]
    lines += ["  end", ""]
    end = text.rindex("endmodule")
    return text[:end].rstrip("\n") + "\n" + "\n".join(lines) + "\n" + text[end:]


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
        if state["random"] is not None and items[0] in cell.held and (
                state["known"] is None or state["known"].search(f"{state['module']}/{instance}")):
            state["held"].add(kind)
            state["started"].add(f"{state['module']}/{instance}")
            kind = known_name(kind, state["random"].getrandbits(1))
        lines.append(f"{indent}{kind} ({', '.join(terminals.get(item, item) for item in items)});")
    return lines


def rtl_parameters(path, module):
    # the parameters of an RTL module with their default values
    text = strip_comments(Path(path).read_text())
    match = re.search(r"\bmodule\s+" + re.escape(module) + r"\s*#\s*\((.*?)\)\s*\(", text, re.S)
    if match is None:
        if re.search(r"\bmodule\s+" + re.escape(module) + r"\s*\(", text):
            return []
        raise SystemExit(f"no module {module} in {path}")
    found = re.findall(r"\bparameter\s+(\w+)\s*=\s*([^,]+)", match.group(1))
    return [f"  parameter {name} = {value.strip()};" for name, value in found]


def rewrite(source, target, cells, seed=None, macros=(), primitives=None, top=None, parameters=(), known=None):
    counts = {}
    state = {"dummy": 0, "notifier": False, "primitives": set(), "held": set(), "started": set(), "module": "",
             "random": None if seed is None else random.Random(seed),
             "known": None if known is None else re.compile(known)}
    pending = None
    header = False
    for line in source:
        if top is not None and re.match(r"module\s+\\?" + re.escape(top) + r"\s*\(", line):
            header = True
        if header and line.rstrip().endswith(");"):
            # the netlist has no parameters, and the RTL around it still sets them
            target.write(line)
            target.write("".join(item + "\n" for item in parameters))
            header = False
            continue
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
            state["module"] = stripped.split()[1].split("(")[0].lstrip("\\")
        if stripped.startswith("(*") and stripped.endswith("*)"):
            continue
        match = INSTANCE_RE.match(line.rstrip("\n"))
        if match is not None and match.group(2) in macros and state["random"] is not None:
            seed_value = state["random"].getrandbits(31)
            line = line.replace(match.group(2), f"{match.group(2)} #(.INIT_SEED({seed_value}))", 1)
            counts[match.group(2)] = counts.get(match.group(2), 0) + 1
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
    for name in sorted(state["held"]):
        for bit in (0, 1):
            target.write("\n" + known_primitive(primitives[name], bit))
    return counts, state["dummy"], len(state["started"])


class Lines(list):
    def write(self, text):
        self.append(text)


def compared_cells(cells, names, seed=None, primitives=None):
    # every cell twice, as an instance of its model and inlined, on the same inputs
    widest = max(len(cells[name].inputs) for name in names)
    instances = []
    for position, name in enumerate(names):
        cell = cells[name]
        pins = [f".{port}(cell_in[{index}])" for index, port in enumerate(cell.inputs)]
        pins.append(f".{cell.outputs[0]}(cell_out[{position}])")
        instances.append(f"  {name} u_{position} (\n    " + ",\n    ".join(pins) + "\n  );\n")
    header = "module cells_{kind} (\n  input wire [%d:0] cell_in,\n  output wire [%d:0] cell_out\n);\n" % (
        widest - 1, len(names) - 1)
    model = header.format(kind="model") + "".join(instances) + "endmodule\n"
    inlined = Lines()
    lines = (header.format(kind="inline") + "".join(instances) + "endmodule\n").splitlines(keepends=True)
    rewrite(lines, inlined, cells, seed, primitives=primitives)
    return widest, model + "".join(inlined)


def write_check(cells, path):
    names = sorted(cells)
    widest, modules = compared_cells(cells, names)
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
    Path(path).write_text(modules + bench)
    return names


def write_known_check(cells, primitives, seed, path):
    # The known-start flops must be known once the inputs are, and must follow their models
    # on random 0 and 1 inputs from the step at which every model output is known.
    names = sorted(name for name, cell in cells.items() if cell.sequential)
    widest, modules = compared_cells(cells, names, seed, primitives)
    bench = f"""`timescale 1ns / 1ps
module tb_known;
  reg [{widest - 1}:0] stimulus;
  wire [{len(names) - 1}:0] model_out;
  wire [{len(names) - 1}:0] inline_out;
  integer step;
  integer digit;
  integer first;
  integer errors;
  cells_model u_model (.cell_in(stimulus), .cell_out(model_out));
  cells_inline u_inline (.cell_in(stimulus), .cell_out(inline_out));
  initial begin
    errors = 0;
    first = -1;
    stimulus = 0;
    #1;
    if (^inline_out === 1'bx) begin
      $display("unknown after the start: %b", inline_out);
      errors = errors + 1;
    end
    for (step = 0; step < {RANDOM_STEPS}; step = step + 1) begin
      for (digit = 0; digit < {widest}; digit = digit + 1) stimulus[digit] = $urandom % 2;
      #1;
      if (first < 0 && ^model_out !== 1'bx) first = step;
      if (first >= 0 && model_out !== inline_out) begin
        if (errors < 20) $display("differs at step %0d input %b: model %b inline %b", step, stimulus, model_out, inline_out);
        errors = errors + 1;
      end
    end
    if (first < 0) $display("FAIL the models never became known");
    else if (errors == 0) $display("PASS {len(names)} known-start flops, latches and clock gates match their models on %0d random steps", {RANDOM_STEPS} - first);
    else $display("FAIL %0d steps differ", errors);
    $finish;
  end
endmodule
"""
    Path(path).write_text(modules + bench)
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--models", nargs="+", required=True, help="standard-cell model files")
    parser.add_argument("--netlist", help="netlist to read")
    parser.add_argument("--out", required=True, help="netlist or testbench to write")
    parser.add_argument("--check", action="store_true", help="write the cell testbench")
    parser.add_argument("--seed", type=int, help="start every flop and macro word at a 0 or 1 drawn from this seed")
    parser.add_argument("--macros", nargs="*", default=[], help="macro models to copy with a known start")
    parser.add_argument("--macro-out", help="folder for the copied macro models")
    parser.add_argument("--known", help="with --seed, start only the flops whose module/instance matches this pattern")
    parser.add_argument("--top", help="module of the netlist that takes the parameters of its RTL")
    parser.add_argument("--rtl", help="RTL file of that module, for its parameters and their defaults")
    args = parser.parse_args()

    cells = read_cells(args.models)
    if not cells:
        raise SystemExit("no cell found in the models")
    if args.check and args.seed is not None:
        names = write_known_check(cells, read_primitives(args.models), args.seed, args.out)
        print(f"{len(names)} sequential cells in the known-start testbench")
        return 0
    if args.check:
        names = write_check(cells, args.out)
        print(f"{len(names)} cells in the testbench")
        return 0

    if not args.netlist or not Path(args.netlist).is_file():
        raise SystemExit(f"no netlist at {args.netlist}")
    macros = {}
    if args.known is not None and args.seed is None:
        raise SystemExit("--known needs --seed")
    if args.seed is not None and args.known is None:
        if not args.macros or not args.macro_out:
            raise SystemExit("a known start needs the macro models and a folder for their copies")
        Path(args.macro_out).mkdir(parents=True, exist_ok=True)
        for path in args.macros:
            name = Path(path).stem
            macros[name] = known_macro(Path(path).read_text(), name)
    parameters = []
    if args.top or args.rtl:
        if not (args.top and args.rtl):
            raise SystemExit("--top and --rtl go together")
        parameters = rtl_parameters(args.rtl, args.top)
    with open(args.netlist) as source, open(args.out, "w") as target:
        counts, dummy, started = rewrite(source, target, cells, args.seed, macros, read_primitives(args.models),
                                         args.top, parameters, args.known)
    for name, text in macros.items():
        Path(args.macro_out, f"{name}.v").write_text(text)
    inlined = {name: count for name, count in counts.items() if name not in macros}
    print(f"{sum(inlined.values())} instances of {len(inlined)} cells inlined, "
          f"{dummy} unconnected outputs")
    if args.known is not None:
        if not started:
            raise SystemExit(f"no flop matches {args.known}")
        print(f"{started} flops matching {args.known} start from seed {args.seed}")
    elif args.seed is not None:
        macros_started = sum(count for name, count in counts.items() if name in macros)
        print(f"flops and {macros_started} macros start from seed {args.seed}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
