#!/usr/bin/env python3
"""Black-box stand-ins of the units for the top-level synthesis."""

# gatesyn refuses a black box that takes a type parameter (SV-037), and the
# top passes type parameters to most units. Each unit is therefore replaced by
# a module of its own name and parameters whose only content is a box with
# plain vector ports (<unit>_box). The stand-ins are kept with their ports, and
# synth_join.py puts the unit netlists in their place.

import argparse
import json
import pathlib
import re
import sys

MODULE = re.compile(r"^\s*module\s+(\w+)", re.MULTILINE)


class BoxError(Exception):
    pass


def read_list(path):
    files = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#") and not line.startswith("//"):
            files.append(line)
    return files


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.DOTALL)
    return re.sub(r"//[^\n]*", "", text)


def header_of(text, unit):
    """Imports and parameter list of the unit's declaration, as written."""
    text = strip_comments(text)
    start = re.search(r"\bmodule\s+" + re.escape(unit) + r"\b", text)
    if not start:
        raise BoxError(f"no declaration of {unit}")
    position = start.end()
    hash_mark = text.find("#", position)
    port_open = text.find("(", position)
    if hash_mark < 0 or hash_mark > port_open:
        return text[position:port_open].strip(), ""
    imports = text[position:hash_mark].strip()
    open_paren = text.index("(", hash_mark)
    depth = 0
    for index in range(open_paren, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                lines = text[open_paren + 1:index].strip().splitlines()
                return imports, "\n".join(line for line in lines if line.strip())
    raise BoxError(f"unbalanced parameter list of {unit}")


def port_lines(ports, unit):
    lines = []
    for name, port in ports.items():
        direction = port["direction"]
        if direction not in ("input", "output"):
            raise BoxError(f"{unit}: port {name} is {direction}")
        if port.get("upto") or port.get("offset", 0) or port.get("signed"):
            raise BoxError(f"{unit}: port {name} is not a plain [n-1:0] vector")
        width = len(port["bits"])
        vector = f"[{width - 1}:0] " if width > 1 else ""
        lines.append(f"    {direction} logic {vector}{name}")
    return lines


def stand_in(unit, imports, parameters, ports):
    declarations = port_lines(ports, unit)
    connections = [f"      .{name}({name})" for name in ports]
    text = [f"module {unit}_box ("]
    text.append(",\n".join(declarations))
    text.append(");\nendmodule\n")
    text.append(f"module {unit}")
    if imports:
        text.append(f"  {imports}")
    if parameters:
        text.append(f"#(\n    {parameters}\n)")
    text.append("(")
    text.append(",\n".join(declarations))
    text.append(");")
    text.append(f"  {unit}_box u_box (")
    text.append(",\n".join(connections))
    text.append("  );")
    text.append("endmodule\n")
    return "\n".join(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ports", type=pathlib.Path, required=True,
                        help="ports of the units at their default parameters (JSON)")
    parser.add_argument("--list", type=pathlib.Path, required=True, help="file list of the RTL")
    parser.add_argument("--out", type=pathlib.Path, required=True, help="folder for boxes.sv and sources.f")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    try:
        modules = json.loads(args.ports.read_text())["modules"]
        files = read_list(args.list)
        boxes = []
        replaced = set()
        for unit in args.units:
            if unit not in modules:
                raise BoxError(f"{args.ports} has no ports of {unit}")
            sources = [name for name in files if pathlib.Path(name).stem == unit]
            if len(sources) != 1:
                raise BoxError(f"{args.list} has {len(sources)} files named {unit}")
            text = pathlib.Path(sources[0]).read_text()
            declared = MODULE.findall(strip_comments(text))
            if declared != [unit]:
                raise BoxError(f"{sources[0]} declares {', '.join(declared) or 'nothing'}, "
                               f"not {unit} alone")
            imports, parameters = header_of(text, unit)
            boxes.append(stand_in(unit, imports, parameters, modules[unit]["ports"]))
            replaced.add(sources[0])
    except (BoxError, OSError, KeyError, ValueError) as error:
        print(f"synth: FAIL, stand-ins of the units: {error}")
        return 1

    # Sources of the top: the file list without the units, then the stand-ins
    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / "boxes.sv").write_text("// Stand-ins of the units\n\n" + "\n".join(boxes))
    kept = [name for name in files if name not in replaced]
    (args.out / "sources.f").write_text("\n".join(kept + [str(args.out / "boxes.sv")]) + "\n")
    print(f"synth: {len(boxes)} units stand as black boxes in {args.out / 'boxes.sv'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
