"""Write a Yosys gate netlist with every standard cell replaced by its Liberty function.

Each combinational cell becomes one continuous assignment and each flop one
always block on the nets of the instance, so Verilator sees one statement per
cell and no cell ports. Macros and other modules outside the Liberty files are
kept as instances.
"""

import argparse
import re
import sys
from pathlib import Path

from liberty_cells import LibertyError, cell_model, open_text, parse_groups

INSTANCE = re.compile(r"^\s*([A-Za-z_]\w*)\s+(\\\S+|[A-Za-z_]\w*)\s*\(\s*$")
CONNECTION = re.compile(r"^\s*\.([A-Za-z_]\w*)\s*\((.*)\)\s*,?\s*$")
IDENTIFIER = re.compile(r"(?<!['\w\\])[A-Za-z_]\w*")
MODULE = re.compile(r"^\s*module\s+([A-Za-z_]\w*)\s*\(")
PORT = re.compile(r"^\s*(input|output|inout)\b[^;]*?([A-Za-z_]\w*)\s*;")


def load_models(libraries):
    models = {}
    for path in libraries:
        with open_text(path) as text:
            root = parse_groups(text.read())
        for library in root[3]:
            for cell in library[3]:
                if cell[0] == "cell":
                    model, _ = cell_model(cell)
                    if model is not None:
                        models[model.name] = model
    return models


def net_text(expression):
    # an escaped identifier ends at white space
    expression = expression.strip()
    return expression + " " if expression.startswith("\\") else expression


def substitute(line, names):
    return IDENTIFIER.sub(lambda match: names.get(match.group(0), match.group(0)), line)


def inline_instance(model, instance, connections, out):
    """Statements of one cell instance on its nets."""
    names = {pin: net_text(net) for pin, net in connections.items() if net.strip()}
    missing = [pin for pin in model.inputs if pin not in names]
    if missing:
        raise LibertyError(f"{instance}: input pins {missing} not connected")
    outputs = list(model.outputs)

    # a state read directly by a connected output is kept in that output's net
    for state in model.states:
        direct = next((pin for pin, function in outputs if function == state and pin in names), None)
        if direct is not None:
            names[state] = names[direct]
            outputs = [(pin, function) for pin, function in outputs if pin != direct]
        else:
            name = instance.rstrip() + "$" + state
            names[state] = net_text(name if name.startswith("\\") else "\\" + name)
            out.write(f"  logic {names[state]};\n")

    for line in model.body:
        out.write(substitute(line, names) + "\n")
    for pin, function in outputs:
        if pin in names:
            out.write(f"  assign {names[pin]} = {substitute(function, names)};\n")


def inline_netlist(netlist, models, out, top=None, suffix=""):
    """Stream the netlist to out, with suffix added to the name of module top.

    Return the count of cells inlined, the other instances, and the port declarations of every
    module.
    """
    inlined = 0
    kept = {}
    ports = {}
    module = None
    with open(netlist) as text:
        lines = iter(text)
        for line in lines:
            stripped = line.strip()
            if stripped.startswith("(*") and stripped.endswith("*)"):
                continue
            header = MODULE.match(line)
            if header:
                module = header.group(1)
                ports[module] = []
                out.write(line.replace(module, module + suffix, 1) if module == top else line)
                continue
            port = PORT.match(line)
            if port and module is not None:
                ports[module].append((port.group(2), stripped))
            # every net may be driven by a procedural flop statement
            if re.match(r"^\s*wire\b", line):
                out.write(re.sub(r"^(\s*)wire\b", r"\1logic", line))
                continue
            match = INSTANCE.match(line)
            if not match or match.group(1) == "assign":
                # Yosys writes an instance over several lines, and one written otherwise would
                # pass through here and leave the simulator without its module
                first = stripped.split("(")[0].split()
                if first and first[0] in models:
                    raise LibertyError(f"cell instance not in the form Yosys writes: {stripped[:80]!r}")
                out.write(line)
                continue
            cell, instance = match.groups()
            if cell not in models:
                kept[cell] = kept.get(cell, 0) + 1
                out.write(line)
                continue
            connections = {}
            for body in lines:
                if body.strip() == ");":
                    break
                connection = CONNECTION.match(body)
                if not connection:
                    raise LibertyError(f"{instance}: cannot read connection {body.strip()!r}")
                connections[connection.group(1)] = connection.group(2)
            else:
                raise LibertyError(f"{instance}: netlist ends inside the instance")
            inline_instance(models[cell], instance, connections, out)
            inlined += 1
    return inlined, kept, ports


def write_wrapper(module, suffix, ports, out):
    """A module of the netlist's name that holds the inlined module, so that a simulator option
    naming the module's signals reaches its ports alone."""
    names = [name for name, _ in ports]
    out.write(f"module {module} (\n" + ",\n".join(f"    {name}" for name in names) + "\n);\n")
    out.write("".join(f"  {declaration}\n" for _, declaration in ports))
    out.write(f"  {module}{suffix} u_cells (\n")
    out.write(",\n".join(f"      .{name}({name})" for name in names) + "\n  );\nendmodule\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--provided", action="append", default=[], help="a module the netlist takes from another file")
    parser.add_argument("--top", help="module kept as a wrapper of its ports, around the inlined module")
    parser.add_argument("liberty", nargs="+", type=Path)
    args = parser.parse_args()

    models = load_models(args.liberty)
    args.out.parent.mkdir(parents=True, exist_ok=True)
    with open(args.out, "w") as out:
        out.write(f"// Generated by dv/gate/inline_cells.py from {args.netlist.name} and the ASAP7 Liberty files.\n")
        suffix = "_cells" if args.top else ""
        inlined, kept, ports = inline_netlist(args.netlist, models, out, args.top, suffix)
        if args.top:
            if not ports.get(args.top):
                print(f"no module {args.top} with ports in {args.netlist}")
                return 1
            write_wrapper(args.top, suffix, ports[args.top], out)
    print(f"{inlined} cells inlined into {args.out}")
    unknown = {cell: count for cell, count in kept.items() if cell not in args.provided}
    for cell, count in sorted(kept.items()):
        print(f"kept as instances: {count} x {cell}")
    if unknown:
        print(f"no model for {sorted(unknown)}")
        return 1
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except LibertyError as error:
        print(f"inline_cells: {error}")
        sys.exit(1)
