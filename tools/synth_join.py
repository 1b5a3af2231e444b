#!/usr/bin/env python3
"""Whole-block netlist from the top level and the unit netlists."""

import argparse
import gzip
import pathlib
import re
import sys

MODULE = re.compile(r"^module\s+\\?([A-Za-z_][\w$]*)\s*\((.*)$")
DECLARATION = re.compile(
    r"^\s*(input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s+)?"
    r"((?:\\\S+ |[A-Za-z_][\w$]*)(?:\s*,\s*(?:\\\S+ |[A-Za-z_][\w$]*))*)\s*;$")
INSTANCE = re.compile(r"^\s+\\?([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
PIN = re.compile(r"^\s+\.(\\\S+ |[A-Za-z_][\w$]*)\((.*)\)(,?)$")
ASSIGN = re.compile(r"^\s*assign\s+[^;]+;$")
COMMENT = re.compile(r"^\s*(//.*|/\*.*\*/)$")
NAME = re.compile(r"\\\S+ ?|[A-Za-z_][\w$]*")
BIT = re.compile(r"^(\\\S+ |[A-Za-z_][\w$]*)\s*\[(\d+)\]$")
RANGE = re.compile(r"^(\\\S+ |[A-Za-z_][\w$]*)\s*\[(\d+):(\d+)\]$")
CONSTANT = re.compile(r"^(\d+)'[bBhHdDoO][0-9a-fA-FxXzZ_]+$")
LIBRARY_CELL = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
UNIT_CELLS = re.compile(r"\[FLOW-040\] (\d+) cells, ")
LIBRARY_INSTANCE = {"pins": None}


class JoinError(Exception):
    pass


class Module:
    def __init__(self, name):
        self.name = name
        self.order = []
        self.ports = {}
        self.cells = 0
        self.children = {}


def bare(name):
    return name.strip()


def port_names(header):
    return [bare(port) for port in NAME.findall(header[:header.rindex(")")])]


def width_of(expression, nets, where):
    """Bits of a connection, from the nets declared in its module."""
    expression = expression.strip()
    if not expression:
        return 0
    if expression.startswith("{"):
        if not expression.endswith("}"):
            raise JoinError(f"{where}: cannot read connection {expression[:80]!r}")
        return sum(width_of(part, nets, where) for part in expression[1:-1].split(","))
    constant = CONSTANT.match(expression)
    if constant:
        return int(constant.group(1))
    bit = BIT.match(expression)
    if bit:
        name, index = bare(bit.group(1)), int(bit.group(2))
        if name not in nets or not min(nets[name][1:]) <= index <= max(nets[name][1:]):
            raise JoinError(f"{where}: {expression} is not a declared bit")
        return 1
    span = RANGE.match(expression)
    if span:
        name, high, low = bare(span.group(1)), int(span.group(2)), int(span.group(3))
        if name not in nets:
            raise JoinError(f"{where}: {name} is not declared")
        return abs(high - low) + 1
    name = NAME.fullmatch(expression + (" " if expression.startswith("\\") else ""))
    if name and bare(expression) in nets:
        return nets[bare(expression)][0]
    raise JoinError(f"{where}: cannot read connection {expression[:80]!r}")


def modules_of(path, cells, wanted):
    """Each module of a netlist as (Module, lines); instances of modules go to wanted."""
    module, lines, nets, instance = None, [], {}, None
    header = None
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()

            # Outside a module only comments
            if module is None:
                match = MODULE.match(line)
                if match:
                    module, lines, nets = Module(match.group(1)), [line], {}
                    header = match.group(2)
                    if header.rstrip().endswith(");"):
                        module.order, header = port_names(header), None
                elif text and not COMMENT.match(line):
                    raise JoinError(f"{path}:{number}: text outside a module: {text[:80]!r}")
                continue
            lines.append(line)

            # Port list of the header over several lines
            if header is not None:
                header += " " + text
                if text.endswith(");"):
                    module.order, header = port_names(header), None
                continue

            # Pins of the open instance
            if instance is not None:
                if text == ");":
                    if instance["pins"] is not None:
                        wanted.append(instance)
                    instance = None
                    continue
                pin = PIN.match(line.rstrip("\n"))
                if not pin:
                    raise JoinError(f"{path}:{number}: cannot read line {text[:80]!r}")
                if instance["pins"] is not None:
                    name = bare(pin.group(1))
                    if name in instance["pins"]:
                        raise JoinError(f"{path}:{number}: pin {name} connected twice")
                    instance["pins"][name] = width_of(pin.group(2), nets, f"{path}:{number}")
                continue

            if text == "endmodule":
                if not module.order or sorted(module.order) != sorted(module.ports):
                    raise JoinError(f"{path}: the port list of {module.name} does not match "
                                    "its declarations")
                yield module, lines
                module, lines, nets = None, [], {}
                continue
            if not text or COMMENT.match(line) or ASSIGN.match(line):
                continue
            declaration = DECLARATION.match(line)
            if declaration:
                kind, high, low, names = declaration.groups()
                width = abs(int(high) - int(low)) + 1 if high is not None else 1
                span = (int(high), int(low)) if high is not None else (0, 0)
                for name in map(bare, NAME.findall(names)):
                    nets[name] = (width,) + span
                    if kind != "wire":
                        module.ports[name] = (kind, width)
                continue
            match = INSTANCE.match(line)
            if match:
                cell = match.group(1)
                if cell in cells:
                    module.cells += 1
                    instance = LIBRARY_INSTANCE
                    continue
                module.children[cell] = module.children.get(cell, 0) + 1
                instance = {"cell": cell, "name": match.group(2), "parent": module.name,
                            "where": f"{path}:{number}", "pins": {}}
                continue
            raise JoinError(f"{path}:{number}: cannot read line {text[:80]!r}")
    if module is not None:
        raise JoinError(f"{path}: module {module.name} has no endmodule")


def library_cells(paths):
    cells = set()
    for path in paths:
        opener = gzip.open if path.suffix == ".gz" else open
        found = 0
        with opener(path, "rt", errors="replace") as handle:
            for line in handle:
                match = LIBRARY_CELL.match(line)
                if match:
                    cells.add(match.group(1))
                    found += 1
        if not found:
            raise JoinError(f"no cells in {path}")
    return cells


def cells_below(name, modules, seen=()):
    """Library cells of a module with every copy of its submodules."""
    if name in seen:
        raise JoinError(f"module {name} holds itself")
    module = modules[name]
    return module.cells + sum(copies * cells_below(child, modules, seen + (name,))
                              for child, copies in module.children.items())


def check_pins(instances, modules):
    """Every pin of a module instance a port of the same width, every input connected."""
    for instance in instances:
        module = modules.get(instance["cell"])
        if module is None:
            continue
        label = f"{instance['where']}: {instance['cell']} {instance['name']}"
        for pin, width in instance["pins"].items():
            if pin not in module.ports:
                raise JoinError(f"{label} connects {pin}, which is no port of {module.name}")
            if width and width != module.ports[pin][1]:
                raise JoinError(f"{label} connects {width} bits to {pin}, a port of "
                                f"{module.ports[pin][1]} bits")
        for port, (direction, _) in module.ports.items():
            if direction != "output" and not instance["pins"].get(port):
                raise JoinError(f"{label} leaves the input {port} open")


def unit_cell_count(folder, unit):
    log = folder / "synth.log"
    if not log.is_file():
        raise JoinError(f"{log} is missing")
    counts = UNIT_CELLS.findall(log.read_text(errors="replace"))
    if len(counts) != 1:
        raise JoinError(f"{log} has {len(counts)} result lines (FLOW-040), not one")
    return int(counts[0])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top-netlist", type=pathlib.Path, required=True)
    parser.add_argument("--unit-dir", type=pathlib.Path, required=True,
                        help="folder with <unit>/<unit>.v for each unit")
    parser.add_argument("--lib", type=pathlib.Path, nargs="+", required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    top = args.top_netlist.stem
    partial = args.out.with_name(args.out.name + ".partial")
    args.out.unlink(missing_ok=True)
    defined = {}
    modules = {}
    instances = []
    stand_ins = {}
    try:
        if len(set(args.units)) != len(args.units) or top in args.units:
            raise JoinError("a unit is named twice or as the top level")
        cells = library_cells(args.lib)
        with open(partial, "w") as out:
            # Top level without the stand-ins of the units
            print(f"synth: joining {args.top_netlist}")
            out.write(f"// {args.top_netlist}\n")
            top_instances = []
            for module, lines in modules_of(args.top_netlist, cells, top_instances):
                if module.name in args.units:
                    if module.cells or module.children != {f"{module.name}_box": 1}:
                        raise JoinError(f"{args.top_netlist}: {module.name} is not a stand-in")
                    stand_ins[module.name] = module
                    continue
                defined.setdefault(module.name, []).append(args.top_netlist)
                modules[module.name] = module
                out.writelines(lines)
            instances += [instance for instance in top_instances
                          if instance["parent"] not in stand_ins]
            missing = sorted(set(args.units) - set(stand_ins))
            if missing:
                raise JoinError(f"{args.top_netlist} lacks the stand-ins of {', '.join(missing)}")
            if top not in modules:
                raise JoinError(f"{args.top_netlist} has no module {top}")

            # Each unit's netlist, whose ports must be those of its stand-in
            for unit in args.units:
                path = args.unit_dir / unit / f"{unit}.v"
                print(f"synth: joining {path}")
                out.write(f"// {path}\n")
                found = False
                for module, lines in modules_of(path, cells, instances):
                    defined.setdefault(module.name, []).append(path)
                    modules[module.name] = module
                    if module.name == unit:
                        found = True
                        if module.ports != stand_ins[unit].ports:
                            raise JoinError(f"{path}: the ports of {unit} differ from those "
                                            "that the top level connects")
                    out.writelines(lines)
                if not found:
                    raise JoinError(f"{path} has no module {unit}")

        # Every module once, and every instance a module or a library cell
        twice = {name: paths for name, paths in defined.items() if len(paths) > 1}
        if twice:
            for name, paths in sorted(twice.items()):
                print(f"synth: module {name} is defined in " + ", ".join(map(str, paths)))
            raise JoinError(f"{len(twice)} module names are defined more than once")
        unknown = sorted({instance["cell"] for instance in instances} - set(modules))
        if unknown:
            raise JoinError("instances of no module or library cell: " + ", ".join(unknown[:10]))
        check_pins(instances, modules)

        # Each unit in the top level, and as many cells as its synthesis gave
        for unit in args.units:
            if not any(instance["cell"] == unit for instance in instances):
                raise JoinError(f"{top} holds no {unit}")
            count = cells_below(unit, modules)
            expected = unit_cell_count(args.unit_dir / unit, unit)
            if count != expected:
                raise JoinError(f"{unit}.v holds {count:,} cells, its synthesis gave "
                                f"{expected:,}")
        partial.rename(args.out)
    except (JoinError, OSError) as error:
        partial.unlink(missing_ok=True)
        print(f"synth: FAIL, joining the netlists: {error}")
        return 1

    print(f"synth: {len(defined)} modules, each once, {cells_below(top, modules):,} cells "
          f"in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
