#!/usr/bin/env python3
"""Summary of a whole-block synthesis run."""

import argparse
import pathlib
import re
import sys

RESULT = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of (\d+) ps is (met with|missed by) ([\d.]+) ps")
LATEST = re.compile(
    r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?)(?: in module \S+?)?(?:[,;]| over )")
SECTION = re.compile(r"^=== (.+) ===$")
CELL_LINE = re.compile(r"^\s+(\d+)\s+(?:[\d.]+|-)\s+(\S+)$")
SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s+(\S+)$")
SUBMODULES = re.compile(r"^\s+\d+\s+-\s+submodules$")
TOTAL = re.compile(r"^\s+(\d+)\s+([\d.]+) cells$")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
WORST = re.compile(r"^wns (-?[\d.]+)$")
BORDERS_UNKNOWN = "the slack of paths across borders of modules is not known"
MODULE = re.compile(r"^Module (\S+): period ")
ESTIMATE_PATH = re.compile(
    r"^Path from (\S+) to (\S+): starts at (-?[\d.]+), arrives at (-?[\d.]+), "
    r"is needed at (-?[\d.]+), slack (-?[\d.]+)$")
CONSTANT = re.compile(r"^constant [01]\b")
REGISTER = re.compile(r"^(ASYNC_)?DFF|^DHL|^DLL")
MACRO = "fakeregfile_128x64"


class ReportError(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{path} is missing or empty")
    return path.read_text(errors="replace")


def unit_of(pin):
    return pin.split("/")[0] if "/" in pin else "(top)"


def parse_result(log):
    match = RESULT.search(log)
    if not match:
        raise ReportError("no result line (FLOW-040) in the synthesis log")
    cells, registers, area, period, verdict, margin = match.groups()
    slack = float(margin) if verdict == "met with" else -float(margin)
    latest = LATEST.search(log)
    if not latest:
        raise ReportError("no latest path (FLOW-046) in the synthesis log")
    return {
        "borders_known": BORDERS_UNKNOWN not in match.string[match.end():].split("\n")[0],
        "cells": int(cells),
        "registers": int(registers),
        "area": float(area),
        "period": int(period),
        "slack": slack,
        "from": latest.group(1),
        "to": latest.group(2),
    }


def parse_cells(text, top):
    modules = {}
    current = None
    in_children = False
    for line in text.splitlines():
        header = SECTION.match(line)
        if header:
            name = header.group(1)
            current = None if name == "design hierarchy" else {
                "cells": None, "registers": 0, "macros": 0, "children": {}}
            if current is not None:
                modules[name] = current
            in_children = False
            continue
        if current is None:
            continue
        if SUBMODULES.match(line):
            in_children = True
            continue
        total = TOTAL.match(line)
        if total:
            current["cells"] = int(total.group(1))
            continue
        child = SUBMODULE.match(line)
        if child and in_children:
            current["children"][child.group(2)] = int(child.group(1))
            continue
        cell = CELL_LINE.match(line)
        if cell and REGISTER.search(cell.group(2)):
            current["registers"] += int(cell.group(1))
        elif cell and cell.group(2) == MACRO:
            current["macros"] += int(cell.group(1))
    if top not in modules:
        raise ReportError(f"cells: no section for {top}")
    for name, module in modules.items():
        if module["cells"] is None:
            raise ReportError(f"cells: no cell total for {name}")
        for child in module["children"]:
            if child not in modules:
                raise ReportError(f"cells: {name} holds {child}, which has no section")
    return modules


def totals(modules, name):
    module = modules[name]
    cells, registers, macros = module["cells"], module["registers"], module["macros"]
    for child, copies in module["children"].items():
        child_cells, child_registers, child_macros = totals(modules, child)
        cells += copies * child_cells
        registers += copies * child_registers
        macros += copies * child_macros
    return cells, registers, macros


def estimate_misses(text):
    """Paths that the estimate report lists with negative slack, by module."""
    misses = {}
    module = None
    for line in text.splitlines():
        header = MODULE.match(line)
        if header:
            module = header.group(1)
            continue
        if not line.startswith("Path from "):
            continue
        path = ESTIMATE_PATH.match(line)
        if not path or module is None:
            raise ReportError(f"estimate.txt: cannot read line {line!r}")
        start, end, _, arrival, needed, slack = path.groups()
        if float(slack) < 0:
            misses.setdefault(module, []).append(
                (float(slack), start, end, float(arrival), float(needed)))
    if not misses and module is None:
        raise ReportError("estimate.txt: no module section")
    return misses


def constant_bits(text):
    """Register bits that synthesis removed as constants, by unit."""
    by_unit = {}
    for line in text.splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 6:
            raise ReportError(f"registers.txt: cannot read line {line!r}")
        source, fate, detail = fields[0], fields[1], fields[5]
        if fate == "removed" and CONSTANT.match(detail):
            by_unit.setdefault(unit_of(source), []).append(source)
    return by_unit


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("top")
    args = parser.parse_args()

    try:
        result = parse_result(read(args.folder, "synth.log"))
        modules = parse_cells(read(args.folder, "cells.txt"), args.top)
        worst_text = read(args.folder, "wns.txt")
        endpoints_text = read(args.folder, "paths_end.txt")
        constants = constant_bits(read(args.folder, "registers.txt"))
        misses = estimate_misses(read(args.folder, "estimate.txt"))
    except ReportError as error:
        print(f"synth: FAIL, {error}")
        return 1

    worst = WORST.search(worst_text.strip())
    endpoints = [ENDPOINT.match(line) for line in endpoints_text.splitlines() if line.strip()]
    if not worst or not endpoints or not all(endpoints):
        print("synth: FAIL, cannot read the netlist timing reports")
        return 1

    # Whole block
    print(f"synth: {args.top}, {result['cells']:,} cells, {result['registers']:,} registers, "
          f"area {result['area']:,.0f} um2, clock {result['period']} ps")
    print(f"synth: worst setup slack {result['slack']:+.0f} ps by the layout estimate, "
          f"from {result['from']} to {result['to']}")
    if not result["borders_known"]:
        print("synth: the estimate timed each kept unit alone against the times that synthesis "
              "set at its ports; paths across unit borders were not timed by it")
    print(f"synth: worst negative setup slack {float(worst.group(1)):+.0f} ps by netlist timing "
          "(ideal clock, wires from the area, no buffer trees)")

    # Worst endpoints of the netlist timing
    print("synth: ten worst paths by netlist timing")
    print(f"  {'slack (ps)':>10}  {'from unit':<18}  {'to unit':<18}  path")
    for match in endpoints[:10]:
        end, slack, start = match.groups()
        print(f"  {float(slack):>+10.0f}  {unit_of(start):<18}  {unit_of(end):<18}  "
              f"{start} -> {end}")

    # Misses of the estimate, by module; the report lists four paths of each kind
    if misses:
        print("synth: paths that miss by the layout estimate (estimate.txt), worst of each module")
        print(f"  {'module':<18} {'listed':>6}  {'slack (ps)':>10}  {'arrives':>8}  {'needed':>8}  path")
        for module, paths in sorted(misses.items(), key=lambda item: min(item[1])):
            slack, start, end, arrival, needed = min(paths)
            print(f"  {module:<18} {len(paths):>6}  {slack:>+10.1f}  {arrival:>8.1f}  "
                  f"{needed:>8.1f}  {start} -> {end}")

    # Cells by unit
    print("synth: cells by unit")
    print(f"  {'unit':<20} {'copies':>6} {'cells':>11} {'registers':>10} {'macros':>6}")
    own = modules[args.top]
    print(f"  {args.top + ' (own)':<20} {1:>6} {own['cells']:>11,} {own['registers']:>10,} "
          f"{own['macros']:>6}")
    for child, copies in sorted(own["children"].items()):
        cells, registers, macros = totals(modules, child)
        print(f"  {child:<20} {copies:>6} {copies * cells:>11,} {copies * registers:>10,} "
              f"{copies * macros:>6}")
    cells, registers, macros = totals(modules, args.top)
    print(f"  {'total':<20} {'':>6} {cells:>11,} {registers:>10,} {macros:>6}")
    if cells != result["cells"]:
        print(f"synth: FAIL, cell report sums to {cells:,}, the result line gives "
              f"{result['cells']:,}")
        return 1

    # Register bits removed as constants; the full list is in registers.txt
    print(f"synth: {sum(len(bits) for bits in constants.values())} register bits "
          "came out constant (registers.txt)")
    for unit, bits in sorted(constants.items()):
        print(f"  {unit:<20} {len(bits):>6}")

    if result["slack"] < 0:
        print(f"synth: FAIL, the clock is missed by {-result['slack']:.0f} ps")
        return 1
    print("synth: PASS, the clock is met by the layout estimate")
    return 0


if __name__ == "__main__":
    sys.exit(main())
