#!/usr/bin/env python3
"""Modules of a netlist for the proof of one part."""

import argparse
import re
import sys

MODULE = re.compile(r"^module\s+\\?([A-Za-z_][\w$]*)")


def variant_pattern(parts):
    names = "|".join(re.escape(part) for part in sorted(parts, key=len, reverse=True))
    return re.compile(r"^(module\s+|\s*)\\?(" + names + r")\$v?\d+(?=[\s(])")


def module_names(lines):
    return [match.group(1) for match in map(MODULE.match, lines) if match]


def list_jobs(lines, parts):
    """Each part, then the variants of it that synthesis wrote (part$1 ..)."""
    names = module_names(lines)
    for part in parts:
        print(part)
        pattern = re.compile(re.escape(part) + r"\$v?\d+")
        for name in names:
            if pattern.fullmatch(name):
                print(name)


def cut(lines, modules, parts):
    """The modules named, with every variant of a part under the part's name."""
    pattern = variant_pattern(parts)
    found = set()
    inside = False
    out = []
    for line in lines:
        match = MODULE.match(line)
        if match:
            inside = match.group(1) in modules
            if inside:
                found.add(match.group(1))
        if inside:
            out.append(pattern.sub(r"\1\2", line))
        if line.startswith("endmodule"):
            inside = False
    missing = [name for name in modules if name not in found]
    if missing:
        print(f"part_netlist: no module {', '.join(missing)} in the netlist", file=sys.stderr)
        return 1
    sys.stdout.write("".join(out))
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=("list", "cut"))
    parser.add_argument("netlist")
    parser.add_argument("modules", nargs="*", help="modules to cut, by their names in the netlist")
    parser.add_argument("--parts", nargs="+", required=True)
    args = parser.parse_args()

    with open(args.netlist) as handle:
        lines = handle.readlines()
    if args.action == "list":
        list_jobs(lines, args.parts)
        return 0
    return cut(lines, set(args.modules), args.parts)


if __name__ == "__main__":
    sys.exit(main())
