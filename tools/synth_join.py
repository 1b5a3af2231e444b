#!/usr/bin/env python3
"""Whole-block netlist from the top level and the unit netlists."""

import argparse
import gzip
import pathlib
import re
import sys

MODULE = re.compile(r"^module\s+\\?([A-Za-z_][\w$]*)\s*\(")
DECLARATION = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([^;]+);")
INSTANCE = re.compile(r"^\s+\\?([A-Za-z_][\w$]*)\s+(?:\\\S+|[A-Za-z_][\w$]*)\s*\($")
LIBRARY_CELL = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")


class JoinError(Exception):
    pass


def modules_of(path):
    """Each module of a netlist as (name, lines)."""
    name, lines = None, []
    with open(path, errors="replace") as handle:
        for line in handle:
            if name is None:
                match = MODULE.match(line)
                if match:
                    name, lines = match.group(1), [line]
                elif line.strip() and not line.lstrip().startswith(("/*", "//")):
                    raise JoinError(f"{path}: text outside a module: {line.strip()[:80]!r}")
                continue
            lines.append(line)
            if line.strip() == "endmodule":
                yield name, lines
                name, lines = None, []
    if name is not None:
        raise JoinError(f"{path}: module {name} has no endmodule")


def ports_of(lines):
    """Direction and width of each port, from the declarations."""
    ports = {}
    for line in lines[1:]:
        match = DECLARATION.match(line)
        if not match:
            continue
        direction, high, low, names = match.groups()
        width = abs(int(high) - int(low)) + 1 if high is not None else 1
        for port in names.split(","):
            ports[port.strip()] = (direction, width)
    return ports


def instances_of(lines):
    return {match.group(1) for match in map(INSTANCE.match, lines) if match}


def library_cells(paths):
    cells = set()
    for path in paths:
        opener = gzip.open if path.suffix == ".gz" else open
        with opener(path, "rt", errors="replace") as handle:
            for line in handle:
                match = LIBRARY_CELL.match(line)
                if match:
                    cells.add(match.group(1))
    return cells


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top-netlist", type=pathlib.Path, required=True)
    parser.add_argument("--unit-dir", type=pathlib.Path, required=True,
                        help="folder with <unit>/<unit>.v for each unit")
    parser.add_argument("--lib", type=pathlib.Path, nargs="+", required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    partial = args.out.with_name(args.out.name + ".partial")
    args.out.unlink(missing_ok=True)
    defined = {}
    instantiated = {}
    stand_ins = {}
    try:
        cells = library_cells(args.lib)
        if not cells:
            raise JoinError("no cells in the libraries")
        with open(partial, "w") as out:
            # Top level without the stand-ins of the units
            print(f"synth: joining {args.top_netlist}")
            out.write(f"// {args.top_netlist}\n")
            for name, lines in modules_of(args.top_netlist):
                if name in args.units:
                    if instances_of(lines) != {f"{name}_box"}:
                        raise JoinError(f"{args.top_netlist}: {name} is not a stand-in")
                    stand_ins[name] = ports_of(lines)
                    continue
                defined.setdefault(name, []).append(args.top_netlist)
                instantiated[name] = instances_of(lines)
                out.writelines(lines)
            missing = sorted(set(args.units) - set(stand_ins))
            if missing:
                raise JoinError(f"{args.top_netlist} lacks the stand-ins of {', '.join(missing)}")

            # Each unit's netlist, whose ports must be those of its stand-in
            for unit in args.units:
                path = args.unit_dir / unit / f"{unit}.v"
                print(f"synth: joining {path}")
                out.write(f"// {path}\n")
                found = False
                for name, lines in modules_of(path):
                    defined.setdefault(name, []).append(path)
                    instantiated[name] = instances_of(lines)
                    if name == unit:
                        found = True
                        if ports_of(lines) != stand_ins[unit]:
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
        unknown = sorted(set().union(*instantiated.values()) - set(defined) - cells)
        if unknown:
            raise JoinError("instances of no module or library cell: " + ", ".join(unknown[:10]))
        partial.rename(args.out)
    except (JoinError, OSError) as error:
        partial.unlink(missing_ok=True)
        print(f"synth: FAIL, joining the netlists: {error}")
        return 1

    print(f"synth: {len(defined)} modules, each once, in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
