#!/usr/bin/env python3
"""Join synthesized netlists into one file that Icarus can hold in memory.

A module instance per cell costs Icarus about 10 kB while it elaborates, which
puts the whole design beyond one process, so no cell stays a module instance.
A combinational cell becomes one user-defined primitive per output, whose table
is computed from the gate primitives of the cell's ASAP7 model for every input
at 0, 1 and x. A sequential cell is replaced by the primitives of its model,
with the internal nets renamed after the instance.
"""

import argparse
import glob
import itertools
import os
import re
import sys

GATE_LINE = re.compile(r"^(\w+)\s*\((.*)\);$")
MODULE_LINE = re.compile(r"^module\s+(\w+)\s*\(")
INSTANCE_LINE = re.compile(r"^\s+(\w+_ASAP7_75t_R)\s+(\\\S+\s|\S+)\s*\($")
PIN_LINE = re.compile(r"^\s+\.(\w+)\((.*)\),?$")
ATTRIBUTE_LINE = re.compile(r"^\s*\(\*.*\*\)\s*$")
OVERRIDE_LINE = re.compile(r"^\s+(\w+) #\($")
OVERRIDE_END = re.compile(r"^\s+\) (\\\S+\s|\S+)\s*\($")
NOTIFIER = "hv_gl_notifier"


def names(declaration):
    return [name.strip() for name in declaration.split(None, 1)[1].rstrip(";").split(",")]


def read_models(cell_dir):
    """Return the function of every cell model by cell name, and the text of the
    primitives that the sequential models use."""
    paths = sorted(glob.glob(os.path.join(cell_dir, "asap7sc7p5t_*.v")))
    if not paths:
        sys.exit(f"no ASAP7 cell models in {cell_dir}")
    models = {}
    primitives = []
    for path in paths:
        model = None
        in_primitive = False
        in_timing = False
        for line in open(path):
            stripped = line.strip()
            match = MODULE_LINE.match(stripped)
            if match:
                model = {"name": match.group(1), "inputs": [], "outputs": [], "wires": [],
                         "gates": [], "sequential": False}
                in_timing = False
                continue
            if model is None:
                # the primitives come with include guards, which are kept
                if stripped.startswith(("`ifdef _udp_def", "primitive ")):
                    in_primitive = True
                if in_primitive:
                    primitives.append(line)
                if stripped == "`endif":
                    in_primitive = False
                continue
            if stripped == "endmodule":
                models[model["name"]] = model
                model = None
                continue
            if stripped == "// Timing":
                in_timing = True
            if in_timing or not stripped or stripped.startswith("//"):
                continue

            # Icarus ignores timing checks and connects their delayed signals to
            # the originals, so the originals are used directly
            if re.fullmatch(r"wire delayed_\w+(, delayed_\w+)*;", stripped):
                continue
            stripped = re.sub(r"\bdelayed_(\w+)", r"\1", stripped)

            if stripped.startswith("input "):
                model["inputs"] += names(stripped)
            elif stripped.startswith("output "):
                model["outputs"] += names(stripped)
            elif stripped == "reg notifier;":
                model["sequential"] = True
            elif stripped.startswith("wire "):
                model["wires"] += names(stripped)
            else:
                match = GATE_LINE.match(stripped)
                if not match:
                    sys.exit(f"{path}: cannot read '{stripped}' in {model['name']}")
                terms = [term.strip() for term in match.group(2).split(",")]
                model["gates"].append((match.group(1), terms[0], terms[1:]))
                if match.group(1) not in ("and", "or", "not", "buf"):
                    model["sequential"] = True
    return models, "".join(primitives)


def truth_table(model, output):
    drivers = {net: (gate, terms) for gate, net, terms in model["gates"]}

    def value(net, levels, depth=0):
        if net in levels:
            return levels[net]
        if net in ("1'b0", "1'b1"):
            return net[-1]
        if depth > 64 or net not in drivers:
            sys.exit(f"{model['name']}: cannot evaluate {net}")
        gate, terms = drivers[net]
        operands = [value(term, levels, depth + 1) for term in terms]
        if gate == "not":
            return {"0": "1", "1": "0"}.get(operands[0], "x")
        if gate == "buf":
            return {"0": "0", "1": "1"}.get(operands[0], "x")
        dominant, other = ("0", "1") if gate == "and" else ("1", "0")
        if dominant in operands:
            return dominant
        return other if all(operand == other for operand in operands) else "x"

    # a primitive reads z as x, as the gates do, so 0, 1 and x cover every input
    rows = []
    for levels in itertools.product("01x", repeat=len(model["inputs"])):
        rows.append(" ".join(levels) + " : " + value(output, dict(zip(model["inputs"], levels))) + ";")
    return rows


def primitive_name(cell, output):
    return f"hv_gl_{cell}_{output}"


def write_primitives(out, model):
    if model["sequential"] or not model["inputs"]:
        return
    for output in model["outputs"]:
        out.write(f"primitive {primitive_name(model['name'], output)} ({', '.join([output] + model['inputs'])});\n")
        out.write(f"  output {output};\n")
        out.write(f"  input {', '.join(model['inputs'])};\n")
        out.write("  table\n")
        for row in truth_table(model, output):
            out.write(f"    {row}\n")
        out.write("  endtable\nendprimitive\n\n")


class Rewriter:
    def __init__(self, models, out):
        self.models = models
        self.out = out
        self.used = set()
        self.cells = 0
        self.overrides = 0

    def connection(self, pins, name):
        text = pins.get(name, "").strip()
        return text + " " if text else None

    def combinational(self, model, pins):
        inputs = [self.connection(pins, name) or "1'bz" for name in model["inputs"]]
        for output in model["outputs"]:
            target = self.connection(pins, output)
            if target is None:
                continue
            if model["inputs"]:
                self.out.write(f"  {primitive_name(model['name'], output)} ({', '.join([target] + inputs)});\n")
            else:
                self.out.write(f"  buf ({target}, 1'b{truth_table(model, output)[0][-2]});\n")

    def sequential(self, model, pins):
        prefix = f"hv_gl_{self.cells}_"
        local = {wire: prefix + wire for wire in model["wires"]}
        for name in model["inputs"]:
            local[name] = self.connection(pins, name) or "1'bz"
        for name in model["outputs"]:
            local[name] = self.connection(pins, name) or prefix + name
        local["notifier"] = NOTIFIER
        wires = [local[name] for name in model["wires"] + model["outputs"] if local[name].startswith(prefix)]
        self.out.write(f"  wire {', '.join(wires)};\n")
        for gate, target, terms in model["gates"]:
            terminals = ", ".join(local.get(term, term) for term in [target] + terms)
            self.out.write(f"  {gate} ({terminals});\n")

    def rewrite(self, path):
        pending = None
        header = False
        override = None
        with open(path) as netlist:
            for line in netlist:
                # A unit netlist has no parameters, and the parameters it was made
                # with are compared with these overrides when the design is linked
                # for timing, so the overrides are dropped.
                if override is not None:
                    match = OVERRIDE_END.match(line)
                    if match:
                        self.out.write(f"  {override} {match.group(1)}(\n")
                        self.overrides += 1
                        override = None
                    continue
                match = OVERRIDE_LINE.match(line)
                if match:
                    override = match.group(1)
                    continue
                if pending is not None:
                    match = PIN_LINE.match(line)
                    if match:
                        pending[1][match.group(1)] = match.group(2)
                        continue
                    if line.strip() != ");":
                        sys.exit(f"{path}: unexpected line in a cell of type {pending[0]['name']}: {line.rstrip()}")
                    model, pins = pending
                    (self.sequential if model["sequential"] else self.combinational)(model, pins)
                    pending = None
                    continue
                if ATTRIBUTE_LINE.match(line):
                    continue
                match = INSTANCE_LINE.match(line)
                if match:
                    if match.group(1) not in self.models:
                        sys.exit(f"{path}: no model for cell {match.group(1)}")
                    self.cells += 1
                    self.used.add(match.group(1))
                    pending = (self.models[match.group(1)], {})
                    continue
                self.out.write(line)

                # one notifier per module serves every flop, because nothing drives it
                if line.startswith("module "):
                    header = True
                if header and line.rstrip().endswith(");"):
                    self.out.write(f"  reg {NOTIFIER};\n")
                    header = False
        if pending is not None or override is not None:
            sys.exit(f"{path}: the netlist ends inside an instance")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cells", required=True, help="folder of the ASAP7 cell models")
    parser.add_argument("--library", required=True, help="primitives to write")
    parser.add_argument("--output", required=True, help="joined netlist to write")
    parser.add_argument("netlists", nargs="+")
    args = parser.parse_args()

    missing = [path for path in args.netlists if not os.path.isfile(path)]
    if missing:
        sys.exit("missing netlists: " + " ".join(missing))
    models, primitives = read_models(args.cells)

    with open(args.output + ".tmp", "w") as out:
        rewriter = Rewriter(models, out)
        for path in args.netlists:
            before = rewriter.cells
            rewriter.rewrite(path)
            print(f"{path}: {rewriter.cells - before} cells")
    with open(args.library, "w") as out:
        out.write(primitives)
        for cell in sorted(rewriter.used):
            write_primitives(out, models[cell])
    os.replace(args.output + ".tmp", args.output)
    print(f"{rewriter.cells} cells of {len(rewriter.used)} types in {len(args.netlists)} netlists, "
          f"parameters dropped from {rewriter.overrides} instances")


if __name__ == "__main__":
    main()
