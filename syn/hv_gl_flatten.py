#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from pathlib import Path

# the same forms that hv_sta_linked.tcl reads
BOX = re.compile(r"(\S+) #\(\n((?:\s+\.\w+\([^()\n]*\),?\n)*)\s*\) (\S+) \(")
BOX_PARAMS = re.compile(r"\s#\(\n(?:\s+\.\w+\([^()\n]*\),?\n)*\s*\)")
PROBE = re.compile(r"\n  (\S+) (?:#\(\n((?:\s+\.\w+\([^()\n]*\),?\n)*)\s*\) )?unit \(")
PARAM = re.compile(r"\.(\w+)\(([^()\n]*)\)")
MODULE = re.compile(r"^module (\S+)\(", re.MULTILINE)

FLATTEN = """read_rtlil {cells}
read_verilog {source}
hierarchy -top {module}
flatten
opt_clean -purge
write_verilog -noattr {output}
"""


def fail(message):
    sys.exit(f"hv_gl_flatten: {message}")


def params(body):
    return dict(PARAM.findall(body or ""))


def design_name(netlist):
    # results/<platform>/<design>/<variant>/1_2_yosys.v
    return netlist.parent.parent.name


def write_if_changed(path, text):
    if not path.exists() or path.read_text() != text:
        path.write_text(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=Path)
    parser.add_argument("cells", type=Path)
    parser.add_argument("top", type=Path)
    parser.add_argument("units", type=Path, nargs="*")
    args = parser.parse_args()

    netlists = [args.top] + args.units
    for netlist in netlists:
        if not netlist.is_file():
            fail(f"missing netlist {netlist}, made by make synth")

    # parameters each unit netlist was made with
    failures = []
    made_with = {}
    for netlist in args.units:
        record = netlist.parent / "hv_params.v"
        if not record.is_file():
            failures.append(f"{netlist}: no parameter record {record}")
            continue
        if record.stat().st_mtime > netlist.stat().st_mtime:
            failures.append(f"{netlist}: parameter record {record} is newer than the netlist")
            continue
        probes = PROBE.findall(record.read_text())
        if len(probes) != 1:
            failures.append(f"{netlist}: cannot read the parameters from {record}")
            continue
        module, body = probes[0]
        if module in made_with:
            failures.append(f"{netlist}: a second netlist of {module}, after {made_with[module][0]}")
            continue
        made_with[module] = (netlist, params(body))

    # every black box must match the netlist linked for it, and loses its parameters,
    # which the unit netlists no longer declare
    args.out.mkdir(parents=True, exist_ok=True)
    sources = {}
    modules = {}
    for netlist in netlists:
        text = netlist.read_text()
        found = MODULE.search(text)
        if not found:
            fail(f"{netlist}: no module")
        modules[netlist] = found.group(1)
        boxes = BOX.findall(text) if " #(\n" in text else []
        for module, body, instance in boxes:
            instance = instance.lstrip("\\")
            if module not in made_with:
                failures.append(f"{netlist}: {instance} ({module}) has parameters but no linked netlist with a record")
                continue
            linked, made = made_with[module]
            wanted = params(body)
            for name in sorted(set(wanted) | set(made)):
                if wanted.get(name, "absent") != made.get(name, "absent"):
                    failures.append(f"{netlist}: {instance} ({module}) has {name} {wanted.get(name, 'absent')}, "
                                    f"but {linked} was made with {made.get(name, 'absent')}")
        if boxes:
            copy = args.out / "boxes" / f"{design_name(netlist)}.v"
            copy.parent.mkdir(exist_ok=True)
            write_if_changed(copy, BOX_PARAMS.sub("", text))
            sources[netlist] = copy
        else:
            sources[netlist] = netlist
    if failures:
        fail("parameter check failed:\n" + "\n".join(failures))

    # one module per netlist with the cell functions flattened into it, one Yosys run at a
    # time because the largest take 4 GB
    for netlist in netlists:
        source = sources[netlist]
        output = args.out / f"{design_name(netlist)}.v"
        newest = max(source.stat().st_mtime, args.cells.stat().st_mtime)
        if output.exists() and output.stat().st_mtime >= newest:
            continue
        script = args.out / f"{design_name(netlist)}.ys"
        partial = output.with_suffix(".v.part")
        script.write_text(FLATTEN.format(cells=args.cells.resolve(), source=source.resolve(),
                                         module=modules[netlist], output=partial.resolve()))
        log = output.with_suffix(".log")
        run = subprocess.run(["yosys", "-q", "-l", str(log), "-s", str(script)], stdout=subprocess.DEVNULL)
        if run.returncode != 0:
            fail(f"yosys failed on {netlist}, see {log}")
        partial.replace(output)
        print(f"flattened {netlist}")


if __name__ == "__main__":
    main()
