#!/usr/bin/env python3
"""Summary of a whole-block synthesis."""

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
PERIOD = re.compile(r"^Module \S+: period ([\d.]+),")
ESTIMATE_PATH = re.compile(
    r"^Path from (\S+) to (\S+): starts at (-?[\d.]+), arrives at (-?[\d.]+), "
    r"is needed at (-?[\d.]+), slack (-?[\d.]+)$")
CONSTANT = re.compile(r"^constant [01]\b")
REGISTER = re.compile(r"^(ASYNC_)?DFF|^DHL|^DLL")
MACRO = "fakeregfile_128x64"
TIME = re.compile(r"^([\d.]+) s, (\d+) kB$")
PARTS_APART = "FLOW-066"
CONSTRAINT_FAILED = "SDC-002"
ERROR = re.compile(r"^ERROR\b", re.MULTILINE)
INSTANCE = re.compile(r"^\s+\\?([A-Za-z_][\w$]*)\s+\\?(\S+?)\s*\($")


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
    if log.count("[FLOW-040]") != 1 or log.count("[FLOW-046]") != 1:
        raise ReportError(f"the synthesis log has {log.count('[FLOW-040]')} result lines "
                          f"(FLOW-040) and {log.count('[FLOW-046]')} latest paths (FLOW-046), "
                          "not one of each")
    match = RESULT.search(log)
    if not match:
        raise ReportError("cannot read the result line (FLOW-040) of the synthesis log")
    cells, registers, area, period, verdict, margin = match.groups()
    slack = float(margin) if verdict == "met with" else -float(margin)
    latest = LATEST.search(log)
    if not latest:
        raise ReportError("cannot read the latest path (FLOW-046) of the synthesis log")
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


def check_log(log, top):
    """Fail a log that a run left unfinished or with an error."""
    if f"synth_unit: done {top}\n" not in log:
        raise ReportError(f"the synthesis log of {top} does not end with its reports written")
    error = ERROR.search(log)
    if error:
        raise ReportError(f"the synthesis log of {top} holds an error: "
                          f"{log[error.start():].splitlines()[0][:120]}")


def parse_cells(text, top):
    modules = {}
    listed = {}
    current = None
    in_children = False
    for line in text.splitlines():
        header = SECTION.match(line)
        if header:
            name = header.group(1)
            current = None if name == "design hierarchy" else {
                "cells": None, "registers": 0, "macros": 0, "children": {}}
            if current is not None:
                if name in modules:
                    raise ReportError(f"cells: two sections for {name}")
                modules[name] = current
                listed[name] = 0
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
        if cell and cell.group(2) != "ports":
            listed[name] += int(cell.group(1))
        if cell and REGISTER.search(cell.group(2)):
            current["registers"] += int(cell.group(1))
        elif cell and cell.group(2) == MACRO:
            current["macros"] += int(cell.group(1))
    if top not in modules:
        raise ReportError(f"cells: no section for {top}")
    for name, module in modules.items():
        if module["cells"] is None:
            raise ReportError(f"cells: no cell total for {name}")
        if listed[name] != module["cells"]:
            raise ReportError(f"cells: the cells listed for {name} sum to {listed[name]:,}, "
                              f"its total is {module['cells']:,}")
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


def estimate_misses(text, listed=None):
    """Paths that the estimate report lists with negative slack, by module; every
    path and the period of each module go into listed, where it is given."""
    misses = {}
    module = None
    for line in text.splitlines():
        header = MODULE.match(line)
        if header:
            module = header.group(1)
            period = PERIOD.match(line)
            if listed is not None:
                if not period:
                    raise ReportError(f"estimate.txt: cannot read line {line!r}")
                listed.setdefault("periods", {})[module] = float(period.group(1))
            continue
        if not line.startswith("Path from "):
            continue
        path = ESTIMATE_PATH.match(line)
        if not path or module is None:
            raise ReportError(f"estimate.txt: cannot read line {line!r}")
        start, end, _, arrival, needed, slack = path.groups()
        if listed is not None:
            listed.setdefault("paths", {})[(start, end)] = float(slack)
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


def report_kept(args):
    try:
        log = read(args.folder, "synth.log")
        check_log(log, args.top)
        result = parse_result(log)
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


def read_time(folder):
    match = TIME.match(read(folder, "time.txt").strip())
    if not match:
        raise ReportError(f"{folder / 'time.txt'}: cannot read the run time")
    return float(match.group(1)), int(match.group(2)) / 2**20


def own_section(text, top):
    """Cells and child modules of the top level alone."""
    own = {"cells": None, "children": {}}
    listed = 0
    current = None
    in_children = False
    for line in text.splitlines():
        header = SECTION.match(line)
        if header:
            current = header.group(1)
            in_children = False
            continue
        if current != top:
            continue
        if SUBMODULES.match(line):
            in_children = True
            continue
        total = TOTAL.match(line)
        if total:
            own["cells"] = int(total.group(1))
            continue
        child = SUBMODULE.match(line)
        if child and in_children:
            own["children"][child.group(2)] = int(child.group(1))
            continue
        cell = CELL_LINE.match(line)
        if cell and cell.group(2) != "ports":
            listed += int(cell.group(1))
    if own["cells"] is None:
        raise ReportError(f"cells: no cell total for {top}")
    if listed != own["cells"]:
        raise ReportError(f"cells: the cells listed for {top} sum to {listed:,}, its total is "
                          f"{own['cells']:,}")
    return own


def unit_instances(text, top, units):
    """Instance names of each unit in the top level's netlist."""
    names = {unit: [] for unit in units}
    inside = False
    for line in text.splitlines():
        if line.startswith("module "):
            inside = line.startswith(f"module {top}(") or line.startswith(f"module {top} ")
            continue
        match = INSTANCE.match(line) if inside else None
        if match and match.group(1) in names:
            names[match.group(1)].append(match.group(2))
    return names


def failed_constraints(*logs):
    return [line for log in logs for line in log.splitlines() if CONSTRAINT_FAILED in line]


def read_unit(folder, unit):
    log = read(folder, "synth.log")
    check_log(log, unit)
    result = parse_result(log)
    modules = parse_cells(read(folder, "cells.txt"), unit)
    cells, registers, macros = totals(modules, unit)
    if cells != result["cells"]:
        raise ReportError(f"{folder / 'cells.txt'} sums to {cells:,} cells, the result line "
                          f"gives {result['cells']:,}")
    worst = WORST.search(read(folder, "wns.txt").strip())
    if not worst:
        raise ReportError(f"{folder / 'wns.txt'}: cannot read the netlist timing")
    constants = constant_bits(read(folder, "registers.txt"))
    seconds, memory = read_time(folder)

    # Estimate report of this unit, listing the latest path of the log
    listed = {}
    misses = estimate_misses(read(folder, "estimate.txt"), listed)
    periods = listed.get("periods", {})
    if unit not in periods:
        raise ReportError(f"{folder / 'estimate.txt'} has no section for {unit}")
    if any(period != result["period"] for period in periods.values()):
        raise ReportError(f"{folder / 'estimate.txt'} gives a period other than the "
                          f"{result['period']} ps of the result line")
    if (result["from"], result["to"]) not in listed.get("paths", {}):
        raise ReportError(f"{folder / 'estimate.txt'} does not list the latest path of the log, "
                          f"from {result['from']} to {result['to']}")
    result.update({
        "macros": macros,
        "misses": misses,
        "alone": float(worst.group(1)),
        "constants": sum(len(bits) for bits in constants.values()),
        "apart": [line for line in log.splitlines() if PARTS_APART in line],
        "seconds": seconds,
        "memory": memory,
        "log": log,
    })
    return result


def report_units(args):
    folder = args.folder
    failures = []
    try:
        units = {unit: read_unit(folder / "unit" / unit, unit) for unit in args.units}
        top_log = read(folder / "top", "synth.log")
        check_log(top_log, args.top)
        top = parse_result(top_log)
        own = own_section(read(folder / "top", "cells.txt"), args.top)
        top_misses = estimate_misses(read(folder / "top", "estimate.txt"))
        top_constants = constant_bits(read(folder / "top", "registers.txt"))
        top_seconds, top_memory = read_time(folder / "top")
        instances = unit_instances(read(folder / "top", f"{args.top}.v"), args.top, args.units)
        joined = folder / f"{args.top}.v"
        if not joined.is_file() or joined.stat().st_size == 0:
            raise ReportError(f"{joined} is missing or empty")
    except (ReportError, ValueError) as error:
        print(f"synth: FAIL, {error}")
        return 1

    # Copies of each unit
    for unit in args.units:
        if own["children"].get(unit) != len(instances[unit]) or not instances[unit]:
            print(f"synth: FAIL, the top level holds {own['children'].get(unit, 0)} {unit} "
                  f"by its cell report and {len(instances[unit])} by its netlist")
            return 1
    if set(own["children"]) != set(args.units):
        print("synth: FAIL, the top level holds other modules: "
              + ", ".join(sorted(set(own["children"]) - set(args.units))))
        return 1
    if own["cells"] + sum(own["children"].values()) != top["cells"]:
        print(f"synth: FAIL, the top level's cell report gives {own['cells']:,} cells and "
              f"{sum(own['children'].values())} units, its result line {top['cells']:,} cells")
        return 1
    copies = own["children"]

    # Whole block
    cells = own["cells"] + sum(copies[unit] * units[unit]["cells"] for unit in units)
    registers = top["registers"] + sum(copies[unit] * units[unit]["registers"] for unit in units)
    area = top["area"] + sum(copies[unit] * units[unit]["area"] for unit in units)
    macros = sum(copies[unit] * units[unit]["macros"] for unit in units)
    print(f"synth: {args.top}, {cells:,} cells, {registers:,} registers, {macros} macros, "
          f"area {area:,.0f} um2, clock {top['period']} ps, every copy of a unit counted")

    # Each unit by the layout estimate against its own constraints
    print("synth: each unit alone against its own constraints; slack by the layout estimate, "
          "and by netlist timing of the unit alone")
    print(f"  {'unit':<20} {'copies':>6} {'cells':>9} {'registers':>9} {'estimate':>9} "
          f"{'netlist':>8} {'run':>6} {'memory':>7}  latest path by the estimate")
    print(f"  {'':<20} {'':>6} {'(a copy)':>9} {'(a copy)':>9} {'(ps)':>9} "
          f"{'(ps)':>8} {'(s)':>6} {'(GiB)':>7}")
    rows = [(f"{args.top} (own)", 1, own["cells"], top["registers"], top["slack"], None,
             top_seconds, top_memory, top)]
    rows += [(unit, copies[unit], units[unit]["cells"], units[unit]["registers"],
              units[unit]["slack"], units[unit]["alone"], units[unit]["seconds"],
              units[unit]["memory"], units[unit]) for unit in sorted(units)]
    for name, count, unit_cells, unit_registers, slack, alone, seconds, memory, result in rows:
        netlist = f"{alone:+8.0f}" if alone is not None else f"{'-':>8}"
        print(f"  {name:<20} {count:>6} {unit_cells:>9,} {unit_registers:>9,} {slack:>+9.0f} "
              f"{netlist} {seconds:>6.0f} {memory:>7.1f}  {result['from']} -> {result['to']}")
    worst_name, worst_slack = min(((name, slack) for name, _, _, _, slack, *_ in rows),
                                  key=lambda item: item[1])
    print(f"synth: worst slack by the estimate {worst_slack:+.0f} ps, {worst_name}")
    for name, *_, slack, _, _, _, result in rows:
        if slack < 0:
            failures.append(f"{name} misses its constraints by {-slack:.1f} ps by the estimate")
        if not result["borders_known"]:
            failures.append(f"the estimate of {name} left paths across module borders untimed")
    for unit in sorted(units):
        for line in units[unit]["apart"]:
            print(f"  {unit}: {line.strip()}")
        if units[unit]["period"] != top["period"]:
            failures.append(f"{unit} was timed at a period of {units[unit]['period']} ps, "
                            f"the top level at {top['period']} ps")
        listed = [path for paths in units[unit]["misses"].values() for path in paths]
        if listed:
            failures.append(f"the estimate report of {unit} lists paths that miss, the worst "
                            f"by {-min(listed)[0]:.1f} ps ({len(listed)} listed)")

    # Misses listed by the estimate reports
    misses = [(unit, paths) for unit in sorted(units) for paths in units[unit]["misses"].values()]
    if misses:
        print("synth: paths that miss by the layout estimate (unit/<unit>/estimate.txt), "
              "worst of each unit")
        for unit, paths in sorted(misses, key=lambda item: min(item[1])):
            slack, start, end, arrival, needed = min(paths)
            print(f"  {unit:<18} {len(paths):>3} listed  {slack:>+8.1f} ps  {start} -> {end}")
    top_wires = [path for paths in top_misses.values() for path in paths]
    if top_wires:
        slack, start, end, _, _ = min(top_wires)
        print(f"synth: the top level's estimate lists {len(top_wires)} wires between units at "
              f"down to {slack:+.1f} ps ({start} -> {end}), against times that it sets at the "
              "units' black boxes")

    # Register bits removed as constants, each copy of a unit counted
    total_bits = sum(len(bits) for bits in top_constants.values())
    total_bits += sum(copies[unit] * units[unit]["constants"] for unit in units)
    print(f"synth: {total_bits} register bits came out constant (registers.txt of each run)")
    if top_constants:
        print(f"  {args.top + ' (own)':<20} {sum(len(bits) for bits in top_constants.values()):>6}")
    for unit in sorted(units):
        if units[unit]["constants"]:
            print(f"  {unit:<20} {copies[unit]:>3} x {units[unit]['constants']:>4}")

    failed = failed_constraints(top_log, *(units[unit]["log"] for unit in units))
    if failed:
        failures.append(f"{len(failed)} constraint commands failed ({failed[0].strip()})")

    for failure in failures:
        print(f"synth: FAIL, {failure}")
    if failures:
        return 1
    print("synth: PASS, every unit meets its own constraints by the layout estimate")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("top")
    parser.add_argument("--units", nargs="+",
                        help="units synthesized alone (unit/<unit>), with the top level in top/")
    args = parser.parse_args()
    return report_units(args) if args.units else report_kept(args)


if __name__ == "__main__":
    sys.exit(main())
